# Reorderer proofs
[tasks]
sp proof
ss proof
mixed proof mixed_map
cover mixed_map

[options]
proof: mode prove
cover: mode cover
cover: depth 16

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
sp: read_slang -DFORMAL -DTCJ_N_ETA=4 -DTCJ_N_PHI=8 -G MAP_CASE=0 -f files.f --top tcj_perm_formal
ss: read_slang -DFORMAL -DTCJ_N_ETA=4 -DTCJ_N_PHI=8 -G MAP_CASE=1 -f files.f --top tcj_perm_formal
mixed_map: read_slang -DFORMAL -DTCJ_N_ETA=4 -DTCJ_N_PHI=8 -G MAP_CASE=2 -f files.f --top tcj_perm_formal
prep -top tcj_perm_formal

[files]
files.f
rtl/tcj_pkg.sv ../../rtl/tcj_pkg.sv
rtl/tcj_perm_pkg.sv ../../rtl/tcj_perm_pkg.sv
rtl/tcj_ram_sp.sv ../../rtl/tcj_ram_sp.sv
rtl/if/tcj_cfg_if.sv ../../rtl/if/tcj_cfg_if.sv
rtl/if/tcj_arrival_if.sv ../../rtl/if/tcj_arrival_if.sv
rtl/if/tcj_raw_strip_if.sv ../../rtl/if/tcj_raw_strip_if.sv
rtl/units/tcj_perm_delay.sv ../../rtl/units/tcj_perm_delay.sv
rtl/units/tcj_copy.sv ../../rtl/units/tcj_copy.sv
rtl/units/tcj_copies.sv ../../rtl/units/tcj_copies.sv
rtl/units/tcj_perm_sp.sv ../../rtl/units/tcj_perm_sp.sv
rtl/units/tcj_perm_ss.sv ../../rtl/units/tcj_perm_ss.sv
rtl/units/tcj_perm.sv ../../rtl/units/tcj_perm.sv
rtl/units/tcj_perm_chk.sv ../../rtl/units/tcj_perm_chk.sv
formal/perm/tcj_perm_formal.sv tcj_perm_formal.sv
