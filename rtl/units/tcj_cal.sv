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
  localparam int RoundHalf = 1 << (RoundBits - 1);
  localparam int LowW = 6;
  localparam int ProductRows = GAIN_W + 1;
  localparam int ProductW = RAW_ET_W + GAIN_W;
  localparam int UnityShift = GAIN_FRAC - RoundBits;

  if (MaskWords < 1) begin : g_phi_check
    $error("tcj_cal needs N_PHI of at least 32");
  end

  typedef struct packed {
    logic [CET_W-1:0] sum;
    logic [CET_W-1:0] carry;
  } carry_save_t;

  // Carry-save form of (e * g + 8) >> 4. Partial products below bit 4 are
  // summed apart and only their carry enters the array, so the final add
  // in the next stage is a single CET_W-bit add.
  function automatic carry_save_t gain_product(input logic [RAW_ET_W-1:0] e,
                                               input logic [GAIN_W-1:0] g);
    logic [LowW-1:0] low;
    logic [ProductRows-1:0][CET_W-1:0] rows;
    carry_save_t acc;
    logic [CET_W-1:0] sum;

    low = LowW'(RoundHalf);
    for (int j = 0; j < RoundBits; j++) begin
      if (g[j]) low += LowW'(e[RoundBits-1:0] & RoundBits'((1 << (RoundBits - j)) - 1)) << j;
    end

    for (int j = 0; j < GAIN_W; j++) begin
      rows[j] = g[j] ? CET_W'((ProductW'(e) << j) >> RoundBits) : '0;
    end
    rows[GAIN_W] = CET_W'(low >> RoundBits);

    acc.sum = rows[0];
    acc.carry = rows[1];
    for (int k = 2; k < ProductRows; k++) begin
      sum       = acc.sum ^ acc.carry ^ rows[k];
      acc.carry = ((acc.sum & acc.carry) | (acc.sum & rows[k]) | (acc.carry & rows[k])) << 1;
      acc.sum   = sum;
    end
    return acc;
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

  // Read the row addressed by the incoming strip
  logic [N_PHI-1:0] rd_mask;
  logic [N_BINS-1:0][GAIN_W-1:0] rd_gain;
  logic rd_parity_err;

  tcj_lut_banks #(
      .ROWS(N_ETA),
      .MASK_WORDS(MaskWords)
  ) u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(raw.valid),
      .rd_bank(raw.bank),
      .rd_row(raw.eta),
      .rd_mask(rd_mask),
      .rd_gain(rd_gain),
      .rd_parity_err(rd_parity_err),
      .refill_wr(refill_wr),
      .idle_bank(!cfg.live_bank),
      .parity_test(cfg.parity_test),
      .ram(ram)
  );

  // Register the incoming strip
  logic in_valid;
  logic in_first;
  logic in_last;
  logic [ETA_BITS-1:0] in_eta;
  logic [TAG_W-1:0] in_tag;
  logic in_bank;
  raw_tower_t [N_PHI-1:0] in_tower;

  always_ff @(posedge clk) begin
    if (clear) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= raw.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (raw.valid) begin
      in_first <= raw.first;
      in_last  <= raw.last;
      in_eta   <= raw.eta;
      in_tag   <= raw.tag;
      in_bank  <= raw.bank;
      in_tower <= raw.tower;
    end
  end

  // Select each tower's gain and start the product
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic [ETA_BITS-1:0] prod_eta;
  logic [TAG_W-1:0] prod_tag;
  logic prod_bank;
  logic prod_parity_err;
  raw_tower_t [N_PHI-1:0] prod_tower;
  logic [N_PHI-1:0] prod_mask;
  carry_save_t [N_PHI-1:0] prod_cs;

  always_ff @(posedge clk) begin
    if (clear) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prod_first <= in_first;
      prod_last <= in_last;
      prod_eta <= in_eta;
      prod_tag <= in_tag;
      prod_bank <= in_bank;
      prod_parity_err <= rd_parity_err;
      prod_tower <= in_tower;
      prod_mask <= rd_mask;
      for (int p = 0; p < N_PHI; p++) begin
        prod_cs[p] <= gain_product(in_tower[p].et, rd_gain[et_bin(in_tower[p].et)]);
      end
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

  // Finish the product, apply the fallback and the mask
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
      for (int p = 0; p < N_PHI; p++) begin
        if (prod_mask[p] && !prod_parity_err) begin
          strip.tower[p] <= '0;
        end else begin
          strip.tower[p].sat <= prod_tower[p].et == RAW_ET_SAT;
          strip.tower[p].em <= prod_tower[p].em;
          strip.tower[p].hoe <= prod_tower[p].hoe;
          strip.tower[p].et <= prod_parity_err ? CET_W'(prod_tower[p].et) << UnityShift
              : prod_cs[p].sum + prod_cs[p].carry;
        end
      end
    end
  end

endmodule
