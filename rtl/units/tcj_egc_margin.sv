// Isolation margin in carry-save form

module tcj_egc_margin
  import tcj_pkg::csa_levels;
  import tcj_pkg::csa_rows_after;
#(
    parameter int W = 30
) (
    input  logic         clk,
    input  logic [W-1:0] e_sum,
    input  logic [W-1:0] e_carry,
    input  logic [W-1:0] box_sum,
    input  logic [W-1:0] box_carry,
    input  logic [ 15:0] base,
    input  logic [  7:0] slope,
    output logic [W-1:0] m_sum,
    output logic [W-1:0] m_carry
);

  // With I = B - E the margin is E * (slope + 256) + 256 * base - 256 * B. Rows are
  // E * slope from both halves of E, 256 * E, 256 * base, and -256 * B as
  // 256 * (~s + ~c + 2), all modulo 2^W
  localparam int Rows = 22;
  localparam int FirstLevels = 3;
  localparam int Mid = csa_rows_after(Rows, FirstLevels);
  localparam int SecondLevels = 4;

  if (csa_levels(Mid) > SecondLevels) begin : g_stage_check
    $error("tcj_egc_margin: the tree must end in two rows after two stages");
  end

  logic [Rows-1:0][W-1:0] rows;
  logic [1:0][W-1:0] reduced;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      rows[2*k]   = slope[k] ? e_sum << k : '0;
      rows[2*k+1] = slope[k] ? e_carry << k : '0;
    end
    rows[16] = e_sum << 8;
    rows[17] = e_carry << 8;
    rows[18] = W'(base) << 8;
    rows[19] = ~box_sum << 8;
    rows[20] = ~box_carry << 8;
    rows[21] = W'(512);
  end

  // Register after level three and after the last level. The slope reaches every
  // slot, so the first stage keeps one level less for its fanout.
  logic [Mid-1:0][W-1:0] mid_next;
  logic [Mid-1:0][W-1:0] mid;

  tcj_csa #(
      .N_IN  (Rows),
      .WIDTH (W),
      .LEVELS(FirstLevels)
  ) u_first (
      .rows(rows),
      .reduced(mid_next)
  );

  always_ff @(posedge clk) begin
    mid <= mid_next;
  end

  tcj_csa #(
      .N_IN (Mid),
      .WIDTH(W)
  ) u_second (
      .rows(mid),
      .reduced(reduced)
  );

  always_ff @(posedge clk) begin
    m_sum   <= reduced[0];
    m_carry <= reduced[1];
  end

endmodule
