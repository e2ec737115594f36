+incdir+rtl
rtl/tcj_pkg.sv
rtl/tcj_perm_pkg.sv
rtl/tcj_ram_sp.sv
rtl/if/tcj_cfg_if.sv
rtl/if/tcj_arrival_if.sv
rtl/if/tcj_raw_strip_if.sv
rtl/units/tcj_perm_delay.sv
rtl/units/tcj_copy.sv
rtl/units/tcj_copies.sv
rtl/units/tcj_perm_sp.sv
rtl/units/tcj_perm_ss.sv
rtl/units/tcj_perm.sv
rtl/units/tcj_perm_chk.sv
formal/perm/tcj_perm_formal.sv
