# Hierarchy kept through synthesis

# Keep each triplicated register copy and its voter
setattr -mod -set keep_hierarchy 1 tcj_tmr*
