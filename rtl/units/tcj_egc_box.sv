// e/gamma window sums of every slot

module tcj_egc_box
  import tcj_pkg::*;
(
    input logic clk,

    // Rows -2..1 of the centre one edge before its window is complete, and row 2
    // at the seed stage, rows outside the centre's event zero
    input logic [3:0][N_PHI-1:0][CET_W-1:0] lower,
    input logic [N_PHI-1:0][CET_W-1:0] upper,

    // Seed at the odd phi of each slot, one stage after the seed stage
    input logic [N_EG_SLOTS-1:0] odd,

    // 5x5 and 5x7 sums around each slot's seed, carry-save, two stages after odd
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX5_W-1:0] box5,
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX7_W-1:0] box7
);

  // Every stage holds at most three carry-save levels
  localparam int Slots = N_EG_SLOTS;
  localparam int ColW = EGC_COL_W;
  localparam int LowerW = egc_sum_w(4);
  localparam int MiddleW = egc_sum_w(20);
  localparam int SpanW = egc_sum_w(30);
  localparam int StageLevels = 3;
  localparam int MiddleRows = csa_rows_after(8, StageLevels);
  localparam int SpanRows = csa_rows_after(12, StageLevels);

  if (csa_levels(
          MiddleRows + 2
      ) > StageLevels || csa_levels(
          SpanRows + 2
      ) > StageLevels) begin : g_stage_check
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

  // Sum the four columns that both seeds' 5x5 windows hold (phi 2j-1 .. 2j+2) and
  // the six that both 5x7 windows hold (2j-2 .. 2j+3), and pick the one column
  // that only the seed's own windows add
  for (genvar j = 0; j < Slots; j++) begin : g_slot
    logic [7:0][MiddleW-1:0] middle_rows;
    logic [11:0][SpanW-1:0] span_rows;
    logic [MiddleRows-1:0][MiddleW-1:0] middle_next;
    logic [MiddleRows-1:0][MiddleW-1:0] middle;
    logic [SpanRows-1:0][SpanW-1:0] span_next;
    logic [SpanRows-1:0][SpanW-1:0] span;
    logic [1:0][ColW-1:0] side5;
    logic [1:0][ColW-1:0] side7;

    always_comb begin
      int p;
      for (int k = 0; k < 6; k++) begin
        p = (2 * j - 2 + k + N_PHI) % N_PHI;
        span_rows[2*k] = SpanW'(col[p][0]);
        span_rows[2*k+1] = SpanW'(col[p][1]);
      end
      for (int k = 0; k < 4; k++) begin
        p = (2 * j - 1 + k + N_PHI) % N_PHI;
        middle_rows[2*k] = MiddleW'(col[p][0]);
        middle_rows[2*k+1] = MiddleW'(col[p][1]);
      end
    end

    tcj_csa #(
        .N_IN  (8),
        .WIDTH (MiddleW),
        .LEVELS(StageLevels)
    ) u_middle (
        .rows(middle_rows),
        .reduced(middle_next)
    );

    tcj_csa #(
        .N_IN  (12),
        .WIDTH (SpanW),
        .LEVELS(StageLevels)
    ) u_span (
        .rows(span_rows),
        .reduced(span_next)
    );

    always_ff @(posedge clk) begin
      middle <= middle_next;
      span   <= span_next;
      side5  <= odd[j] ? col[(2*j+3)%N_PHI] : col[(2*j+N_PHI-2)%N_PHI];
      side7  <= odd[j] ? col[(2*j+4)%N_PHI] : col[(2*j+N_PHI-3)%N_PHI];
    end

    // Add the side columns
    logic [MiddleRows+1:0][EGC_BOX5_W-1:0] box5_rows;
    logic [SpanRows+1:0][EGC_BOX7_W-1:0] box7_rows;
    logic [1:0][EGC_BOX5_W-1:0] box5_next;
    logic [1:0][EGC_BOX7_W-1:0] box7_next;

    always_comb begin
      for (int r = 0; r < MiddleRows; r++) box5_rows[r] = EGC_BOX5_W'(middle[r]);
      for (int r = 0; r < SpanRows; r++) box7_rows[r] = EGC_BOX7_W'(span[r]);
      for (int r = 0; r < 2; r++) begin
        box5_rows[MiddleRows+r] = EGC_BOX5_W'(side5[r]);
        box7_rows[SpanRows+r]   = EGC_BOX7_W'(side7[r]);
      end
    end

    tcj_csa #(
        .N_IN (MiddleRows + 2),
        .WIDTH(EGC_BOX5_W)
    ) u_box5 (
        .rows(box5_rows),
        .reduced(box5_next)
    );

    tcj_csa #(
        .N_IN (SpanRows + 2),
        .WIDTH(EGC_BOX7_W)
    ) u_box7 (
        .rows(box7_rows),
        .reduced(box7_next)
    );

    always_ff @(posedge clk) begin
      box5[j] <= box5_next;
      box7[j] <= box7_next;
    end
  end

endmodule
