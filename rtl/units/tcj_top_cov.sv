// Test plan cover points at the top level

module tcj_top_cov
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input flags_t frame_flags,
    input logic swap,
    input logic frame_done,
    input logic soft_rst,
    input logic tx_valid,
    input logic marker_err,
    input logic slot_drop,
    input logic lane_fail,
    input logic lane_crc,
    input logic cal_parity,
    input logic jet_parity,
    input logic jet_list_valid,
    input logic jet_list_full,
    input logic eg_list_full,
    input logic tau_list_full,
    input logic met_valid,
    input logic et_sat,
    input logic mht_valid,
    input logic ht_sat,
    input logic pslverr,
    input logic pready,
    input logic irq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cover every event flag on a frame
  c_flag_lane: cover property (frame_start && frame_flags[FLAG_LANE]);
  c_flag_crc: cover property (frame_start && frame_flags[FLAG_CRC]);
  c_flag_cal_parity: cover property (frame_start && frame_flags[FLAG_CAL_PARITY]);
  c_flag_jet_parity: cover property (frame_start && frame_flags[FLAG_JET_PARITY]);
  c_flag_bunch: cover property (frame_start && frame_flags[FLAG_BUNCH]);
  c_flag_resync: cover property (frame_start && frame_flags[FLAG_RESYNC]);
  c_clean_frame: cover property (frame_start && frame_flags == '0);

  // Cover bank handling and resets
  c_swap: cover property (swap);
  c_frame_done: cover property (frame_done);
  c_soft_reset_in_frame: cover property (soft_rst && tx_valid);

  // Cover error reports
  c_marker_err: cover property (marker_err);
  c_slot_drop: cover property (slot_drop);
  c_lane_fail: cover property (lane_fail);
  c_lane_crc: cover property (lane_crc);
  c_cal_parity: cover property (cal_parity);
  c_jet_parity: cover property (jet_parity);

  // Cover full lists and saturated sums
  c_jet_list_full: cover property (jet_list_valid && jet_list_full);
  c_eg_list_full: cover property (eg_list_full);
  c_tau_list_full: cover property (tau_list_full);
  c_et_sat: cover property (met_valid && et_sat);
  c_ht_sat: cover property (mht_valid && ht_sat);

  // Cover the register port
  c_pslverr: cover property (pready && pslverr);
  c_irq: cover property (irq);

endmodule

bind tcj_top tcj_top_cov u_top_cov (
    .clk(clk),
    .rst_n(rst_n),
    .frame_start(timing.frame_start),
    .frame_flags(timing.frame_flags),
    .swap(cfg.swap),
    .frame_done(cfg.frame_done),
    .soft_rst(cfg.soft_rst),
    .tx_valid(tx_valid),
    .marker_err(status.marker_err),
    .slot_drop(status.slot_drop),
    .lane_fail(|status.lane_fail),
    .lane_crc(|status.lane_crc),
    .cal_parity(status.cal_parity),
    .jet_parity(status.jet_parity),
    .jet_list_valid(jet_list.valid),
    .jet_list_full(jet_list.entry[N_JET-1].valid),
    .eg_list_full(eg_list.valid && eg_list.entry[N_EG-1].valid),
    .tau_list_full(tau_list.valid && tau_list.entry[N_TAU-1].valid),
    .met_valid(sums.met_valid),
    .et_sat(sums.et_sat),
    .mht_valid(sums.mht_valid),
    .ht_sat(sums.ht_sat),
    .pslverr(pslverr),
    .pready(pready),
    .irq(irq)
);
