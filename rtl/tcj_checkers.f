rtl/units/tcj_cal_chk.sv
rtl/units/tcj_csr_chk.sv
rtl/units/tcj_ctl_chk.sv
rtl/units/tcj_egc_chk.sv
rtl/units/tcj_plateau_chk.sv
rtl/units/tcj_jet_bind.sv
rtl/units/tcj_jet_chk.sv
rtl/units/tcj_lut_banks_chk.sv
rtl/units/tcj_perm_chk.sv
rtl/units/tcj_perm_select_chk.sv
rtl/units/tcj_rx_chk.sv
rtl/units/tcj_rx_lane_chk.sv
rtl/units/tcj_sort_chk.sv
rtl/units/tcj_sum_chk.sv
rtl/units/tcj_cordic_chk.sv
rtl/units/tcj_tx_bind.sv
rtl/units/tcj_tx_chk.sv
rtl/units/tcj_top_cov.sv
rtl/units/tcj_spy_chk.sv
rtl/units/tcj_spy_in_chk.sv
