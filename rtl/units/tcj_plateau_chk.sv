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
    input logic track_valid,
    input logic track_last,
    input logic [N_PHI-1:0] track_peak,
    input logic [SECTORS-1:0] active,
    input logic [SECTORS-1:0] is_home,
    input logic [SECTORS-1:0] has_old,
    input logic [SECTORS-1:0] head,
    input logic [SECTORS-1:0] new_home,
    input logic [SECTORS-1:0] live_after,
    input logic [SECTORS-1:0] link_up,
    input logic [SECTORS-1:0] reach[SECTORS],
    input logic [SECTORS-1:0] winner_of[SECTORS],
    input logic [PHI_BITS-1:0] first_col[SECTORS],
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
  assert property (track_valid |-> $countones(is_home) <= MostOpen);

  // Find a strip that merges plateaus
  logic merging;

  always_comb begin
    merging = 1'b0;
    for (int s = 0; s < SECTORS; s++) merging |= $countones(reach[s] & is_home) >= 2;
  end

  // Check one winner and one new home per plateau
  for (genvar s = 0; s < SECTORS; s++) begin : g_sector
    a_one_winner :
    assert property (track_valid && has_old[s] |-> $onehot(winner_of[s]));
    a_one_home :
    assert property (track_valid && live_after[s] |-> $onehot(reach[s] & new_home));
    a_reach_active :
    assert property (track_valid |-> (reach[s] & ~active) == '0);

    // A new seed is the lowest peak of its group, whose object the finder sends
    a_seed_lowest_in_group :
    assert property (track_valid && head[s] |->
        track_peak[first_col[s]] && ((track_peak >> (int'(first_col[s]) / GROUP_COLS * GROUP_COLS))
        & ((N_PHI'(1) << (int'(first_col[s]) % GROUP_COLS)) - 1'b1)) == '0);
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
  cover property (track_valid && merging);
  c_wrap_link :
  cover property (track_valid && link_up[SECTORS-1]);
  c_new_at_last :
  cover property (track_valid && track_last && head != '0);
  c_many_open :
  cover property (track_valid && $countones(is_home) == MostOpen);

endmodule

bind tcj_plateau tcj_plateau_chk #(
    .HALF(HALF),
    .GROUP_COLS(GROUP_COLS),
    .PAY_W(PAY_W),
    .SECTORS(Sectors)
) u_plateau_chk (
    .clk(clk),
    .clear(clear),
    .track_valid(taken),
    .track_last(track_last),
    .track_peak(track_peak),
    .active(active),
    .is_home(is_home),
    .has_old(has_old),
    .head(head),
    .new_home(new_home),
    .live_after(live_after),
    .link_up(link_up),
    .reach(reach),
    .winner_of(winner_of),
    .first_col(first_col),
    .lane_valid(lane_valid),
    .lane_eta(lane_eta),
    .lane_phi(lane_phi),
    .lane_pay(lane_pay)
);
