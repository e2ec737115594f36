// Jet calibration and output slots

module tcj_jet_cal
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_JET_SLOTS-1:0] slot_valid,
    input logic [N_JET_SLOTS-1:0][1:0] slot_offset,
    input logic [N_JET_SLOTS-1:0] slot_sat,
    input logic [N_JET_SLOTS-1:0][E_W-1:0] slot_et,
    input logic [N_BINS-1:0][GAIN_W-1:0] gain_row,
    input logic gain_bad,
    // verilator lint_off UNUSEDSIGNAL
    // Only some ages of the strip record are read here
    input strip_ctl_t [CTL_DEPTH-1:0] ctl,
    // verilator lint_on UNUSEDSIGNAL
    output slot_t [N_JET_SLOTS-1:0] slot
);

  localparam int Rows = GAIN_W + 1;
  localparam int Rows1 = csa_rows_after(Rows, 3);
  localparam int Rows2 = csa_rows_after(Rows1, 2);
  localparam int RoundBit = 14;
  localparam int ResultLsb = 15;

  if (Rows2 != 2) begin : g_rows_check
    $error("tcj_jet_cal: carry-save tree does not end in two rows");
  end

  // Select the gain of each slot's bin
  logic [N_JET_SLOTS-1:0][GAIN_W-1:0] gain_1;
  logic [N_JET_SLOTS-1:0][E_W-1:0] et_1;
  logic [N_JET_SLOTS-1:0] valid_1;
  logic [N_JET_SLOTS-1:0][1:0] offset_1;
  logic [N_JET_SLOTS-1:0] sat_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      gain_1[j] <= gain_bad ? GAIN_UNITY : gain_row[jet_bin(slot_et[j][E_W-1:8])];
    end
    et_1 <= slot_et;
    valid_1 <= slot_valid;
    offset_1 <= slot_offset;
    sat_1 <= slot_sat;
  end

  // Reduce E g + 2^14 in carry-save form
  logic [N_JET_SLOTS-1:0][Rows1-1:0][PROD_W-1:0] part_2;
  logic [N_JET_SLOTS-1:0] valid_2;
  logic [N_JET_SLOTS-1:0][1:0] offset_2;
  logic [N_JET_SLOTS-1:0] sat_2;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_product
    logic [ Rows-1:0][PROD_W-1:0] rows;
    logic [Rows1-1:0][PROD_W-1:0] reduced;

    always_comb begin
      for (int i = 0; i < GAIN_W; i++) begin
        rows[i] = gain_1[j][i] ? (PROD_W'(et_1[j]) << i) : '0;
      end
      rows[GAIN_W] = PROD_W'(1) << RoundBit;
    end

    tcj_csa #(
        .N_IN  (Rows),
        .WIDTH (PROD_W),
        .LEVELS(3)
    ) u_csa (
        .rows(rows),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      part_2[j] <= reduced;
    end
  end

  always_ff @(posedge clk) begin
    valid_2 <= valid_1;
    offset_2 <= offset_1;
    sat_2 <= sat_1;
  end

  // Finish the reduction, add the low slice
  logic [N_JET_SLOTS-1:0][2*LO_W-1:LO_W] sum_3;
  logic [N_JET_SLOTS-1:0][2*LO_W-1:LO_W] carry_3;
  logic [N_JET_SLOTS-1:0] low_carry_3;
  logic [N_JET_SLOTS-1:0] low_bit_3;
  logic [N_JET_SLOTS-1:0] top_nonzero_3;
  logic [N_JET_SLOTS-1:0] top_up_nonzero_3;
  logic [N_JET_SLOTS-1:0] valid_3;
  logic [N_JET_SLOTS-1:0][1:0] offset_3;
  logic [N_JET_SLOTS-1:0] sat_3;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_low
    logic [1:0][PROD_W-1:0] pair;
    // verilator lint_off UNUSEDSIGNAL
    // Only the top bit of the low slice is kept, the rest feeds the carry
    logic [LO_W-1:0] low;
    // verilator lint_on UNUSEDSIGNAL
    logic low_carry;
    logic [1:0] top;

    tcj_csa #(
        .N_IN  (Rows1),
        .WIDTH (PROD_W),
        .LEVELS(2)
    ) u_csa (
        .rows(part_2[j]),
        .reduced(pair)
    );

    assign {low_carry, low} = (LO_W + 1)'(pair[0][LO_W-1:0]) + (LO_W + 1)'(pair[1][LO_W-1:0]);
    assign top = pair[0][PROD_W-1:2*LO_W] + pair[1][PROD_W-1:2*LO_W];

    // The top bits are tested for both values of the middle carry, to keep the 16-bit slice alone
    always_ff @(posedge clk) begin
      sum_3[j] <= pair[0][2*LO_W-1:LO_W];
      carry_3[j] <= pair[1][2*LO_W-1:LO_W];
      low_carry_3[j] <= low_carry;
      low_bit_3[j] <= low[ResultLsb];
      top_nonzero_3[j] <= (top != 2'd0);
      top_up_nonzero_3[j] <= (top != 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    valid_3 <= valid_2;
    offset_3 <= offset_2;
    sat_3 <= sat_2;
  end

  // Add the middle slice and saturate
  logic [ETA_BITS-1:0] centre_eta;
  logic edge_window;

  assign centre_eta  = ctl[SLOT_OUT_AGE].eta;
  assign edge_window = (int'(centre_eta) < HALF) || (int'(centre_eta) > N_ETA - 1 - HALF);

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_out
    logic [LO_W-1:0] middle;
    logic middle_carry;
    logic overflow;
    obj_t obj;

    assign {middle_carry, middle} = (LO_W + 1)'(sum_3[j]) + (LO_W + 1)'(carry_3[j]) + (LO_W + 1)'(low_carry_3[j]);
    assign overflow = (middle_carry ? top_up_nonzero_3[j] : top_nonzero_3[j]) || middle[LO_W-1];

    always_comb begin
      obj = '0;
      obj.et = (sat_3[j] || overflow) ? OBJ_ET_MAX : {middle[LO_W-2:0], low_bit_3[j]};
      obj.eta = OBJ_ETA_W'(centre_eta);
      obj.phi = OBJ_PHI_W'(4 * j) | OBJ_PHI_W'(offset_3[j]);
      obj.quality[QUAL_JET_SAT] = sat_3[j];
      obj.quality[QUAL_JET_EDGE] = edge_window;
    end

    always_ff @(posedge clk) begin
      slot[j].valid <= valid_3[j];
      slot[j].obj   <= valid_3[j] ? obj : '0;
    end
  end

endmodule
