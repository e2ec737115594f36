rtl/tcj_crc_pkg.sv
rtl/tcj_perm_pkg.sv
rtl/units/tcj_jet_pkg.sv
rtl/units/tcj_sort_pkg.sv
rtl/units/tcj_csr_pkg.sv
rtl/units/tcj_spy_pkg.sv
rtl/if/tcj_spy_lane_if.sv
rtl/tcj_ram_sp.sv
rtl/units/tcj_tmr_copy.sv
rtl/units/tcj_tmr.sv
rtl/units/tcj_csr_cfg.sv
rtl/units/tcj_copy.sv
rtl/units/tcj_copies.sv
rtl/units/tcj_csr_cnt.sv
rtl/units/tcj_csr_status.sv
rtl/units/tcj_csr.sv
rtl/units/tcj_ctl.sv
rtl/units/tcj_rx_lane.sv
rtl/units/tcj_rx.sv
rtl/units/tcj_perm_delay.sv
rtl/units/tcj_perm_sp.sv
rtl/units/tcj_perm_ss.sv
rtl/units/tcj_perm.sv
rtl/units/tcj_lut_banks.sv
rtl/units/tcj_cal.sv
rtl/units/tcj_csa.sv
rtl/units/tcj_plateau.sv
rtl/units/tcj_plateau_product.sv
rtl/units/tcj_jet_ring.sv
rtl/units/tcj_jet_eta_slice.sv
rtl/units/tcj_jet_eta.sv
rtl/units/tcj_jet_seed_slice.sv
rtl/units/tcj_jet_seed.sv
rtl/units/tcj_jet_pu.sv
rtl/units/tcj_jet_cal.sv
rtl/units/tcj_jet.sv
rtl/units/tcj_egc_margin.sv
rtl/units/tcj_egc_box_slice.sv
rtl/units/tcj_egc_box.sv
rtl/units/tcj_egc_slot.sv
rtl/units/tcj_egc.sv
rtl/units/tcj_sum_cpa.sv
rtl/units/tcj_sum_marks.sv
rtl/units/tcj_sum_met.sv
rtl/units/tcj_sum_mht.sv
rtl/units/tcj_cordic.sv
rtl/units/tcj_sum.sv
rtl/units/tcj_sort_net.sv
rtl/units/tcj_sort_merge.sv
rtl/units/tcj_sort.sv
rtl/units/tcj_tx.sv
rtl/units/tcj_spy_record.sv
rtl/units/tcj_spy_in.sv
rtl/units/tcj_spy_frame.sv
rtl/units/tcj_spy_play.sv
rtl/units/tcj_spy.sv
