rtl/tcj_crc_pkg.sv
rtl/tcj_ram_sp.sv
rtl/units/tcj_csr.sv
rtl/units/tcj_ctl.sv
rtl/units/tcj_rx.sv
rtl/units/tcj_perm.sv
rtl/units/tcj_cal.sv
rtl/units/tcj_lut_banks.sv
rtl/units/tcj_jet.sv
rtl/units/tcj_egc.sv
rtl/units/tcj_sum.sv
rtl/units/tcj_sort.sv
rtl/units/tcj_tx.sv
