// Jet calibration and output slots

module tcj_jet_cal
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_JET_SLOTS-1:0] slot_valid,
    input logic [N_JET_SLOTS-1:0] slot_sat,
    input logic [N_JET_SLOTS-1:0][E_W-1:0] slot_et,
    input logic [N_JET_SLOTS-1:0] slot_negative,
    input logic [N_BINS-1:0][GAIN_W-1:0] gain_row,
    input logic gain_bad,
    // verilator lint_off UNUSEDSIGNAL
    // Only some ages of the strip record are read here
    input strip_ctl_t [CTL_DEPTH-1:0] ctl,
    // verilator lint_on UNUSEDSIGNAL
    output jet_pay_t [N_JET_SLOTS-1:0] pay
);

  localparam int Rows = GAIN_DIGITS + 1;
  localparam int Levels = 4;
  localparam int RoundBit = 14;
  localparam int ResultLsb = 15;
  localparam int TopShift = 2 * (GAIN_DIGITS - 1);

  if (csa_rows_after(Rows, Levels) != 2) begin : g_rows_check
    $error("tcj_jet_cal: carry-save tree does not end in two rows");
  end
  if (GAIN_W % 2 != 0) begin : g_gain_check
    $error("tcj_jet_cal: the top gain digit must be 0 or 1");
  end

  typedef booth_t [GAIN_DIGITS-1:0] digits_t;

  // Recode a gain as radix-4 digits
  function automatic digits_t gain_digits(input logic [GAIN_W-1:0] gain);
    logic [2*GAIN_DIGITS:0] bits;
    digits_t digits;
    bits = {(2 * GAIN_DIGITS - GAIN_W)'(0), gain, 1'b0};
    for (int i = 0; i < GAIN_DIGITS; i++) digits[i] = booth_digit(bits[2*i+:3]);
    return digits;
  endfunction

  // Recode and register every gain of the row
  // The row leaves the bank select a stage ahead of the slots, so the digit stage
  // holds only the bin select. Every slot has its own copy of the parity select.
  digits_t [N_BINS-1:0] row_digits;
  logic [N_JET_SLOTS-1:0] row_bad;

  always_ff @(posedge clk) begin
    for (int b = 0; b < N_BINS; b++) row_digits[b] <= gain_digits(gain_row[b]);
  end

  tcj_copies #(
      .WIDTH (1),
      .COPIES(N_JET_SLOTS)
  ) u_bad_copies (
      .clk(clk),
      .clear(1'b0),
      .d(gain_bad),
      .q(row_bad)
  );

  // Select the gain of each slot's bin
  digits_t [N_JET_SLOTS-1:0] digits_1;
  logic [N_JET_SLOTS-1:0][E_W-1:0] et_1;
  logic [N_JET_SLOTS-1:0] valid_1;
  logic [N_JET_SLOTS-1:0] sat_1;
  logic [N_JET_SLOTS-1:0] negative_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      logic [BIN_W-1:0] bin;
      bin = jet_bin(slot_et[j][E_W-1:8]);
      digits_1[j] <= row_bad[j] ? gain_digits(GAIN_UNITY) : row_digits[bin];
    end
    et_1 <= slot_et;
    valid_1 <= slot_valid;
    sat_1 <= slot_sat;
    negative_1 <= slot_negative;
  end

  // Reduce E g + 2^14 to two rows
  // Radix-4 digits of the gain, each complemented over its own bits, put their
  // correction into the next row. The top digit is 0 or 1, so its row is E << 10
  // or zero. The rounding term is a row of its own, which the tree passes down
  // to its last level, so that level is a half adder but for bit 14.
  logic [N_JET_SLOTS-1:0][1:0][PROD_W-1:0] pair_2;
  logic [N_JET_SLOTS-1:0] valid_2;
  logic [N_JET_SLOTS-1:0] sat_2;
  logic [N_JET_SLOTS-1:0] negative_2;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_product
    digits_t digit;
    logic [Rows-1:0][PROD_W-1:0] rows;
    logic [1:0][PROD_W-1:0] reduced;

    assign digit = digits_1[j];

    always_comb begin
      for (int i = 0; i < GAIN_DIGITS - 1; i++) begin
        logic [PROD_W-1:0] magnitude;
        magnitude = digit[i].twice ? PROD_W'(et_1[j]) << 1 : digit[i].once ? PROD_W'(et_1[j]) : '0;
        rows[i]   = (digit[i].negative ? ~magnitude : magnitude) << (2 * i);
        if (i > 0) rows[i][2*i-2] = digit[i-1].negative;
      end
      rows[GAIN_DIGITS-1] = digit[GAIN_DIGITS-1].once ? PROD_W'(et_1[j]) << TopShift : '0;
      rows[GAIN_DIGITS-1][TopShift-2] = digit[GAIN_DIGITS-2].negative;
      rows[Rows-1] = PROD_W'(1) << RoundBit;
    end

    tcj_csa #(
        .N_IN  (Rows),
        .WIDTH (PROD_W),
        .LEVELS(Levels)
    ) u_csa (
        .rows(rows),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      pair_2[j] <= reduced;
    end
  end

  always_ff @(posedge clk) begin
    valid_2 <= valid_1;
    sat_2 <= sat_1;
    negative_2 <= negative_1;
  end

  // Add the low slice and both choices of the middle slice
  // The middle slice is summed for a low carry of 0 and of 1, so that the output stage
  // only selects, tests the overflow and saturates.
  logic [N_JET_SLOTS-1:0] low_carry_3;
  logic [N_JET_SLOTS-1:0][1:0][LO_W-1:0] et_3;
  logic [N_JET_SLOTS-1:0][1:0] middle_carry_3;
  logic [N_JET_SLOTS-1:0] top_nonzero_3;
  logic [N_JET_SLOTS-1:0] top_up_nonzero_3;
  logic [N_JET_SLOTS-1:0] valid_3;
  logic [N_JET_SLOTS-1:0] sat_3;
  logic [N_JET_SLOTS-1:0] negative_3;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_low
    logic [1:0][PROD_W-1:0] pair;
    // verilator lint_off UNUSEDSIGNAL
    // Only the top bit of the low slice is kept, the rest feeds the carry
    logic [LO_W-1:0] low;
    // verilator lint_on UNUSEDSIGNAL
    logic low_carry;
    logic [2:0] top;
    logic [1:0][LO_W-2:0] middle;
    logic [1:0] middle_carry;
    // verilator lint_off UNUSEDSIGNAL
    // The forced low bit of the carried choice only makes its carry
    logic unused_force;
    // verilator lint_on UNUSEDSIGNAL

    assign pair = pair_2[j];

    // Sum bits 30 to 16 with their carry into bit 31, and bits 33 to 31 apart
    assign {low_carry, low} = (LO_W + 1)'(pair[0][LO_W-1:0]) + (LO_W + 1)'(pair[1][LO_W-1:0]);
    assign top = pair[0][PROD_W-1:2*LO_W-1] + pair[1][PROD_W-1:2*LO_W-1];
    assign {middle_carry[0], middle[0]} = LO_W'(pair[0][2*LO_W-2:LO_W]) + LO_W'(pair[1][2*LO_W-2:LO_W]);

    // Add one through a forced low bit, to keep the choice a single two-input add
    assign {middle_carry[1], middle[1], unused_force} = (LO_W + 1)'({pair[0][2*LO_W-2:LO_W], 1'b1})
        + (LO_W + 1)'({pair[1][2*LO_W-2:LO_W], 1'b1});

    always_ff @(posedge clk) begin
      low_carry_3[j] <= low_carry;
      et_3[j] <= {{middle[1], low[ResultLsb]}, {middle[0], low[ResultLsb]}};
      middle_carry_3[j] <= middle_carry;
      top_nonzero_3[j] <= (top != 3'd0);
      top_up_nonzero_3[j] <= (top != 3'd7);
    end
  end

  always_ff @(posedge clk) begin
    valid_3 <= valid_2;
    sat_3 <= sat_2;
    negative_3 <= negative_2;
  end

  // Select the middle slice and saturate
  // The output carries the ET and quality of each group's lowest peak. Its position
  // is added where the plateau of that peak closes. The objects leave without a
  // register, because the plateau tracker registers them on its way to the lanes.
  logic [ETA_BITS-1:0] centre_eta;
  logic edge_window;

  assign centre_eta  = ctl[SLOT_OUT_AGE].eta;
  assign edge_window = (int'(centre_eta) < HALF) || (int'(centre_eta) > N_ETA - 1 - HALF);

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_out
    logic overflow;
    jet_pay_t obj;

    assign overflow = middle_carry_3[j][low_carry_3[j]] ? top_up_nonzero_3[j] : top_nonzero_3[j];

    always_comb begin
      obj = '0;
      if (sat_3[j]) begin
        obj.et = OBJ_ET_MAX;
      end else if (negative_3[j]) begin
        obj.et = '0;
      end else if (overflow) begin
        obj.et = OBJ_ET_MAX;
      end else begin
        obj.et = et_3[j][low_carry_3[j]];
      end
      obj.quality[QUAL_JET_SAT]  = sat_3[j];
      obj.quality[QUAL_JET_EDGE] = edge_window;
    end

    assign pay[j] = valid_3[j] ? obj : '0;
  end

endmodule
