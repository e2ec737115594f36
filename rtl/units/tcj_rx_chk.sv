// Input lane checks

module tcj_rx_chk
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic ev_start,
    input logic valid,
    input logic first,
    input logic last,
    input logic [ETA_BITS-1:0] index,
    input logic [TAG_W-1:0] tag,
    input logic post,
    input logic [TAG_W-1:0] post_tag,
    input logic [N_LANES-1:0] lane_locked,
    input logic [N_LANES-1:0] lane_fail,
    input logic [N_LANES-1:0] lane_crc,
    input logic master_reading,
    input logic master_last,
    input logic [ETA_BITS-1:0] master_index,
    input logic spy_valid,
    input logic spy_last,
    input logic [ETA_BITS-1:0] spy_index
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Keep every sequence copy equal to the master
  a_arrival_copy :
  assert property (valid == master_reading && last == master_last && index == master_index
      && first == (master_reading && master_index == '0));

  a_spy_copy :
  assert property (spy_valid == master_reading && spy_last == master_last
      && spy_index == master_index);

  // Start events only between events
  a_start_between_events :
  assert property (ev_start |-> !valid || last);

  // Check the word sequence
  a_index_steps :
  assert property (valid && !last |=> valid && index == $past(index) + 1'b1);

  a_first_marks_zero :
  assert property (valid |-> first == (index == '0));

  a_last_marks_end :
  assert property (valid |-> last == (index == ETA_BITS'(N_ETA - 1)));

  a_tag_stable :
  assert property (valid && !last |=> tag == $past(tag));

  // Post once per event after its last word
  a_post_after_last :
  assert property (valid && last |=> post && post_tag == $past(tag));

  a_post_only_after_last :
  assert property (post |-> $past(valid && last));

  // Fail lanes only from LOCKED
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    a_fail_from_locked :
    assert property (lane_fail[l] |-> !lane_locked[l] && $past(lane_locked[l]));

    a_crc_fails :
    assert property (lane_crc[l] |-> lane_fail[l]);
  end

endmodule

bind tcj_rx tcj_rx_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .ev_start(timing.ev_start),
    .valid(arrival.valid),
    .first(arrival.first),
    .last(arrival.last),
    .index(arrival.index),
    .tag(arrival.tag),
    .post(flag.valid),
    .post_tag(flag.tag),
    .lane_locked(status.lane_locked),
    .lane_fail(status.lane_fail),
    .lane_crc(status.lane_crc),
    .master_reading(count_q.reading),
    .master_last(count_q.last),
    .master_index(count_q.index),
    .spy_valid(spy.valid),
    .spy_last(spy.last),
    .spy_index(spy.index)
);
