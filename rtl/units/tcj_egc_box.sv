// e/gamma window sums of every slot

module tcj_egc_box
  import tcj_pkg::*;
(
    input logic clk,

    // Window rows -2..2 of the centre, rows outside its event zero
    input logic [4:0][N_PHI-1:0][CET_W-1:0] rows,

    // Seed at the odd phi of each slot, one stage later
    input logic [N_EG_SLOTS-1:0] odd,

    // 5x5 and 5x7 sums around each slot's seed, carry-save, two stages after odd
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX5_W-1:0] box5,
    output logic [N_EG_SLOTS-1:0][1:0][EGC_BOX7_W-1:0] box7
);

  localparam int Slots = N_EG_SLOTS;
  localparam int ColW = EGC_COL_W;
  localparam int PairW = egc_sum_w(10);
  localparam int MidW = egc_sum_w(20);

  // Sum the five rows of every column
  logic [N_PHI-1:0][1:0][ColW-1:0] col;

  for (genvar p = 0; p < N_PHI; p++) begin : g_col
    logic [4:0][ColW-1:0] column;
    logic [1:0][ColW-1:0] reduced;

    always_comb begin
      for (int r = 0; r < 5; r++) column[r] = ColW'(rows[r][p]);
    end

    tcj_csa #(
        .N_IN (5),
        .WIDTH(ColW)
    ) u_col (
        .rows(column),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      col[p] <= reduced;
    end
  end

  // Pair the columns both ways: odd pairs phi 2j-1 and 2j, even pairs 2j and 2j+1
  logic [Slots-1:0][1:0][PairW-1:0] odd_pair;
  logic [Slots-1:0][1:0][PairW-1:0] even_pair_next;
  logic [Slots-1:0][1:0][PairW-1:0] even_pair;

  for (genvar j = 0; j < Slots; j++) begin : g_pair
    localparam int Left = (2 * j + N_PHI - 1) % N_PHI;
    localparam int Right = (2 * j + 1) % N_PHI;

    tcj_csa #(
        .N_IN (4),
        .WIDTH(PairW)
    ) u_odd (
        .rows({
          PairW'(col[Left][1]), PairW'(col[Left][0]), PairW'(col[2*j][1]), PairW'(col[2*j][0])
        }),
        .reduced(odd_pair[j])
    );

    tcj_csa #(
        .N_IN (4),
        .WIDTH(PairW)
    ) u_even (
        .rows({
          PairW'(col[Right][1]), PairW'(col[Right][0]), PairW'(col[2*j][1]), PairW'(col[2*j][0])
        }),
        .reduced(even_pair_next[j])
    );

    always_ff @(posedge clk) begin
      even_pair[j] <= even_pair_next[j];
    end
  end

  // Sum the four columns both seeds share, and pick the column that only the seed's
  // 5x5 and 5x7 windows hold
  for (genvar j = 0; j < Slots; j++) begin : g_slot
    localparam int Next = (j + 1) % Slots;
    localparam int Prev = (j + Slots - 1) % Slots;
    localparam int Left2 = (2 * j + N_PHI - 2) % N_PHI;
    localparam int Left3 = (2 * j + N_PHI - 3) % N_PHI;
    localparam int Right3 = (2 * j + 3) % N_PHI;
    localparam int Right4 = (2 * j + 4) % N_PHI;

    logic [1:0][MidW-1:0] middle_next;
    logic [1:0][MidW-1:0] middle;
    logic [1:0][ColW-1:0] side5;
    logic [1:0][ColW-1:0] side7;

    tcj_csa #(
        .N_IN (4),
        .WIDTH(MidW)
    ) u_middle (
        .rows({
          MidW'(odd_pair[Next][1]),
          MidW'(odd_pair[Next][0]),
          MidW'(odd_pair[j][1]),
          MidW'(odd_pair[j][0])
        }),
        .reduced(middle_next)
    );

    always_ff @(posedge clk) begin
      middle <= middle_next;
      side5  <= odd[j] ? col[Right3] : col[Left2];
      side7  <= odd[j] ? col[Right4] : col[Left3];
    end

    // Add the side columns, and the even pairs of the 5x7 window
    logic [1:0][EGC_BOX5_W-1:0] box5_next;
    logic [1:0][EGC_BOX7_W-1:0] box7_next;

    tcj_csa #(
        .N_IN (4),
        .WIDTH(EGC_BOX5_W)
    ) u_box5 (
        .rows({
          EGC_BOX5_W'(side5[1]),
          EGC_BOX5_W'(side5[0]),
          EGC_BOX5_W'(middle[1]),
          EGC_BOX5_W'(middle[0])
        }),
        .reduced(box5_next)
    );

    tcj_csa #(
        .N_IN (8),
        .WIDTH(EGC_BOX7_W)
    ) u_box7 (
        .rows({
          EGC_BOX7_W'(side7[1]),
          EGC_BOX7_W'(side7[0]),
          EGC_BOX7_W'(even_pair[Next][1]),
          EGC_BOX7_W'(even_pair[Next][0]),
          EGC_BOX7_W'(even_pair[j][1]),
          EGC_BOX7_W'(even_pair[j][0]),
          EGC_BOX7_W'(even_pair[Prev][1]),
          EGC_BOX7_W'(even_pair[Prev][0])
        }),
        .reduced(box7_next)
    );

    always_ff @(posedge clk) begin
      box5[j] <= box5_next;
      box7[j] <= box7_next;
    end
  end

endmodule
