// Two-bank LUT row RAM

module tcj_lut_banks
  import tcj_pkg::*;
#(
    parameter int ROWS = N_ETA,
    parameter int MASK_WORDS = 0,
    localparam int MaskW = (MASK_WORDS > 0) ? MASK_WORDS * 32 : 1
) (
    input logic clk,
    input logic rst_n,

    // Datapath row read, data the next cycle
    input logic rd_en,
    input logic rd_bank,
    input logic [$clog2(ROWS)-1:0] rd_row,
    output logic [MaskW-1:0] rd_mask,
    output logic [N_BINS-1:0][GAIN_W-1:0] rd_gain,
    output logic rd_parity_err,

    // Copy the row read in this cycle into the other bank
    input logic refill_wr,

    // APB window on the idle bank
    input logic idle_bank,
    input logic parity_test,
    tcj_ram_if.slave ram
);

  localparam int RowAddrW = $clog2(ROWS);
  localparam int MaskDataW = 32;
  localparam int GainDataW = 2 * GAIN_W;
  localparam int GainWords = N_BINS / 2;
  localparam int MaskSlotW = MaskDataW + 1;
  localparam int GainSlotW = GainDataW + 1;
  localparam int GainBase = MASK_WORDS * MaskSlotW;
  localparam int RowW = GainBase + GainWords * GainSlotW;
  localparam int ApbGainHi = 16;

  if (ROWS < 2 || ROWS > (1 << ram.ROW_W)) begin : g_rows_check
    $error("tcj_lut_banks: ROWS must be 2 to %0d", 1 << ram.ROW_W);
  end
  if (MASK_WORDS + GainWords > (1 << ram.WORD_W)) begin : g_words_check
    $error("tcj_lut_banks: row has more words than the RAM window");
  end

  typedef logic [RowW-1:0] row_t;

  // Place the APB word in stored form in every slot, masked to one
  row_t apb_row;
  row_t apb_mask;
  logic [GainDataW-1:0] apb_gain_data;
  logic apb_gain_parity;

  assign apb_gain_data   = {ram.wdata[ApbGainHi+:GAIN_W], ram.wdata[GAIN_W-1:0]};
  assign apb_gain_parity = (^apb_gain_data) ^ parity_test;

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_apb_mask_word
    logic apb_mask_parity;

    assign apb_mask_parity = (^ram.wdata) ^ parity_test;
    assign apb_row[w*MaskSlotW+:MaskSlotW] = {apb_mask_parity, ram.wdata};
    assign apb_mask[w*MaskSlotW+:MaskSlotW] = {MaskSlotW{ram.word == ram.WORD_W'(w)}};
  end

  for (genvar m = 0; m < GainWords; m++) begin : g_apb_gain_word
    assign apb_row[GainBase+m*GainSlotW+:GainSlotW] = {apb_gain_parity, apb_gain_data};
    assign apb_mask[GainBase+m*GainSlotW+:GainSlotW] = {
      GainSlotW{ram.word == ram.WORD_W'(MASK_WORDS + m)}
    };
  end

  // Row bits above ROWS and the gap bits of a gain word are not stored
  // verilator lint_off UNUSEDSIGNAL
  logic unused_apb_bits;
  assign unused_apb_bits = ^{ram.row, ram.wdata};
  // verilator lint_on UNUSEDSIGNAL

  // Write the refill one cycle behind its read
  logic refill_pend;
  logic refill_bank;
  logic [RowAddrW-1:0] refill_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_pend <= 1'b0;
    end else begin
      refill_pend <= rd_en && refill_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      refill_bank <= !rd_bank;
      refill_row  <= rd_row;
    end
  end

  // Steer each single port: datapath read, then refill write, then APB
  logic [N_BANKS-1:0] dp_sel;
  logic [N_BANKS-1:0] refill_sel;
  logic [N_BANKS-1:0] apb_sel;
  logic [N_BANKS-1:0] apb_blocked;
  row_t [N_BANKS-1:0] bank_rdata;
  row_t dp_row;
  logic rd_bank_q;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic en;
    logic we;
    logic [RowAddrW-1:0] addr;
    row_t wdata;
    row_t wmask;

    assign dp_sel[b] = rd_en && (rd_bank == 1'(b));
    assign refill_sel[b] = refill_pend && (refill_bank == 1'(b)) && !dp_sel[b];
    assign apb_blocked[b] = ram.req && (idle_bank == 1'(b)) && (dp_sel[b] || refill_pend && refill_bank == 1'(b));
    assign apb_sel[b] = ram.req && (idle_bank == 1'(b)) && !apb_blocked[b];

    assign en = dp_sel[b] || refill_sel[b] || apb_sel[b];
    assign we = refill_sel[b] || (apb_sel[b] && ram.we);
    assign addr = dp_sel[b] ? rd_row : refill_sel[b] ? refill_row : RowAddrW'(ram.row);
    assign wdata = refill_sel[b] ? dp_row : apb_row;
    assign wmask = refill_sel[b] ? '1 : apb_mask;

    tcj_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(RowW)
    ) u_ram (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .wmask(wmask),
        .rdata(bank_rdata[b])
    );
  end

  // Decode the datapath row
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign dp_row = bank_rdata[rd_bank_q];

  logic [MASK_WORDS+GainWords-1:0] word_bad;

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_rd_mask_word
    assign rd_mask[w*MaskDataW+:MaskDataW] = dp_row[w*MaskSlotW+:MaskDataW];
    assign word_bad[w] = ^dp_row[w*MaskSlotW+:MaskSlotW];
  end

  if (MASK_WORDS == 0) begin : g_no_mask
    assign rd_mask = '0;
  end

  for (genvar m = 0; m < GainWords; m++) begin : g_rd_gain_word
    assign rd_gain[2*m] = dp_row[GainBase+m*GainSlotW+:GAIN_W];
    assign rd_gain[2*m+1] = dp_row[GainBase+m*GainSlotW+GAIN_W+:GAIN_W];
    assign word_bad[MASK_WORDS+m] = ^dp_row[GainBase+m*GainSlotW+:GainSlotW];
  end

  assign rd_parity_err = |word_bad;

  // Answer APB two cycles after the request
  logic apb_pend;
  logic apb_pend_read;
  logic apb_pend_bank;
  logic [ram.WORD_W-1:0] apb_pend_word;
  row_t apb_row_read;
  logic [31:0] apb_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_pend <= 1'b0;
      ram.ack  <= 1'b0;
    end else begin
      apb_pend <= ram.req;
      ram.ack  <= apb_pend;
    end
  end

  always_ff @(posedge clk) begin
    if (ram.req) begin
      apb_pend_read <= !ram.we;
      apb_pend_bank <= idle_bank;
      apb_pend_word <= ram.word;
    end
  end

  assign apb_row_read = bank_rdata[apb_pend_bank];

  always_comb begin
    apb_rdata = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (apb_pend_word == ram.WORD_W'(w)) begin
        apb_rdata = apb_row_read[w*MaskSlotW+:MaskDataW];
      end
    end
    for (int m = 0; m < GainWords; m++) begin
      if (apb_pend_word == ram.WORD_W'(MASK_WORDS + m)) begin
        apb_rdata[GAIN_W-1:0] = apb_row_read[GainBase+m*GainSlotW+:GAIN_W];
        apb_rdata[ApbGainHi+:GAIN_W] = apb_row_read[GainBase+m*GainSlotW+GAIN_W+:GAIN_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_pend) begin
      ram.rdata <= apb_pend_read ? apb_rdata : '0;
    end
  end

endmodule
