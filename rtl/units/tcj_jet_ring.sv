// Jet ring sums across phi

module tcj_jet_ring
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
#(
    parameter int LEN = 9
) (
    input logic clk,
    input logic [N_PHI-1:0][CET_W-1:0] et,
    output lo_t [N_PHI-1:0] sum_lo,
    output hi_t [N_PHI-1:0] sum_hi
);

  localparam int PairW = CET_W + 1;
  localparam int QuadW = CET_W + 2;

  if (LEN != 7 && LEN != 9 && LEN != 11) begin : g_len_check
    $error("tcj_jet_ring: LEN must be 7, 9 or 11");
  end

  // Add pairs
  logic [N_PHI-1:0][PairW-1:0] pair;
  logic [N_PHI-1:0][CET_W-1:0] et_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      pair[p] <= PairW'(et[p]) + PairW'(et[wrap(p+1)]);
      et_q[p] <= et[p];
    end
  end

  // Add runs of three and four
  logic [N_PHI-1:0][QuadW-1:0] run3;
  logic [N_PHI-1:0][QuadW-1:0] run4;
  logic [N_PHI-1:0][CET_W-1:0] et_qq;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      run3[p]  <= QuadW'(pair[p]) + QuadW'(et_q[wrap(p+2)]);
      run4[p]  <= QuadW'(pair[p]) + QuadW'(pair[wrap(p+2)]);
      et_qq[p] <= et_q[p];
    end
  end

  // Pick the window halves
  logic [N_PHI-1:0][QuadW-1:0] first_a;
  logic [N_PHI-1:0][QuadW-1:0] first_b;
  logic [N_PHI-1:0][QuadW-1:0] second_a;
  logic [N_PHI-1:0][QuadW-1:0] second_b;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      case (LEN)
        7: begin
          first_a[p]  = run4[wrap(p-3)];
          first_b[p]  = run3[wrap(p+1)];
          second_a[p] = '0;
          second_b[p] = '0;
        end
        9: begin
          first_a[p]  = run4[wrap(p-4)];
          first_b[p]  = run4[p];
          second_a[p] = QuadW'(et_qq[wrap(p+4)]);
          second_b[p] = '0;
        end
        default: begin
          first_a[p]  = run4[wrap(p-5)];
          first_b[p]  = run4[wrap(p-1)];
          second_a[p] = run3[wrap(p+3)];
          second_b[p] = '0;
        end
      endcase
    end
  end

  // Add each half in slices
  lo_t [N_PHI-1:0] first_lo;
  logic [N_PHI-1:0] first_carry;
  hi_t [N_PHI-1:0] first_hi;
  logic [N_PHI-1:0][1:0] first_top;
  lo_t [N_PHI-1:0] second_lo;
  logic [N_PHI-1:0] second_carry;
  hi_t [N_PHI-1:0] second_hi;
  logic [N_PHI-1:0][1:0] second_top;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      {first_carry[p], first_lo[p]} <= (LO_W + 1)'(first_a[p][LO_W-1:0]) + (LO_W + 1)'(first_b[p][LO_W-1:0]);
      {second_carry[p], second_lo[p]} <= (LO_W + 1)'(second_a[p][LO_W-1:0]) + (LO_W + 1)'(second_b[p][LO_W-1:0]);
      first_top[p] <= {first_a[p][LO_W], first_b[p][LO_W]};
      second_top[p] <= {second_a[p][LO_W], second_b[p][LO_W]};
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      first_hi[p]  <= HI_W'(first_top[p][1]) + HI_W'(first_top[p][0]) + HI_W'(first_carry[p]);
      second_hi[p] <= HI_W'(second_top[p][1]) + HI_W'(second_top[p][0]) + HI_W'(second_carry[p]);
    end
  end

  // Join the halves
  logic [N_PHI-1:0] sum_carry;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      {sum_carry[p], sum_lo[p]} <= (LO_W + 1)'(first_lo[p]) + (LO_W + 1)'(second_lo[p]);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      sum_hi[p] <= first_hi[p] + second_hi[p] + HI_W'(sum_carry[p]);
    end
  end

endmodule
