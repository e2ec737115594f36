// Jet finder checks

module tcj_jet_chk
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [ETA_BITS-1:0] strip_eta,
    input logic cand_valid,
    input logic cand_first,
    input logic cand_last,
    input logic [ETA_BITS-1:0] cand_centre,
    input slot_t [N_JET_SLOTS-1:0] cand_slot,
    // verilator lint_off UNUSEDSIGNAL
    input logic [N_PHI-1:0] peak,
    // verilator lint_on UNUSEDSIGNAL
    input logic refill_wr,
    input logic refill_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Count cycles since the last reset, so that the latency check skips flushed centres
  localparam int SettleW = $clog2(UNIT_LAT + 2);
  logic [SettleW-1:0] since_reset;
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      since_reset <= '0;
    end else if (!settled) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign settled = (since_reset == SettleW'(UNIT_LAT));

  // Delay the strip valid by the unit latency
  logic [UNIT_LAT-1:0] strip_valid_line;

  always_ff @(posedge clk) begin
    strip_valid_line <= {strip_valid_line[UNIT_LAT-2:0], strip_valid};
  end

  // Check the strip stream contract: one event is N_ETA strips in consecutive cycles
  a_strip_first_eta :
  assert property (strip_valid && strip_first |-> strip_eta == '0);
  a_strip_last_eta :
  assert property (strip_valid && strip_last |-> strip_eta == ETA_BITS'(N_ETA - 1));
  a_strip_step :
  assert property (strip_valid && !strip_last |=> strip_valid && !strip_first && strip_eta == $past(
      strip_eta
  ) + 1'b1);

  // Check the centre stream against the strip stream
  a_latency :
  assert property (settled |-> cand_valid == strip_valid_line[UNIT_LAT-1]);
  a_cand_first :
  assert property (cand_first |-> cand_valid && cand_centre == '0);
  a_cand_last :
  assert property (cand_last |-> cand_valid && cand_centre == ETA_BITS'(N_ETA - 1));
  a_cand_step :
  assert property (cand_valid && !cand_last |=> cand_valid && !cand_first && cand_centre == $past(
      cand_centre
  ) + 1'b1);

  // Check that an empty slot is zero
  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_slot
    a_slot_empty :
    assert property (cand_valid && !cand_slot[j].valid |-> cand_slot[j].obj == '0);
  end

  // Check that the refill done follows its last write
  a_refill_done :
  assert property (refill_done |-> $past(refill_wr));

  // Cover a refill
  c_refill :
  cover property (refill_done);

endmodule
