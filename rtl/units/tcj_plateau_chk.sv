// Plateau tracker checks

module tcj_plateau_chk
  import tcj_pkg::*;
#(
    parameter int HALF = 1,
    parameter int GROUP_COLS = 2,
    parameter int PAY_W = 32,
    parameter int SECTORS = 3
) (
    input logic clk,
    input logic clear,

    // Strip record
    input logic strip_valid,
    input logic [N_PHI-1:0] strip_peak,
    input logic [SECTORS-1:0] link_up,
    input logic [PHI_BITS-1:0] first_col[SECTORS],

    // Seeds and homes of the strip
    input logic place_valid,
    input logic place_last,
    input logic [SECTORS-1:0] active,
    input logic [SECTORS-1:0] is_home,
    input logic [SECTORS-1:0] has_old,
    input logic [SECTORS-1:0] head,
    input logic [SECTORS-1:0] new_home,
    input logic [SECTORS-1:0] live_after,
    input logic [SECTORS-1:0] reach[SECTORS],
    input logic [SECTORS-1:0] winner_of[SECTORS],

    input logic [N_PHI/GROUP_COLS-1:0] lane_valid,
    input logic [N_PHI/GROUP_COLS-1:0][ETA_BITS-1:0] lane_eta,
    input logic [N_PHI/GROUP_COLS-1:0][PHI_BITS-1:0] lane_phi,
    input logic [N_PHI/GROUP_COLS-1:0][PAY_W-1:0] lane_pay
);

  localparam int Lanes = N_PHI / GROUP_COLS;
  localparam int MostOpen = N_PHI / (HALF + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (clear);

  // Bound the open plateaus by the lanes a strip can send
  a_open_bound :
  assert property (place_valid |-> $countones(is_home) <= MostOpen);

  // Find a strip that merges plateaus
  logic merging;

  always_comb begin
    merging = 1'b0;
    for (int s = 0; s < SECTORS; s++) merging |= $countones(reach[s] & is_home) >= 2;
  end

  // Check one winner and one new home per plateau, on a symmetric relation
  for (genvar s = 0; s < SECTORS; s++) begin : g_sector
    logic [SECTORS-1:0] column;

    always_comb begin
      for (int t = 0; t < SECTORS; t++) column[t] = reach[t][s];
    end

    a_one_winner :
    assert property (place_valid && has_old[s] |-> $onehot(winner_of[s]));
    a_one_home :
    assert property (place_valid && live_after[s] |-> $onehot(reach[s] & new_home));
    a_reach_active :
    assert property (place_valid |-> (reach[s] & ~active) == '0);
    a_reach_symmetric :
    assert property (place_valid |-> reach[s] == column);
    a_reach_self :
    assert property (place_valid && active[s] |-> reach[s][s]);

    // The finder sends the object of the lowest peak of each group, so a
    // sector whose first peak has a lower one in its group must link to the
    // sector below, and never heads a plateau
    logic lower_in_group;

    always_comb begin
      lower_in_group = 1'b0;
      for (int c = 0; c < N_PHI; c++) begin
        if (c / GROUP_COLS == int'(first_col[s]) / GROUP_COLS && c < int'(first_col[s])) begin
          lower_in_group |= strip_peak[c];
        end
      end
    end

    a_seed_lowest_in_group :
    assert property (strip_valid && strip_peak[first_col[s]] && lower_in_group |->
        link_up[(s+SECTORS-1)%SECTORS]);
  end

  // Keep idle lanes empty and lanes past the sectors unused
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    a_lane_empty :
    assert property (!lane_valid[l] |-> lane_eta[l] == '0 && lane_phi[l] == '0 && lane_pay[l] == '0);
    if (l >= SECTORS) begin : g_unused
      a_lane_unused :
      assert property (!lane_valid[l]);
    end
  end

  // Cover merges, links across phi zero and plateaus sent from the last strip
  c_merge :
  cover property (place_valid && merging);
  c_wrap_link :
  cover property (strip_valid && link_up[SECTORS-1]);
  c_new_at_last :
  cover property (place_valid && place_last && head != '0);
  c_many_open :
  cover property (place_valid && $countones(is_home) == MostOpen);

endmodule

bind tcj_plateau tcj_plateau_chk #(
    .HALF(HALF),
    .GROUP_COLS(GROUP_COLS),
    .PAY_W(PAY_W),
    .SECTORS(Sectors)
) u_plateau_chk (
    .clk(clk),
    .clear(clear),
    .strip_valid(taken),
    .strip_peak(strip_peak),
    .link_up(link_up),
    .first_col(first_col),
    .place_valid(record_4.taken),
    .place_last(track_last),
    .active(active),
    .is_home(is_home),
    .has_old(has_old),
    .head(head),
    .new_home(new_home),
    .live_after(live_after),
    .reach(reach),
    .winner_of(winner_of),
    .lane_valid(lane_valid),
    .lane_eta(lane_eta),
    .lane_phi(lane_phi),
    .lane_pay(lane_pay)
);
