// e/gamma window sums of every slot

module tcj_egc_box
  import tcj_pkg::*;
(
    input logic clk,

    // Rows -2..1 of the centre one edge before its window is complete, and row 2
    // at the seed stage, rows outside the centre's event zero
    input logic [3:0][N_PHI-1:0][CET_W-1:0] lower,
    input logic [N_PHI-1:0][CET_W-1:0] upper,

    // Seed at the odd phi of each slot, unregistered from the seed stage
    input logic [N_EG_SLOTS-1:0] odd,

    // 5x5 and 5x7 sums around each slot's seed, carry-save, four stages after odd
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX5_W-1:0] box5,
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX7_W-1:0] box7
);

  // Every stage after the column sums holds at most two carry-save levels
  localparam int Slots = N_EG_SLOTS;
  localparam int ColW = EGC_COL_W;
  localparam int LowerW = egc_sum_w(4);
  localparam int PairW = egc_sum_w(10);
  localparam int StageLevels = 2;
  localparam int Box5Rows = csa_rows_after(6, StageLevels);
  localparam int Box7Rows = csa_rows_after(8, StageLevels);

  if (csa_levels(Box5Rows) > StageLevels || csa_levels(Box7Rows) > StageLevels) begin : g_stage_check
    $error("tcj_egc_box: the window sums must end in two rows after the last stage");
  end

  // Sum the four lower rows of every column
  logic [N_PHI-1:0][1:0][LowerW-1:0] col_lower;

  for (genvar p = 0; p < N_PHI; p++) begin : g_lower
    logic [3:0][LowerW-1:0] column;
    logic [1:0][LowerW-1:0] reduced;

    always_comb begin
      for (int r = 0; r < 4; r++) column[r] = LowerW'(lower[r][p]);
    end

    tcj_csa #(
        .N_IN (4),
        .WIDTH(LowerW)
    ) u_col (
        .rows(column),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      col_lower[p] <= reduced;
    end
  end

  // Add the upper row
  logic [N_PHI-1:0][1:0][ColW-1:0] col;

  for (genvar p = 0; p < N_PHI; p++) begin : g_col
    logic [1:0][ColW-1:0] reduced;

    tcj_csa #(
        .N_IN (3),
        .WIDTH(ColW)
    ) u_col (
        .rows({ColW'(upper[p]), ColW'(col_lower[p][1]), ColW'(col_lower[p][0])}),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      col[p] <= reduced;
    end
  end

  // Sum each column with its right neighbour. Both 5x5 windows of slot j
  // hold the pairs at 2j-1 and 2j+1, both 5x7 windows the pairs at 2j-2, 2j
  // and 2j+2.
  logic [N_PHI-1:0][1:0][PairW-1:0] pair;

  for (genvar p = 0; p < N_PHI; p++) begin : g_pair
    logic [1:0][PairW-1:0] reduced;

    tcj_csa #(
        .N_IN (4),
        .WIDTH(PairW)
    ) u_pair (
        .rows({
          PairW'(col[(p+1)%N_PHI][1]),
          PairW'(col[(p+1)%N_PHI][0]),
          PairW'(col[p][1]),
          PairW'(col[p][0])
        }),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      pair[p] <= reduced;
    end
  end

  // Pick the one column that only the seed's own windows add, and reduce the
  // windows over two stages
  for (genvar j = 0; j < Slots; j++) begin : g_slot
    logic odd_q;
    logic [1:0][ColW-1:0] side5;
    logic [1:0][ColW-1:0] side7;

    // Register the odd seed in the box, so that the slots' copies do not drive it
    always_ff @(posedge clk) begin
      odd_q <= odd[j];
    end

    always_ff @(posedge clk) begin
      side5 <= odd_q ? col[(2*j+3)%N_PHI] : col[(2*j+N_PHI-2)%N_PHI];
      side7 <= odd_q ? col[(2*j+4)%N_PHI] : col[(2*j+N_PHI-3)%N_PHI];
    end

    logic [5:0][EGC_BOX5_W-1:0] box5_rows;
    logic [7:0][EGC_BOX7_W-1:0] box7_rows;
    logic [Box5Rows-1:0][EGC_BOX5_W-1:0] box5_mid_next;
    logic [Box7Rows-1:0][EGC_BOX7_W-1:0] box7_mid_next;
    logic [Box5Rows-1:0][EGC_BOX5_W-1:0] box5_mid;
    logic [Box7Rows-1:0][EGC_BOX7_W-1:0] box7_mid;
    logic [1:0][EGC_BOX5_W-1:0] box5_next;
    logic [1:0][EGC_BOX7_W-1:0] box7_next;

    always_comb begin
      for (int r = 0; r < 2; r++) begin
        box5_rows[r]   = EGC_BOX5_W'(pair[(2*j+N_PHI-1)%N_PHI][r]);
        box5_rows[2+r] = EGC_BOX5_W'(pair[(2*j+1)%N_PHI][r]);
        box5_rows[4+r] = EGC_BOX5_W'(side5[r]);
        box7_rows[r]   = EGC_BOX7_W'(pair[(2*j+N_PHI-2)%N_PHI][r]);
        box7_rows[2+r] = EGC_BOX7_W'(pair[2*j][r]);
        box7_rows[4+r] = EGC_BOX7_W'(pair[(2*j+2)%N_PHI][r]);
        box7_rows[6+r] = EGC_BOX7_W'(side7[r]);
      end
    end

    tcj_csa #(
        .N_IN  (6),
        .WIDTH (EGC_BOX5_W),
        .LEVELS(StageLevels)
    ) u_box5_first (
        .rows(box5_rows),
        .reduced(box5_mid_next)
    );

    tcj_csa #(
        .N_IN  (8),
        .WIDTH (EGC_BOX7_W),
        .LEVELS(StageLevels)
    ) u_box7_first (
        .rows(box7_rows),
        .reduced(box7_mid_next)
    );

    always_ff @(posedge clk) begin
      box5_mid <= box5_mid_next;
      box7_mid <= box7_mid_next;
    end

    tcj_csa #(
        .N_IN (Box5Rows),
        .WIDTH(EGC_BOX5_W)
    ) u_box5_second (
        .rows(box5_mid),
        .reduced(box5_next)
    );

    tcj_csa #(
        .N_IN (Box7Rows),
        .WIDTH(EGC_BOX7_W)
    ) u_box7_second (
        .rows(box7_mid),
        .reduced(box7_next)
    );

    always_ff @(posedge clk) begin
      box5[j] <= box5_next;
      box7[j] <= box7_next;
    end
  end

endmodule
