// Jet slot compaction and pile-up subtraction

module tcj_jet_pu
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_PHI-1:0] seed,
    input logic [N_PHI-1:0] window_sat,
    input lo_t [N_PHI-1:0] sum_lo,
    input hi_t [N_PHI-1:0] sum_hi,
    input lo_t [N_PHI-1:0] annulus_lo,
    input hi_t [N_PHI-1:0] annulus_hi,
    // verilator lint_off UNUSEDSIGNAL
    // Only some ages of the strip record are read here
    input strip_ctl_t [CTL_DEPTH-1:0] ctl,
    // verilator lint_on UNUSEDSIGNAL
    output logic [N_JET_SLOTS-1:0] slot_valid,
    output logic [N_JET_SLOTS-1:0][1:0] slot_offset,
    output logic [N_JET_SLOTS-1:0] slot_sat,
    output logic [N_JET_SLOTS-1:0][E_W-1:0] slot_et
);

  localparam int Rows = K_W + 1;
  localparam int Rows1 = csa_rows_after(Rows, 3);
  localparam int Rows2 = csa_rows_after(Rows1, 2);
  localparam logic [9:0] RoundUp = 10'd267;

  if (Rows2 != 2) begin : g_rows_check
    $error("tcj_jet_pu: carry-save tree does not end in two rows");
  end
  if (pileup_k_max() >= (1 << K_W)) begin : g_k_check
    $error("tcj_jet_pu: pile-up scale does not fit K_W bits");
  end

  // Look up the pile-up scale
  function automatic logic [K_W-1:0] scale_of(input logic [ETA_BITS-1:0] eta);
    logic [K_W-1:0] k;
    k = '0;
    for (int ce = 0; ce < N_ETA; ce++) begin
      if (eta == ETA_BITS'(ce)) k = pileup_k(ce);
    end
    return k;
  endfunction

  // Register the seed map
  logic [N_PHI-1:0] seed_q;
  logic [N_PHI-1:0] window_sat_q;

  always_ff @(posedge clk) begin
    seed_q <= seed;
    window_sat_q <= window_sat;
  end

  // Compact the low slices
  logic [N_JET_SLOTS-1:0][3:0] pick;
  logic [N_JET_SLOTS-1:0] valid_1;
  logic [N_JET_SLOTS-1:0][1:0] offset_1;
  logic [N_JET_SLOTS-1:0] sat_1;
  lo_t [N_JET_SLOTS-1:0] sum_lo_1;
  lo_t [N_JET_SLOTS-1:0] annulus_lo_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      logic [1:0] offset;
      logic any_sat;
      lo_t sum_pick;
      lo_t annulus_pick;
      offset = '0;
      any_sat = 1'b0;
      sum_pick = '0;
      annulus_pick = '0;
      for (int i = 0; i < 4; i++) begin
        if (seed_q[4*j+i]) begin
          offset = 2'(i);
          any_sat |= window_sat_q[4*j+i];
          sum_pick |= sum_lo[4*j+i];
          annulus_pick |= annulus_lo[4*j+i];
        end
      end
      valid_1[j] <= |seed_q[4*j+:4];
      offset_1[j] <= offset;
      sat_1[j] <= any_sat;
      sum_lo_1[j] <= sum_pick;
      annulus_lo_1[j] <= annulus_pick;
      pick[j] <= seed_q[4*j+:4];
    end
  end

  // Compact the high slices
  logic [N_JET_SLOTS-1:0] valid_2;
  logic [N_JET_SLOTS-1:0][1:0] offset_2;
  logic [N_JET_SLOTS-1:0] sat_2;
  logic [N_JET_SLOTS-1:0][E_W-1:0] sum_2;
  logic [N_JET_SLOTS-1:0][E_W-1:0] annulus_2;
  logic [K_W-1:0] scale_2;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      hi_t sum_pick;
      hi_t annulus_pick;
      sum_pick = '0;
      annulus_pick = '0;
      for (int i = 0; i < 4; i++) begin
        if (pick[j][i]) begin
          sum_pick |= sum_hi[4*j+i];
          annulus_pick |= annulus_hi[4*j+i];
        end
      end
      sum_2[j] <= {sum_pick, sum_lo_1[j]};
      annulus_2[j] <= {annulus_pick, annulus_lo_1[j]};
    end
    valid_2 <= valid_1;
    offset_2 <= offset_1;
    sat_2 <= sat_1;
    scale_2 <= scale_of(ctl[6+HALF].eta);
  end

  // Reduce 1024 S + 255 - A K in carry-save form
  logic [N_JET_SLOTS-1:0][Rows1-1:0][Q_W-1:0] part_3;
  logic [N_JET_SLOTS-1:0] valid_3;
  logic [N_JET_SLOTS-1:0][1:0] offset_3;
  logic [N_JET_SLOTS-1:0] sat_3;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_product
    logic [ Rows-1:0][Q_W-1:0] rows;
    logic [Rows1-1:0][Q_W-1:0] reduced;

    // Subtract each partial product as its complement, the ones go into the constant
    always_comb begin
      for (int i = 0; i < K_W; i++) begin
        rows[i] = ~(scale_2[i] ? (Q_W'(annulus_2[j]) << i) : '0);
      end
      rows[K_W] = {sum_2[j], RoundUp};
    end

    tcj_csa #(
        .N_IN  (Rows),
        .WIDTH (Q_W),
        .LEVELS(3)
    ) u_csa (
        .rows(rows),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      part_3[j] <= reduced;
    end
  end

  always_ff @(posedge clk) begin
    valid_3 <= valid_2;
    offset_3 <= offset_2;
    sat_3 <= sat_2;
  end

  // Finish the reduction, add the low slice
  logic [N_JET_SLOTS-1:0][Q_W-1:LO_W] sum_4;
  logic [N_JET_SLOTS-1:0][Q_W-1:LO_W] carry_4;
  logic [N_JET_SLOTS-1:0] low_carry_4;
  logic [N_JET_SLOTS-1:0][7:0] low_4;
  logic [N_JET_SLOTS-1:0] valid_4;
  logic [N_JET_SLOTS-1:0][1:0] offset_4;
  logic [N_JET_SLOTS-1:0] sat_4;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_low
    logic [1:0][Q_W-1:0] pair;
    // verilator lint_off UNUSEDSIGNAL
    // The bits below the 1/256 GeV point only feed the carry
    logic [LO_W-1:0] low;
    // verilator lint_on UNUSEDSIGNAL
    logic low_carry;

    tcj_csa #(
        .N_IN  (Rows1),
        .WIDTH (Q_W),
        .LEVELS(2)
    ) u_csa (
        .rows(part_3[j]),
        .reduced(pair)
    );

    assign {low_carry, low} = (LO_W + 1)'(pair[0][LO_W-1:0]) + (LO_W + 1)'(pair[1][LO_W-1:0]);

    always_ff @(posedge clk) begin
      sum_4[j] <= pair[0][Q_W-1:LO_W];
      carry_4[j] <= pair[1][Q_W-1:LO_W];
      low_carry_4[j] <= low_carry;
      low_4[j] <= low[LO_W-1:8];
    end
  end

  always_ff @(posedge clk) begin
    valid_4 <= valid_3;
    offset_4 <= offset_3;
    sat_4 <= sat_3;
  end

  // Add the middle slice and clamp
  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_clamp
    logic [LO_W-1:0] middle;
    logic middle_carry;
    logic [1:0] top;
    logic negative;

    assign {middle_carry, middle} = (LO_W + 1)'(sum_4[j][2*LO_W-1:LO_W])
        + (LO_W + 1)'(carry_4[j][2*LO_W-1:LO_W]) + (LO_W + 1)'(low_carry_4[j]);
    assign top = sum_4[j][Q_W-1:2*LO_W] + carry_4[j][Q_W-1:2*LO_W];
    assign negative = middle_carry ? (top[1] ^ top[0]) : top[1];

    always_ff @(posedge clk) begin
      slot_et[j] <= negative ? '0 : {middle, low_4[j]};
    end
  end

  always_ff @(posedge clk) begin
    slot_valid <= valid_4;
    slot_offset <= offset_4;
    slot_sat <= sat_4;
  end

endmodule
