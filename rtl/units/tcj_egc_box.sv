// e/gamma window sums of every slot

module tcj_egc_box
  import tcj_pkg::*;
(
    input logic clk,

    // Rows -2..1 of the centre one edge before its window is complete, and row 2
    // at the seed stage, rows outside the centre's event zero
    input logic [3:0][N_PHI-1:0][CET_W-1:0] lower,
    input logic [N_PHI-1:0][CET_W-1:0] upper,

    // Slots that took the peak at their odd phi, unregistered from the seed stage
    input logic [N_EG_SLOTS-1:0] odd,

    // 5x5 and 5x7 sums around each slot's seed, carry-save, four stages after odd
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX5_W-1:0] box5,
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX7_W-1:0] box7
);

  // Groups of four slots, eight phi columns each, around the ring
  localparam int GroupSlots = 4;
  localparam int GroupColumns = 2 * GroupSlots;
  localparam int Groups = N_EG_SLOTS / GroupSlots;
  localparam int PairW = egc_sum_w(10);

  if (Groups * GroupSlots != N_EG_SLOTS) begin : g_group_check
    $error("tcj_egc_box: %0d slots do not fill groups of %0d", N_EG_SLOTS, GroupSlots);
  end

  // Edge sums of every group
  logic [Groups-1:0][2:0][1:0][EGC_COL_W-1:0] first_col;
  logic [Groups-1:0][1:0][PairW-1:0] first_pair;
  logic [Groups-1:0][2:0][1:0][EGC_COL_W-1:0] last_col;
  logic [Groups-1:0][1:0][1:0][PairW-1:0] last_pair;

  // Connect each group to its neighbours, wrapping at phi zero
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int Left = (g + Groups - 1) % Groups;
    localparam int Right = (g + 1) % Groups;
    logic [3:0][GroupColumns-1:0][CET_W-1:0] group_lower;

    always_comb begin
      for (int r = 0; r < 4; r++) begin
        group_lower[r] = lower[r][g*GroupColumns+:GroupColumns];
      end
    end

    tcj_egc_box_slice #(
        .SLOTS(GroupSlots)
    ) u_slice (
        .clk       (clk),
        .lower     (group_lower),
        .upper     (upper[g*GroupColumns+:GroupColumns]),
        .odd       (odd[g*GroupSlots+:GroupSlots]),
        .left_col  (last_col[Left]),
        .left_pair (last_pair[Left]),
        .right_col (first_col[Right]),
        .right_pair(first_pair[Right]),
        .first_col (first_col[g]),
        .first_pair(first_pair[g]),
        .last_col  (last_col[g]),
        .last_pair (last_pair[g]),
        .box5      (box5[g*GroupSlots+:GroupSlots]),
        .box7      (box7[g*GroupSlots+:GroupSlots])
    );
  end

endmodule
