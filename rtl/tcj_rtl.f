+incdir+rtl
rtl/tcj_pkg.sv
rtl/if/tcj_arrival_if.sv
rtl/if/tcj_raw_strip_if.sv
rtl/if/tcj_cal_strip_if.sv
rtl/if/tcj_cand_if.sv
rtl/if/tcj_list_if.sv
rtl/if/tcj_sums_if.sv
rtl/if/tcj_flag_if.sv
rtl/if/tcj_timing_if.sv
rtl/if/tcj_cfg_if.sv
rtl/if/tcj_ram_if.sv
rtl/if/tcj_status_if.sv
rtl/if/tcj_spy_bus_if.sv
-f rtl/tcj_units.f
rtl/tcj_top.sv
