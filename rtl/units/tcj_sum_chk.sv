// Energy sums checker

module tcj_sum_chk
  import tcj_pkg::*;
#(
    parameter int MET_LAT = 23
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [TAG_W-1:0] strip_tag,
    input logic jet_valid,
    input logic jet_first,
    input logic jet_last,
    input logic [TAG_W-1:0] jet_tag,
    input slot_t [N_JET_SLOTS-1:0] jet_slot,
    input logic met_req,
    input logic mht_req,
    input logic met_valid,
    input logic [TAG_W-1:0] met_tag,
    input logic mht_valid,
    input logic [TAG_W-1:0] mht_tag,
    input logic [SUM_ET_W+MISS_W+ANGLE_W:0] met_group,
    input logic [SUM_HT_W+MISS_W+ANGLE_W:0] mht_group
);

  logic clear;

  assign clear = !rst_n || soft_rst;

  // Follow both input streams
  logic strip_open;
  logic jet_open;
  logic strip_closing;
  logic jet_closing;

  assign strip_closing = !clear && strip_valid && strip_last && (strip_first || strip_open);
  assign jet_closing   = !clear && jet_valid && jet_last && (jet_first || jet_open);

  always_ff @(posedge clk) begin
    if (clear) begin
      strip_open <= 1'b0;
      jet_open   <= 1'b0;
    end else begin
      if (strip_valid) strip_open <= (strip_first || strip_open) && !strip_last;
      if (jet_valid) jet_open <= (jet_first || jet_open) && !jet_last;
    end
  end

  // Expected result edges, with the tags of the closing items
  logic [MET_LAT-1:0] met_due;
  logic [MET_LAT-1:0][TAG_W-1:0] met_due_tag;
  logic [MHT_LAT-1:0] mht_due;
  logic [MHT_LAT-1:0][TAG_W-1:0] mht_due_tag;

  always_ff @(posedge clk) begin
    if (clear) begin
      met_due <= '0;
      mht_due <= '0;
    end else begin
      met_due <= {met_due[MET_LAT-2:0], strip_closing};
      mht_due <= {mht_due[MHT_LAT-2:0], jet_closing};
    end
  end

  always_ff @(posedge clk) begin
    met_due_tag <= {met_due_tag[MET_LAT-2:0], strip_tag};
    mht_due_tag <= {mht_due_tag[MHT_LAT-2:0], jet_tag};
  end

  a_met_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) met_valid == met_due[MET_LAT-1]);

  a_met_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !met_valid || met_tag == met_due_tag[MET_LAT-1]);

  a_mht_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) mht_valid == mht_due[MHT_LAT-1]);

  a_mht_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !mht_valid || mht_tag == mht_due_tag[MHT_LAT-1]);

  // The shared CORDIC takes one request per cycle
  a_cordic_one_request :
  assert property (@(posedge clk) disable iff (clear) !(met_req && mht_req));

  // A new event never starts inside an open one
  a_strip_first_closed :
  assert property (@(posedge clk) disable iff (clear) !(strip_valid && strip_first) || !strip_open);

  a_jet_first_closed :
  assert property (@(posedge clk) disable iff (clear) !(jet_valid && jet_first) || !jet_open);

  // The MHT looks up a jet's phi in the low PHI_BITS only, on any slot
  for (genvar s = 0; s < N_JET_SLOTS; s++) begin : g_jet_slot
    a_jet_phi :
    assert property (@(posedge clk) disable iff (clear)
        !jet_valid || !jet_slot[s].valid || int'(jet_slot[s].obj.phi) < N_PHI);
  end

  // Check that each output group holds its value between its valid pulses.
  // A reset cycle may load a discarded result, so the check restarts after it.
  logic clear_q;

  always_ff @(posedge clk) clear_q <= clear;

  a_met_hold :
  assert property (@(posedge clk) disable iff (clear) !met_valid && !clear_q |-> $stable(
      {met_tag, met_group}
  ));

  a_mht_hold :
  assert property (@(posedge clk) disable iff (clear) !mht_valid && !clear_q |-> $stable(
      {mht_tag, mht_group}
  ));

endmodule

bind tcj_sum tcj_sum_chk #(
    .MET_LAT(MetEntry + CORDIC_LAT + 1)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .strip_valid(strip.valid),
    .strip_first(strip.first),
    .strip_last(strip.last),
    .strip_tag(strip.tag),
    .jet_valid(jet.valid),
    .jet_first(jet.first),
    .jet_last(jet.last),
    .jet_tag(jet.tag),
    .jet_slot(jet.slot),
    .met_req(met_go),
    .mht_req(mht_req),
    .met_valid(sums.met_valid),
    .met_tag(sums.met_tag),
    .mht_valid(sums.mht_valid),
    .mht_tag(sums.mht_tag),
    .met_group({sums.et_total, sums.et_sat, sums.met, sums.met_phi}),
    .mht_group({sums.ht, sums.ht_sat, sums.mht, sums.mht_phi})
);
