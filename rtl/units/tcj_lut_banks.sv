// Two-bank LUT row RAM

module tcj_lut_banks
  import tcj_pkg::*;
#(
    parameter int ROWS = N_ETA,
    parameter int MASK_WORDS = 0,
    parameter int GAIN_COPIES = 1,
    localparam int MaskW = (MASK_WORDS > 0) ? MASK_WORDS * 32 : 1
) (
    input logic clk,
    input logic rst_n,

    // Datapath row read, data two cycles later
    input logic rd_en,
    input logic rd_bank,
    input logic rd_ahead,
    input logic [$clog2(ROWS)-1:0] rd_row,

    // Row that the datapath decodes in this cycle
    // Its bank is also the bank read two cycles before, or after a read ahead,
    // the rd_bank of the cycle in between, which the bank select copies take.
    // verilator lint_off UNUSEDSIGNAL
    // Only the bound checker reads the valid and the bank
    input logic data_valid,
    input logic data_bank,
    // verilator lint_on UNUSEDSIGNAL
    input logic [$clog2(ROWS)-1:0] data_row,
    output logic [MaskW-1:0] rd_mask,
    output logic [GAIN_COPIES-1:0][N_BINS-1:0][GAIN_W-1:0] rd_gain,
    output logic rd_parity_err,

    // Copy the decoded row into the other bank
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
  if (GAIN_COPIES < 1) begin : g_copies_check
    $error("tcj_lut_banks: GAIN_COPIES must be at least 1");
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

  // Register the bank of the next decoded row into copies
  // Each mask word and each copy of a gain word selects its bank with a copy of
  // its own, and one more copy selects the parity and the refill bank, so no
  // flop drives more than one word's selects.
  localparam int BankCopies = MASK_WORDS + GAIN_COPIES * GainWords + 1;
  localparam int ControlCopy = BankCopies - 1;

  logic ahead_read;
  logic read_bank;
  logic next_bank;
  logic [BankCopies-1:0] bank_copy;
  logic control_bank;

  always_ff @(posedge clk) begin
    ahead_read <= rd_ahead;
    read_bank  <= rd_bank;
  end

  assign next_bank = ahead_read ? rd_bank : read_bank;

  tcj_copies #(
      .COPIES(BankCopies)
  ) u_bank_copies (
      .clk  (clk),
      .clear(1'b0),
      .d    (next_bank),
      .q    (bank_copy)
  );

  assign control_bank = bank_copy[ControlCopy];

  // Steer each single port: datapath read, refill write, APB, read ahead
  // A read ahead fetches the first row of an event for both banks before its
  // bank is known. It yields to every other request, because the bank that the
  // event will use is never busy with APB or a refill at that cycle.
  logic [N_BANKS-1:0] dp_sel;
  logic [N_BANKS-1:0] refill_sel;
  logic [N_BANKS-1:0] apb_sel;
  logic [N_BANKS-1:0] apb_blocked;
  logic [N_BANKS-1:0] ahead_sel;
  row_t [N_BANKS-1:0] bank_rdata;
  row_t dp_row;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic en;
    logic we;
    logic [RowAddrW-1:0] addr;
    row_t wdata;
    row_t wmask;

    assign dp_sel[b] = rd_en && (rd_bank == 1'(b));
    assign refill_sel[b] = refill_wr && (control_bank != 1'(b)) && !dp_sel[b];
    assign apb_blocked[b] = ram.req && (idle_bank == 1'(b)) && (dp_sel[b] || refill_sel[b]);
    assign apb_sel[b] = ram.req && (idle_bank == 1'(b)) && !apb_blocked[b];
    assign en = dp_sel[b] || refill_sel[b] || apb_sel[b];
    assign ahead_sel[b] = rd_ahead && !en;
    assign we = refill_sel[b] || (apb_sel[b] && ram.we);
    assign addr = (dp_sel[b] || ahead_sel[b]) ? rd_row : refill_sel[b] ? data_row : RowAddrW'(ram.row);
    assign wdata = refill_sel[b] ? dp_row : apb_row;
    assign wmask = refill_sel[b] ? '1 : apb_mask;

    tcj_ram_sp #(
        .DEPTH  (ROWS),
        .WIDTH  (RowW),
        .OUT_REG(1'b1),
        .PARTIAL(1'b1)
    ) u_ram (
        .clk(clk),
        .en(en || ahead_sel[b]),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .wmask(wmask),
        .rdata(bank_rdata[b])
    );
  end

  // Decode the datapath row, one bank select copy per word
  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_rd_mask_word
    assign dp_row[w*MaskSlotW+:MaskSlotW]  = bank_rdata[bank_copy[w]][w*MaskSlotW+:MaskSlotW];
    assign rd_mask[w*MaskDataW+:MaskDataW] = dp_row[w*MaskSlotW+:MaskDataW];
  end

  if (MASK_WORDS == 0) begin : g_no_mask
    assign rd_mask = '0;
  end

  for (genvar m = 0; m < GainWords; m++) begin : g_rd_gain_word
    localparam int Base = GainBase + m * GainSlotW;

    assign dp_row[Base+:GainSlotW] = bank_rdata[bank_copy[MASK_WORDS+m]][Base+:GainSlotW];
    assign rd_gain[0][2*m] = dp_row[Base+:GAIN_W];
    assign rd_gain[0][2*m+1] = dp_row[Base+GAIN_W+:GAIN_W];
  end

  // Select the further gain copies
  for (genvar c = 1; c < GAIN_COPIES; c++) begin : g_gain_copy
    for (genvar m = 0; m < GainWords; m++) begin : g_word
      localparam int Base = GainBase + m * GainSlotW;
      logic [GainDataW-1:0] data;

      assign data = bank_rdata[bank_copy[MASK_WORDS+c*GainWords+m]][Base+:GainDataW];
      assign rd_gain[c][2*m] = data[GAIN_W-1:0];
      assign rd_gain[c][2*m+1] = data[GAIN_W+:GAIN_W];
    end
  end

  // Check the parity of both banks and select one
  // Each bank's check runs on its own registered row, so only the bank
  // select lies between the control copy and rd_parity_err.
  logic [N_BANKS-1:0] bank_parity_err;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_parity
    logic [MASK_WORDS+GainWords-1:0] word_bad;

    for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask_word
      assign word_bad[w] = ^bank_rdata[b][w*MaskSlotW+:MaskSlotW];
    end

    for (genvar m = 0; m < GainWords; m++) begin : g_gain_word
      assign word_bad[MASK_WORDS+m] = ^bank_rdata[b][GainBase+m*GainSlotW+:GainSlotW];
    end

    assign bank_parity_err[b] = |word_bad;
  end

  assign rd_parity_err = bank_parity_err[control_bank];

  // Follow each APB request to its registered row
  logic [1:0] apb_pend;
  logic [1:0] apb_pend_read;
  logic [1:0] apb_pend_bank;
  logic [1:0][ram.WORD_W-1:0] apb_pend_word;
  row_t apb_row_read;
  logic [31:0] apb_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_pend <= '0;
    end else begin
      apb_pend <= {apb_pend[0], ram.req};
    end
  end

  always_ff @(posedge clk) begin
    apb_pend_read <= {apb_pend_read[0], ram.req && !ram.we};
    apb_pend_bank <= {apb_pend_bank[0], idle_bank};
    apb_pend_word <= {apb_pend_word[0], ram.word};
  end

  // Select the APB word from the registered row
  assign apb_row_read = bank_rdata[apb_pend_bank[1]];

  always_comb begin
    apb_rdata = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (apb_pend_word[1] == ram.WORD_W'(w)) begin
        apb_rdata = apb_row_read[w*MaskSlotW+:MaskDataW];
      end
    end
    for (int m = 0; m < GainWords; m++) begin
      if (apb_pend_word[1] == ram.WORD_W'(MASK_WORDS + m)) begin
        apb_rdata[GAIN_W-1:0] = apb_row_read[GainBase+m*GainSlotW+:GAIN_W];
        apb_rdata[ApbGainHi+:GAIN_W] = apb_row_read[GainBase+m*GainSlotW+GAIN_W+:GAIN_W];
      end
    end
  end

  // Answer three edges after the request, from flops only
  // The bank and word selects end in the answer register, because the path
  // from the RAM output through both selects to the unit port missed setup in
  // layout. The answer reads zero outside its acknowledge.
  logic apb_ack;
  logic [31:0] apb_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_ack    <= 1'b0;
      apb_answer <= '0;
    end else begin
      apb_ack    <= apb_pend[1];
      apb_answer <= (apb_pend[1] && apb_pend_read[1]) ? apb_rdata : '0;
    end
  end

  assign ram.ack   = apb_ack;
  assign ram.rdata = apb_answer;

endmodule
