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
    input logic [N_PHI-1:0] peak,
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

  // Check the slots of each centre
  // A plateau is emitted at or after the strip of its seed, in any slot, and
  // every slot holds a different seed tower.
  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_slot
    a_slot_eta :
    assert property (
      cand_valid && cand_slot[j].valid |-> cand_slot[j].obj.eta <= OBJ_ETA_W'(cand_centre)
    );
    a_slot_phi :
    assert property (cand_valid && cand_slot[j].valid |-> int'(cand_slot[j].obj.phi) < N_PHI);
    a_slot_empty :
    assert property (cand_valid && !cand_slot[j].valid |-> cand_slot[j].obj == '0);
    a_slot_idle :
    assert property (!cand_valid |-> !cand_slot[j].valid);
    for (genvar i = 0; i < j; i++) begin : g_pair
      a_slot_unique :
      assert property (
        cand_valid && cand_slot[i].valid && cand_slot[j].valid
          |-> {cand_slot[i].obj.eta, cand_slot[i].obj.phi} != {cand_slot[j].obj.eta, cand_slot[j].obj.phi}
      );
    end
  end

  // Check that the refill done follows its last write
  a_refill_done :
  assert property (refill_done |-> $past(refill_wr));

  // Cover the most plateaus that can close at one centre
  // Open plateaus are more than h columns apart, so at most N_PHI / (h + 1) of
  // them close together, which can be fewer than the lanes in use.
  localparam int MostClosing = N_PHI / (HALF + 1);
  logic [N_JET_SLOTS-1:0] slot_valid;

  always_comb begin
    for (int j = 0; j < N_JET_SLOTS; j++) slot_valid[j] = cand_slot[j].valid;
  end

  c_all_slots :
  cover property (cand_valid && $countones(slot_valid) == MostClosing);

  // Cover a group of four with several peaks, and a refill
  logic [N_JET_SLOTS-1:0] group_shared;

  always_comb begin
    for (int j = 0; j < N_JET_SLOTS; j++) group_shared[j] = !$onehot0(peak[4*j+:4]);
  end

  c_group_peaks :
  cover property (|group_shared);
  c_refill :
  cover property (refill_done);

endmodule
