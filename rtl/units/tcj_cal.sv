// Tower calibration

module tcj_cal
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.cal cfg,
    tcj_ram_if.slave ram,
    tcj_raw_strip_if.sink raw,
    tcj_cal_strip_if.source strip,
    tcj_flag_if.source flag,
    tcj_status_if.cal status
);

  localparam int MaskWords = N_PHI / 32;
  localparam int RoundBits = 4;
  localparam int TripleW = RAW_ET_W + 2;
  localparam int MultipleW = RAW_ET_W + 3;
  localparam int ProductW = RAW_ET_W + GAIN_W;
  localparam int GainGroup = 8;
  localparam int GainCopies = N_PHI / GainGroup;

  if (MaskWords < 1 || GAIN_W != 10 || ProductW - RoundBits != CET_W) begin : g_check
    $error("tcj_cal needs N_PHI of at least 32, 10-bit gains and 15-bit calibrated ET");
  end

  typedef struct packed {
    logic [CET_W-1:0] sum;
    logic [CET_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t compress(input logic [CET_W-1:0] a, input logic [CET_W-1:0] b,
                                           input logic [CET_W-1:0] c);
    return '{sum: a ^ b ^ c, carry: ((a & b) | (a & c) | (b & c)) << 1};
  endfunction

  // Magnitude of one radix-16 Booth digit times E
  // A negative digit has the magnitude of its four low bits inverted.
  function automatic logic [MultipleW-1:0] booth_multiple(
      input logic [4:0] digit_bits, input logic [RAW_ET_W-1:0] e, input logic [TripleW-1:0] triple,
      input logic [MultipleW-1:0] five, input logic [MultipleW-1:0] seven);
    logic [3:0] select;
    logic [MultipleW-1:0] multiple;

    select = digit_bits[3:0] ^ {4{digit_bits[4]}};
    case (select)
      4'b0001, 4'b0010: multiple = MultipleW'(e);
      4'b0011, 4'b0100: multiple = MultipleW'(e) << 1;
      4'b0101, 4'b0110: multiple = MultipleW'(triple);
      4'b0111, 4'b1000: multiple = MultipleW'(e) << 2;
      4'b1001, 4'b1010: multiple = five;
      4'b1011, 4'b1100: multiple = MultipleW'(triple) << 1;
      4'b1101, 4'b1110: multiple = seven;
      4'b1111: multiple = MultipleW'(e) << 3;
      default: multiple = '0;
    endcase
    return multiple;
  endfunction

  // Form (e * g + 8) >> 4 as two rows
  // The three Booth rows are added modulo 2^19, where the product always fits,
  // so a negative row needs no sign extension. The +1 of each negative row and
  // the rounding 8 take free low bits of the rows above, and the carry out of
  // the low four bits takes the free low bit of the carry row.
  function automatic carry_save_t product_rows(
      input logic [RAW_ET_W-1:0] e, input logic [TripleW-1:0] triple,
      input logic [MultipleW-1:0] five, input logic [MultipleW-1:0] seven,
      input logic [GAIN_W-1:0] g);
    logic low_negative;
    logic middle_negative;
    logic [ProductW-1:0] low_row;
    logic [CET_W-1:0] middle_row;
    logic [CET_W-1:0] top_row;
    logic low_carry;
    carry_save_t level;

    low_negative = g[3];
    middle_negative = g[7];
    low_row = ProductW'(booth_multiple({g[3:0], 1'b0}, e, triple, five, seven)) ^
        {ProductW{low_negative}};
    middle_row = CET_W'(booth_multiple(g[7:3], e, triple, five, seven)) ^ {CET_W{middle_negative}};
    top_row = (CET_W'(booth_multiple({2'b00, g[9:7]}, e, triple, five, seven)) << 4) |
        CET_W'(middle_negative);
    low_carry = low_row[3] || (low_row[2:0] == '1 && low_negative);

    level = compress(low_row[ProductW-1:RoundBits], middle_row, top_row);
    level.carry[0] = low_carry;
    return level;
  endfunction

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Refill during the first event on the live bank
  typedef enum logic [1:0] {
    REFILL_WAIT,
    REFILL_COPY,
    REFILL_DONE
  } refill_state_e;

  refill_state_e refill_state;
  logic refill_start;
  logic refill_wr;

  assign refill_start = cfg.refill_req && raw.valid && raw.first && (raw.bank == cfg.live_bank)
      && (refill_state == REFILL_WAIT);
  assign refill_wr = !cfg.soft_rst && raw.valid && (refill_start || refill_state == REFILL_COPY);

  always_ff @(posedge clk) begin
    if (clear) begin
      refill_state <= REFILL_WAIT;
      cfg.cal_refill_done <= 1'b0;
    end else begin
      cfg.cal_refill_done <= refill_wr && raw.last;
      case (refill_state)
        REFILL_WAIT: begin
          if (refill_start) refill_state <= raw.last ? REFILL_DONE : REFILL_COPY;
        end
        REFILL_COPY: begin
          if (raw.valid && raw.last) refill_state <= REFILL_DONE;
        end
        REFILL_DONE: begin
          if (!cfg.refill_req) refill_state <= REFILL_WAIT;
        end
        default: refill_state <= REFILL_WAIT;
      endcase
    end
  end

  // Read the row of the strip after next from a registered request
  // The strips of an event follow each other, so the strip after next of a
  // strip below N_ETA - 2 is two etas on in the same bank. Otherwise, and
  // after a clear, that strip can only open an event or be the second strip
  // of one whose bank is not known yet. Row one is then read ahead in both
  // banks, and the first row of an event comes from the held copies.
  logic read_next;
  logic rd_en;
  logic rd_bank;
  logic [ETA_BITS-1:0] rd_row;
  logic [N_PHI-1:0] rd_mask;
  logic [GainCopies-1:0][N_BINS-1:0][GAIN_W-1:0] rd_gain;
  logic rd_parity_err;
  logic in_valid;
  logic in_refill;
  logic [ETA_BITS-1:0] in_eta;
  logic in_bank;

  assign read_next = raw.valid && raw.eta < ETA_BITS'(N_ETA - 2) && !clear;

  always_ff @(posedge clk) begin
    if (clear) begin
      rd_en <= 1'b0;
    end else begin
      rd_en <= read_next;
    end
  end

  always_ff @(posedge clk) begin
    rd_bank <= raw.bank;
    rd_row  <= read_next ? raw.eta + ETA_BITS'(2) : ETA_BITS'(1);
  end

  tcj_lut_banks #(
      .ROWS(N_ETA),
      .MASK_WORDS(MaskWords),
      .GAIN_COPIES(GainCopies),
      .HELD_FIRST_ROW(1'b1)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(rd_en),
      .rd_bank(rd_bank),
      .rd_ahead(!rd_en),
      .rd_row(rd_row),
      .next_bank(raw.bank),
      .next_first(raw.first),
      .data_valid(in_valid),
      .data_bank(in_bank),
      .data_row(in_eta),
      .rd_mask(rd_mask),
      .rd_gain(rd_gain),
      .rd_parity_err(rd_parity_err),
      .refill_wr(in_refill),
      .idle_bank(!cfg.live_bank),
      .parity_test(cfg.parity_test),
      .ram(ram)
  );

  // Register the incoming strip with its one-hot ET bin and 3, 5 and 7 * ET
  logic in_first;
  logic in_last;
  logic [TAG_W-1:0] in_tag;
  raw_tower_t [N_PHI-1:0] in_tower;
  logic [N_PHI-1:0][N_BINS-1:0] in_bin;
  logic [N_PHI-1:0][TripleW-1:0] in_triple;
  logic [N_PHI-1:0][MultipleW-1:0] in_five;
  logic [N_PHI-1:0][MultipleW-1:0] in_seven;
  logic [N_PHI-1:0] in_sat;

  always_ff @(posedge clk) begin
    if (clear) begin
      in_valid  <= 1'b0;
      in_refill <= 1'b0;
    end else begin
      in_valid  <= raw.valid;
      in_refill <= refill_wr;
    end
  end

  // Stage registers load in every cycle, because each stage reads its inputs
  // only under its valid. This keeps the valids off the enables of a thousand flops.
  always_ff @(posedge clk) begin
    in_first <= raw.first;
    in_last  <= raw.last;
    in_eta   <= raw.eta;
    in_tag   <= raw.tag;
    in_bank  <= raw.bank;
    in_tower <= raw.tower;
    for (int p = 0; p < N_PHI; p++) begin
      in_bin[p] <= N_BINS'(1) << et_bin(raw.tower[p].et);
      in_triple[p] <= TripleW'(raw.tower[p].et) + (TripleW'(raw.tower[p].et) << 1);
      in_five[p] <= MultipleW'(raw.tower[p].et) + (MultipleW'(raw.tower[p].et) << 2);
      in_seven[p] <= (MultipleW'(raw.tower[p].et) << 3) - MultipleW'(raw.tower[p].et);
      in_sat[p] <= raw.tower[p].et == RAW_ET_SAT;
    end
  end

  // Select each tower's gain and reduce its Booth rows to two
  // The parity check of the row ends late in this stage, so the products
  // are formed from the stored gains and mask, and the output stage selects
  // the unity-gain product after the add. Every group of eight towers takes
  // its gains from a copy of the row with bank selects of its own.
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic [ETA_BITS-1:0] prod_eta;
  logic [TAG_W-1:0] prod_tag;
  logic prod_bank;
  logic [N_PHI-1:0] prod_sat;
  logic [N_PHI-1:0] prod_em;
  logic [N_PHI-1:0][HOE_W-1:0] prod_hoe;
  logic [N_PHI-1:0] prod_mask;
  logic [N_PHI-1:0][RAW_ET_W-1:0] prod_et;
  carry_save_t [N_PHI-1:0] prod_rows;
  logic [N_PHI-1:0][GAIN_W-1:0] gain;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      gain[p] = '0;
      for (int b = 0; b < N_BINS; b++) begin
        gain[p] = gain[p] | (in_bin[p][b] ? rd_gain[p/GainGroup][b] : '0);
      end
      if (rd_mask[p]) gain[p] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod_first <= in_first;
    prod_last  <= in_last;
    prod_eta   <= in_eta;
    prod_tag   <= in_tag;
    prod_bank  <= in_bank;
    for (int p = 0; p < N_PHI; p++) begin
      prod_sat[p]  <= in_sat[p];
      prod_em[p]   <= in_tower[p].em;
      prod_hoe[p]  <= in_tower[p].hoe;
      prod_mask[p] <= rd_mask[p];
      prod_et[p]   <= in_tower[p].et;
      prod_rows[p] <= product_rows(in_tower[p].et, in_triple[p], in_five[p], in_seven[p], gain[p]);
    end
  end

  // Post the parity error once per strip
  always_ff @(posedge clk) begin
    if (clear) begin
      flag.valid <= 1'b0;
      status.cal_parity <= 1'b0;
    end else begin
      flag.valid <= in_valid && rd_parity_err;
      status.cal_parity <= in_valid && rd_parity_err;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      flag.tag <= in_tag;
    end
  end

  assign flag.flags = flags_t'(1) << FLAG_CAL_PARITY;

  // Give every tower its own copy of the output enable, and every group of
  // eight towers a copy of the fallback, which selects only after the add
  localparam int FallbackGroup = 8;

  logic [N_PHI-1:0] out_enable;
  logic [N_PHI/FallbackGroup-1:0] fallback;

  tcj_copies #(
      .COPIES(N_PHI),
      .CLEAR (1'b1)
  ) u_out_enable (
      .clk  (clk),
      .clear(clear),
      .d    (in_valid),
      .q    (out_enable)
  );

  tcj_copies #(
      .COPIES(N_PHI / FallbackGroup),
      .CLEAR (1'b1)
  ) u_fallback (
      .clk  (clk),
      .clear(clear),
      .d    (rd_parity_err),
      .q    (fallback)
  );

  // Add the two rows, or take the unity-gain product of a bad row
  // A bad row also masks no tower.
  logic [N_PHI-1:0][CET_W-1:0] unity;
  logic [N_PHI-1:0] bad_row;
  logic [N_PHI-1:0] zeroed;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      unity[p]   = CET_W'((ProductW'(prod_et[p]) << GAIN_FRAC) >> RoundBits);
      bad_row[p] = fallback[p/FallbackGroup];
      zeroed[p]  = prod_mask[p] && !bad_row[p];
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      strip.valid <= 1'b0;
    end else begin
      strip.valid <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      strip.first <= prod_first;
      strip.last  <= prod_last;
      strip.eta   <= prod_eta;
      strip.tag   <= prod_tag;
      strip.bank  <= prod_bank;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      if (out_enable[p]) begin
        strip.tower[p].sat <= prod_sat[p] && !zeroed[p];
        strip.tower[p].em  <= prod_em[p] && !zeroed[p];
        strip.tower[p].hoe <= zeroed[p] ? '0 : prod_hoe[p];
        strip.tower[p].et  <= bad_row[p] ? unity[p] : prod_rows[p].sum + prod_rows[p].carry;
      end
    end
  end

endmodule
