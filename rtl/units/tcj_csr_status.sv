// Counters, sticky status and interrupt

module tcj_csr_status
  import tcj_pkg::*;
  import tcj_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Events from the units
    input logic [N_LANES-1:0] lane_fail,
    input logic [N_LANES-1:0] lane_crc,
    input logic cal_parity,
    input logic jet_parity,
    input logic marker_err,
    input logic slot_drop,
    input logic frame_sent,
    input logic swap,
    input logic unlock,
    input logic tmr_mismatch,
    // Spy copy compares, registered in the spy like the samples below
    input logic spy_tmr_mismatch,
    input logic spy_frozen,
    input logic play_done,

    // Register writes
    input logic cnt_clear,
    input logic clear_irq,
    input logic clear_lane_fail,
    input logic clear_lane_crc,
    input logic [CLEAR_W-1:0] clear_bits,
    input logic [IRQ_W-1:0] irq_enable_next,

    // Register values
    output logic [N_COUNTERS-1:0][CNT_W-1:0] counter,
    output logic [N_LANES-1:0][2*LANE_CNT_W-1:0] lane_counter,
    output logic [N_LANES-1:0] lane_fail_sticky,
    output logic [N_LANES-1:0] lane_crc_sticky,
    output logic [IRQ_W-1:0] irq_status,
    output logic irq
);

  localparam int LaneCountW = $clog2(N_LANES + 1);

  // Register the events, counting lanes on the way
  logic [N_LANES-1:0] lane_fail_q;
  logic [N_LANES-1:0] lane_crc_q;
  logic [LaneCountW-1:0] lane_fail_count;
  logic [LaneCountW-1:0] lane_crc_count;
  logic cal_parity_q;
  logic jet_parity_q;
  logic marker_err_q;
  logic slot_drop_q;
  logic frame_sent_q;
  logic tmr_mismatch_q;
  logic tmr_seen;
  logic spy_frozen_q;
  logic play_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_fail_q <= '0;
      lane_crc_q <= '0;
      lane_fail_count <= '0;
      lane_crc_count <= '0;
      cal_parity_q <= 1'b0;
      jet_parity_q <= 1'b0;
      marker_err_q <= 1'b0;
      slot_drop_q <= 1'b0;
      frame_sent_q <= 1'b0;
      tmr_mismatch_q <= 1'b0;
      spy_frozen_q <= 1'b0;
      play_done_q <= 1'b0;
    end else begin
      lane_fail_q <= lane_fail;
      lane_crc_q <= lane_crc;
      lane_fail_count <= LaneCountW'($countones(lane_fail));
      lane_crc_count <= LaneCountW'($countones(lane_crc));
      cal_parity_q <= cal_parity;
      jet_parity_q <= jet_parity;
      marker_err_q <= marker_err;
      slot_drop_q <= slot_drop;
      frame_sent_q <= frame_sent;
      tmr_mismatch_q <= tmr_mismatch;
      spy_frozen_q <= spy_frozen;
      play_done_q <= play_done;
    end
  end

  assign tmr_seen = tmr_mismatch_q || spy_tmr_mismatch;

  // Copy the counter clear, one flop per counter group, to bound its fanout.
  // The counters clear one edge after the write.
  localparam int ClearCopies = N_COUNTERS + N_LANES;

  logic [ClearCopies-1:0] clear_copy;

  for (genvar c = 0; c < ClearCopies; c++) begin : g_clear
    tcj_copy #(
        .CLEAR(1'b1)
    ) u_copy (
        .clk(clk),
        .clear(!rst_n),
        .d(cnt_clear),
        .q(clear_copy[c])
    );
  end

  // Count the events
  tcj_csr_cnt #(
      .WIDTH(CNT_W),
      .INC_W(LaneCountW)
  ) u_cnt_lane_fail (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_copy[CNT_LANE_FAIL]),
      .inc  (lane_fail_count),
      .value(counter[CNT_LANE_FAIL])
  );

  tcj_csr_cnt #(
      .WIDTH(CNT_W),
      .INC_W(LaneCountW)
  ) u_cnt_crc (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_copy[CNT_CRC]),
      .inc  (lane_crc_count),
      .value(counter[CNT_CRC])
  );

  logic [N_COUNTERS-1:CNT_CAL_PARITY] single_event;

  assign single_event[CNT_CAL_PARITY] = cal_parity_q;
  assign single_event[CNT_JET_PARITY] = jet_parity_q;
  assign single_event[CNT_MARKER] = marker_err_q;
  assign single_event[CNT_SLOT_DROP] = slot_drop_q;
  assign single_event[CNT_FRAMES] = frame_sent_q;
  assign single_event[CNT_TMR] = tmr_seen;

  for (genvar c = CNT_CAL_PARITY; c < N_COUNTERS; c++) begin : g_cnt
    tcj_csr_cnt #(
        .WIDTH(CNT_W),
        .INC_W(1)
    ) u_cnt (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear_copy[c]),
        .inc  (single_event[c]),
        .value(counter[c])
    );
  end

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane_cnt
    tcj_csr_cnt #(
        .WIDTH(LANE_CNT_W),
        .INC_W(1)
    ) u_fail (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear_copy[N_COUNTERS+l]),
        .inc  (lane_fail_q[l]),
        .value(lane_counter[l][LANE_CNT_W-1:0])
    );

    tcj_csr_cnt #(
        .WIDTH(LANE_CNT_W),
        .INC_W(1)
    ) u_crc (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear_copy[N_COUNTERS+l]),
        .inc  (lane_crc_q[l]),
        .value(lane_counter[l][2*LANE_CNT_W-1:LANE_CNT_W])
    );
  end

  // Set the sticky bits, where a new event wins over a clear at the same edge
  logic [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_LANE] = |lane_fail_q;
  assign irq_set[IRQ_CRC] = |lane_crc_q;
  assign irq_set[IRQ_CAL_PARITY] = cal_parity_q;
  assign irq_set[IRQ_JET_PARITY] = jet_parity_q;
  assign irq_set[IRQ_MARKER] = marker_err_q;
  assign irq_set[IRQ_SWAP] = swap;
  assign irq_set[IRQ_UNLOCK] = unlock;
  assign irq_set[IRQ_SLOT_DROP] = slot_drop_q;
  assign irq_set[IRQ_TMR] = tmr_seen;
  assign irq_set[IRQ_SPY_FROZEN] = spy_frozen_q;
  assign irq_set[IRQ_PLAY_DONE] = play_done_q;

  logic [IRQ_W-1:0] irq_status_next;

  assign irq_status_next = (irq_status & ~({IRQ_W{clear_irq}} & clear_bits[IRQ_W-1:0])) | irq_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_fail_sticky <= '0;
      lane_crc_sticky <= '0;
      irq_status <= '0;
    end else begin
      lane_fail_sticky <= (lane_fail_sticky & ~({N_LANES{clear_lane_fail}} & clear_bits[N_LANES-1:0]))
          | lane_fail_q;
      lane_crc_sticky <= (lane_crc_sticky & ~({N_LANES{clear_lane_crc}} & clear_bits[N_LANES-1:0])) | lane_crc_q;
      irq_status <= irq_status_next;
    end
  end

  // Register the interrupt from the next status and enable, so it follows them without delay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

endmodule
