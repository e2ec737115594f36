// Timing and event schedule checks

module tcj_ctl_chk
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic event_start,
    input logic [TAG_W-1:0] next_tag,
    input logic [N_TAGS-1:0] in_use,
    input logic ev_start,
    input logic frame_start,
    input logic [TAG_W-1:0] frame_tag,
    input logic frame_done,
    input logic swap,
    input logic advance,
    input logic orbit_advance,
    input logic bx_strobe,
    input logic orbit_marker,
    input logic resync,
    input logic strobe,
    input logic orbit_mark,
    input logic resync_edge,
    input logic rx_post,
    input logic [TAG_W-1:0] rx_post_tag,
    input logic cal_post,
    input logic [TAG_W-1:0] cal_post_tag,
    input logic jet_post,
    input logic [TAG_W-1:0] jet_post_tag
);

  localparam int StartDelay = FRAME_L - TX_LAT - 1;
  localparam int DoneDelay = FRAME_L + FRAME_WORDS - 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Keep tags unique while open
  a_tag_free :
  assert property (event_start |-> !in_use[next_tag]);

  // Check the frame edges
  a_frame_start_due :
  assert property (ev_start |-> ##StartDelay frame_start);

  a_frame_done_due :
  assert property (ev_start |-> ##DoneDelay frame_done);

  a_frame_open :
  assert property (frame_start |-> in_use[frame_tag]);

  // Space events by one period
  a_start_spacing :
  assert property (ev_start |=> !ev_start [* N_ETA - 1]);

  a_swap_on_advance :
  assert property (swap |-> advance);

  // Act on the pins one edge after capture
  a_pins_captured :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> strobe == $past(
      bx_strobe
  ) && orbit_mark == $past(
      orbit_marker
  ) && resync_edge == $past(
      resync
  ));

  a_pins_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !strobe && !orbit_mark && !resync_edge);

  // Report the advance from a flop, one edge after it
  a_advance_registered :
  assert property (@(posedge clk) disable iff (!rst_n) orbit_advance == ($past(
      rst_n
  ) && $past(
      advance
  )));

  // Post only to open records
  a_rx_post_open :
  assert property (rx_post |-> in_use[rx_post_tag]);

  a_cal_post_open :
  assert property (cal_post |-> in_use[cal_post_tag]);

  a_jet_post_open :
  assert property (jet_post |-> in_use[jet_post_tag]);

endmodule

bind tcj_ctl tcj_ctl_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .event_start(event_start),
    .next_tag(next_tag),
    .in_use(in_use),
    .ev_start(timing.ev_start),
    .frame_start(timing.frame_start),
    .frame_tag(timing.frame_tag),
    .frame_done(cfg.frame_done),
    .swap(swap),
    .advance(advance),
    .orbit_advance(status.orbit_advance),
    .bx_strobe(bx_strobe),
    .orbit_marker(orbit_marker),
    .resync(resync),
    .strobe(strobe),
    .orbit_mark(orbit_mark),
    .resync_edge(resync_edge),
    .rx_post(rx_flag.valid),
    .rx_post_tag(rx_flag.tag),
    .cal_post(cal_flag.valid),
    .cal_post_tag(cal_flag.tag),
    .jet_post(jet_flag.valid),
    .jet_post_tag(jet_flag.tag)
);
