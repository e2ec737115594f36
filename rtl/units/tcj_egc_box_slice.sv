// e/gamma window sums of a slot group

module tcj_egc_box_slice
  import tcj_pkg::*;
#(
    parameter  int SLOTS   = 4,
    localparam int COLUMNS = 2 * SLOTS,
    localparam int PAIR_W  = egc_sum_w(10)
) (
    input logic clk,

    // Rows of the group's own columns
    input logic [3:0][COLUMNS-1:0][CET_W-1:0] lower,
    input logic [COLUMNS-1:0][CET_W-1:0] upper,
    input logic [SLOTS-1:0] odd,

    // Halo sums of the neighbouring groups
    input logic [2:0][1:0][EGC_COL_W-1:0] left_col,
    input logic [1:0][1:0][PAIR_W-1:0] left_pair,
    input logic [2:0][1:0][EGC_COL_W-1:0] right_col,
    input logic [1:0][PAIR_W-1:0] right_pair,

    // Edge sums for the neighbours
    output logic [2:0][1:0][EGC_COL_W-1:0] first_col,
    output logic [1:0][PAIR_W-1:0] first_pair,
    output logic [2:0][1:0][EGC_COL_W-1:0] last_col,
    output logic [1:0][1:0][PAIR_W-1:0] last_pair,

    output logic [SLOTS-1:0][1:0][EGC_BOX5_W-1:0] box5,
    output logic [SLOTS-1:0][1:0][EGC_BOX7_W-1:0] box7
);

  localparam int ColW = EGC_COL_W;
  localparam int LowerW = egc_sum_w(4);

  // Every stage after the column sums holds at most two carry-save levels
  localparam int StageLevels = 2;
  localparam int Box5Rows = csa_rows_after(6, StageLevels);
  localparam int Box7Rows = csa_rows_after(8, StageLevels);

  localparam int Box5Levels = csa_levels(Box5Rows);
  localparam int Box7Levels = csa_levels(Box7Rows);

  if (Box5Levels > StageLevels || Box7Levels > StageLevels) begin : g_stage_check
    $error("tcj_egc_box_slice: the window sums must end in two rows after the last stage");
  end

  // Column halo on each side, and pair halo below the group
  localparam int ColHalo = 3;
  localparam int PairHalo = 2;

  if (COLUMNS < ColHalo) begin : g_halo_check
    $error("tcj_egc_box_slice: a group of %0d columns is narrower than its halo", COLUMNS);
  end

  // Sum the four lower rows of every column
  logic [COLUMNS-1:0][1:0][LowerW-1:0] col_lower;

  for (genvar p = 0; p < COLUMNS; p++) begin : g_lower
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
  logic [COLUMNS-1:0][1:0][ColW-1:0] col;

  for (genvar p = 0; p < COLUMNS; p++) begin : g_col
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

  // Place the halo around the group's columns, entry k at column k-ColHalo
  logic [COLUMNS+2*ColHalo-1:0][1:0][ColW-1:0] col_wide;

  assign col_wide = {right_col, col, left_col};

  // Sum each column with its right neighbour. Both 5x5 windows of slot j
  // hold the pairs at 2j-1 and 2j+1, both 5x7 windows the pairs at 2j-2, 2j
  // and 2j+2.
  logic [COLUMNS-1:0][1:0][PAIR_W-1:0] pair;

  for (genvar p = 0; p < COLUMNS; p++) begin : g_pair
    logic [1:0][PAIR_W-1:0] reduced;

    tcj_csa #(
        .N_IN (4),
        .WIDTH(PAIR_W)
    ) u_pair (
        .rows({
          PAIR_W'(col_wide[ColHalo+p+1][1]),
          PAIR_W'(col_wide[ColHalo+p+1][0]),
          PAIR_W'(col[p][1]),
          PAIR_W'(col[p][0])
        }),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      pair[p] <= reduced;
    end
  end

  // Pass the edge sums to the neighbours
  assign first_col  = col[ColHalo-1:0];
  assign last_col   = col[COLUMNS-1:COLUMNS-ColHalo];
  assign first_pair = pair[0];
  assign last_pair  = pair[COLUMNS-1:COLUMNS-PairHalo];

  // Place the pair halo, entry k at column k-PairHalo
  logic [COLUMNS+PairHalo:0][1:0][PAIR_W-1:0] pair_wide;

  assign pair_wide = {right_pair, pair, left_pair};

  // Pick the one column that only the seed's own windows add, and reduce the
  // windows over two stages
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    logic odd_q;
    logic [1:0][ColW-1:0] side5;
    logic [1:0][ColW-1:0] side7;

    // Register the odd seed in the box, so that the slots' copies do not drive it
    always_ff @(posedge clk) begin
      odd_q <= odd[j];
    end

    always_ff @(posedge clk) begin
      side5 <= odd_q ? col_wide[ColHalo+2*j+3] : col_wide[ColHalo+2*j-2];
      side7 <= odd_q ? col_wide[ColHalo+2*j+4] : col_wide[ColHalo+2*j-3];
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
        box5_rows[r]   = EGC_BOX5_W'(pair_wide[PairHalo+2*j-1][r]);
        box5_rows[2+r] = EGC_BOX5_W'(pair_wide[PairHalo+2*j+1][r]);
        box5_rows[4+r] = EGC_BOX5_W'(side5[r]);
        box7_rows[r]   = EGC_BOX7_W'(pair_wide[PairHalo+2*j-2][r]);
        box7_rows[2+r] = EGC_BOX7_W'(pair_wide[PairHalo+2*j][r]);
        box7_rows[4+r] = EGC_BOX7_W'(pair_wide[PairHalo+2*j+2][r]);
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
