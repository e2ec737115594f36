# Routing tracks

# Lay every vertical track on the 0.48 um site grid and every horizontal track
# on the 0.42 um grid of the rows, which are the Metal2 and Metal1 pitches of
# the technology LEF. The platform's own track file swaps the two. Its Metal2
# tracks 0.42 um apart are closer than a Via1 pad and the next wire allow, and
# miss the cells' pin columns, so the detailed router left thousands of Metal2
# spacing violations and shorts after its first pass.
foreach layer {Metal1 Metal2 Metal3 Metal4 Metal5} {
  make_tracks $layer -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
}
make_tracks TopMetal1 -x_offset 1.46 -x_pitch 2.28 -y_offset 1.46 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0 -x_pitch 4.0 -y_offset 2.0 -y_pitch 4.0
