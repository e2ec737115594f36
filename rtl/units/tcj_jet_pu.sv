// Jet slot compaction and pile-up subtraction

module tcj_jet_pu
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_PHI-1:0] peak,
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
    output logic [N_JET_SLOTS-1:0] slot_sat,
    output logic [N_JET_SLOTS-1:0][E_W-1:0] slot_et,
    output logic [N_JET_SLOTS-1:0] slot_negative
);

  localparam int Rows = K_DIGITS + 1;
  localparam int Levels = 4;
  localparam logic [9:0] RoundUp = 10'd255;

  typedef booth_t [K_DIGITS-1:0] digits_t;

  if (csa_rows_after(Rows, Levels) != 2) begin : g_rows_check
    $error("tcj_jet_pu: carry-save tree does not end in two rows");
  end
  if (pileup_k_max() >= (1 << K_W)) begin : g_k_check
    $error("tcj_jet_pu: pile-up scale does not fit K_W bits");
  end

  // Recode -K as Booth digits, because the product is subtracted
  function automatic digits_t scale_digits(input int ce);
    logic [2*K_DIGITS:0] k;
    digits_t digits;
    k = {(2 * K_DIGITS - K_W)'(0), pileup_k(ce), 1'b0};
    for (int i = 0; i < K_DIGITS; i++) begin
      digits[i] = booth_digit(k[2*i+:3]);
      digits[i].negative = (digits[i].once || digits[i].twice) && !digits[i].negative;
    end
    return digits;
  endfunction

  // Round up and add one for each complemented row
  function automatic logic [9:0] low_of(input int ce);
    digits_t digits;
    logic [9:0] low;
    digits = scale_digits(ce);
    low = RoundUp;
    for (int i = 0; i < K_DIGITS; i++) low += 10'(digits[i].negative);
    return low;
  endfunction

  // Tabulate the digits and constant of every row
  typedef digits_t [N_ETA-1:0] digit_table_t;
  typedef logic [N_ETA-1:0][9:0] low_table_t;

  function automatic digit_table_t digit_table();
    digit_table_t table_rows;
    for (int ce = 0; ce < N_ETA; ce++) table_rows[ce] = scale_digits(ce);
    return table_rows;
  endfunction

  function automatic low_table_t low_table();
    low_table_t table_rows;
    for (int ce = 0; ce < N_ETA; ce++) table_rows[ce] = low_of(ce);
    return table_rows;
  endfunction

  localparam digit_table_t DigitTable = digit_table();
  localparam low_table_t LowTable = low_table();

  // Register the peak map
  logic [N_PHI-1:0] peak_q;
  logic [N_PHI-1:0] window_sat_q;

  always_ff @(posedge clk) begin
    peak_q <= peak;
    window_sat_q <= window_sat;
  end

  // Compact the low slices
  // A group of four can hold several peaks, and its slot takes the lowest in phi.
  // Each slot takes its own copy of the digits, cleared where it has no peak, so that
  // no register drives the partial products of every slot.
  logic [N_JET_SLOTS-1:0][3:0] pick;
  logic [N_JET_SLOTS-1:0] valid_1;
  logic [N_JET_SLOTS-1:0] sat_1;
  lo_t [N_JET_SLOTS-1:0] sum_lo_1;
  lo_t [N_JET_SLOTS-1:0] annulus_lo_1;
  digits_t [N_JET_SLOTS-1:0] digits_1;
  logic [9:0] low_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      logic [3:0] lowest;
      logic found;
      logic any_sat;
      lo_t sum_pick;
      lo_t annulus_pick;

      // Keep the lowest peak of the group
      found = 1'b0;
      for (int i = 0; i < 4; i++) begin
        lowest[i] = peak_q[4*j+i] && !found;
        found |= peak_q[4*j+i];
      end

      // Select its sums
      any_sat = 1'b0;
      sum_pick = '0;
      annulus_pick = '0;
      for (int i = 0; i < 4; i++) begin
        if (lowest[i]) begin
          any_sat |= window_sat_q[4*j+i];
          sum_pick |= sum_lo[4*j+i];
          annulus_pick |= annulus_lo[4*j+i];
        end
      end

      valid_1[j] <= found;
      sat_1[j] <= any_sat;
      sum_lo_1[j] <= sum_pick;
      annulus_lo_1[j] <= annulus_pick;
      pick[j] <= lowest;
      digits_1[j] <= found ? DigitTable[ctl[5+HALF].eta] : '0;
    end
    low_1 <= LowTable[ctl[5+HALF].eta];
  end

  // Compact the high slices and select the partial products
  // A row is kept as its selected and complemented multiple of A and its sign, which
  // also fills the bits below and above it. The next stage is then a carry-save tree alone.
  logic [N_JET_SLOTS-1:0] valid_2;
  logic [N_JET_SLOTS-1:0] sat_2;
  logic [N_JET_SLOTS-1:0][E_W-1:0] sum_2;
  logic [N_JET_SLOTS-1:0][K_DIGITS-1:0][E_W:0] part_2;
  logic [N_JET_SLOTS-1:0][K_DIGITS-1:0] negative_2;
  logic [9:0] low_2;

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_JET_SLOTS; j++) begin
      hi_t sum_pick;
      hi_t annulus_pick;
      logic [E_W-1:0] annulus;
      sum_pick = '0;
      annulus_pick = '0;
      for (int i = 0; i < 4; i++) begin
        if (pick[j][i]) begin
          sum_pick |= sum_hi[4*j+i];
          annulus_pick |= annulus_hi[4*j+i];
        end
      end
      annulus = {annulus_pick, annulus_lo_1[j]};
      for (int i = 0; i < K_DIGITS; i++) begin
        logic [E_W:0] magnitude;
        magnitude = digits_1[j][i].twice ? {annulus, 1'b0} : digits_1[j][i].once ? {1'b0, annulus} : '0;
        part_2[j][i] <= digits_1[j][i].negative ? ~magnitude : magnitude;
        negative_2[j][i] <= digits_1[j][i].negative;
      end
      sum_2[j] <= {sum_pick, sum_lo_1[j]};
    end
    valid_2 <= valid_1;
    sat_2   <= sat_1;
    low_2   <= low_1;
  end

  // Reduce 1024 S + 255 - A K to two rows
  // E = 4 S - ((A K) >> 8) is taken as (1024 S + 255 - A K) >> 8, which needs no
  // separate floor. A negative digit complements its whole row, and the low constant
  // carries the ones that this leaves out.
  logic [N_JET_SLOTS-1:0][1:0][Q_W-1:0] pair_3;
  logic [N_JET_SLOTS-1:0] valid_3;
  logic [N_JET_SLOTS-1:0] sat_3;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_product
    logic [Rows-1:0][Q_W-1:0] rows;
    logic [1:0][Q_W-1:0] reduced;

    always_comb begin
      for (int i = 0; i < K_DIGITS; i++) begin
        logic [Q_W-1:0] fill;
        fill = negative_2[j][i] ? Q_W'((1 << (2 * i)) - 1) : '0;
        rows[i] = (Q_W'({{(Q_W - E_W - 1) {negative_2[j][i]}}, part_2[j][i]}) << (2 * i)) | fill;
      end
      rows[K_DIGITS] = {sum_2[j], low_2};
    end

    tcj_csa #(
        .N_IN  (Rows),
        .WIDTH (Q_W),
        .LEVELS(Levels)
    ) u_csa (
        .rows(rows),
        .reduced(reduced)
    );

    always_ff @(posedge clk) begin
      pair_3[j] <= reduced;
    end
  end

  always_ff @(posedge clk) begin
    valid_3 <= valid_2;
    sat_3   <= sat_2;
  end

  // Add the low slice
  logic [N_JET_SLOTS-1:0][Q_W-1:LO_W] sum_4;
  logic [N_JET_SLOTS-1:0][Q_W-1:LO_W] carry_4;
  logic [N_JET_SLOTS-1:0] low_carry_4;
  logic [N_JET_SLOTS-1:0][7:0] low_4;
  logic [N_JET_SLOTS-1:0] valid_4;
  logic [N_JET_SLOTS-1:0] sat_4;

  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_low
    logic [1:0][Q_W-1:0] pair;
    // verilator lint_off UNUSEDSIGNAL
    // The bits below the 1/256 GeV point only feed the carry
    logic [LO_W-1:0] low;
    // verilator lint_on UNUSEDSIGNAL
    logic low_carry;

    assign pair = pair_3[j];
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
    sat_4   <= sat_3;
  end

  // Add the middle slice and find the sign
  // The clamp of a negative E to zero is left to the output stage of the calibration,
  // to keep a 24-bit select off the end of this 16-bit add.
  for (genvar j = 0; j < N_JET_SLOTS; j++) begin : g_middle
    logic [LO_W-1:0] middle;
    logic middle_carry;
    logic [1:0] top;
    // verilator lint_off UNUSEDSIGNAL
    // The low bit only carries the low slice's carry in
    logic unused_carry_in;
    // verilator lint_on UNUSEDSIGNAL

    // Take the carry in through a low bit, to keep the add a single two-input add
    assign {middle_carry, middle, unused_carry_in} = (LO_W + 2)'({sum_4[j][2*LO_W-1:LO_W], low_carry_4[j]})
        + (LO_W + 2)'({carry_4[j][2*LO_W-1:LO_W], low_carry_4[j]});
    assign top = sum_4[j][Q_W-1:2*LO_W] + carry_4[j][Q_W-1:2*LO_W];

    always_ff @(posedge clk) begin
      slot_et[j] <= {middle, low_4[j]};
      slot_negative[j] <= middle_carry ? (top[1] ^ top[0]) : top[1];
    end
  end

  always_ff @(posedge clk) begin
    slot_valid <= valid_4;
    slot_sat   <= sat_4;
  end

endmodule
