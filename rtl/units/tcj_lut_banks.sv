// Two-bank LUT row RAM

module tcj_lut_banks
  import tcj_pkg::*;
#(
    parameter int ROWS = N_ETA,
    parameter int MASK_WORDS = 0,
    parameter int GAIN_COPIES = 1,
    parameter bit HELD_FIRST_ROW = 1'b0,
    localparam int MaskW = (MASK_WORDS > 0) ? MASK_WORDS * 32 : 1
) (
    input logic clk,
    input logic rst_n,

    // Datapath row read from registered requests, data two cycles later
    input logic rd_en,
    input logic rd_bank,
    input logic rd_ahead,
    input logic [$clog2(ROWS)-1:0] rd_row,

    // Row decoded in the next cycle
    input logic next_bank,
    input logic next_first,

    // Row that the datapath decodes in this cycle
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
  localparam int Sources = 2 * N_BANKS;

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

  // Register the window request
  // The request copy has no reset. A write that the csr presented before an
  // edge with rst_n low must still reach the RAM, whose rows are not reset,
  // and ram.req itself is low from that edge on.
  logic window_req;
  logic window_we;
  logic window_bank;
  logic [RowAddrW-1:0] window_row;
  logic [ram.WORD_W-1:0] window_word;
  logic [MaskDataW-1:0] window_wdata;
  logic window_mask_parity;
  logic window_gain_parity;
  logic [GainDataW-1:0] apb_gain_data;

  assign apb_gain_data = {ram.wdata[ApbGainHi+:GAIN_W], ram.wdata[GAIN_W-1:0]};

  always_ff @(posedge clk) begin
    window_req <= ram.req;
    window_we <= ram.we;
    window_bank <= idle_bank;
    window_row <= RowAddrW'(ram.row);
    window_word <= ram.word;
    window_wdata <= ram.wdata;
    window_mask_parity <= (^ram.wdata) ^ parity_test;
    window_gain_parity <= (^apb_gain_data) ^ parity_test;
  end

  // Row bits above ROWS and the gap bits of a gain word are not stored, and a
  // row without mask words takes no mask parity
  // verilator lint_off UNUSEDSIGNAL
  logic unused_window_bits;
  assign unused_window_bits = ^{ram.row, window_wdata, window_mask_parity};
  // verilator lint_on UNUSEDSIGNAL

  // Place the window word in stored form in every slot, masked to one
  row_t apb_row;
  row_t apb_mask;

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_apb_mask_word
    assign apb_row[w*MaskSlotW+:MaskSlotW]  = {window_mask_parity, window_wdata};
    assign apb_mask[w*MaskSlotW+:MaskSlotW] = {MaskSlotW{window_word == ram.WORD_W'(w)}};
  end

  for (genvar m = 0; m < GainWords; m++) begin : g_apb_gain_word
    assign apb_row[GainBase+m*GainSlotW+:GainSlotW] = {
      window_gain_parity, window_wdata[ApbGainHi+:GAIN_W], window_wdata[GAIN_W-1:0]
    };
    assign apb_mask[GainBase+m*GainSlotW+:GainSlotW] = {
      GainSlotW{window_word == ram.WORD_W'(MASK_WORDS + m)}
    };
  end

  // Register the source of the next decoded row into copies
  // Each mask word and each copy of a gain word selects its source with a copy
  // of its own, and one more copy selects the parity and the refill bank, so
  // no flop drives more than one word's selects. A source is a bank's RAM
  // output or, for the first row, the bank's held row.
  localparam int BankCopies = MASK_WORDS + GAIN_COPIES * GainWords + 1;
  localparam int ControlCopy = BankCopies - 1;

  logic [BankCopies-1:0] bank_copy;
  logic [BankCopies-1:0] held_copy;
  logic control_bank;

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
  // Every request comes from a flop. A read ahead fetches a row for both banks
  // before the bank of its event is known. It yields to every other request,
  // because the bank that the event will use is never busy with APB or a
  // refill at that cycle.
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
    assign apb_blocked[b] = window_req && (window_bank == 1'(b)) && (dp_sel[b] || refill_sel[b]);
    assign apb_sel[b] = window_req && (window_bank == 1'(b)) && !apb_blocked[b];
    assign en = dp_sel[b] || refill_sel[b] || apb_sel[b];
    assign ahead_sel[b] = rd_ahead && !en;
    assign we = refill_sel[b] || (apb_sel[b] && window_we);
    assign addr = (dp_sel[b] || ahead_sel[b]) ? rd_row : refill_sel[b] ? data_row : window_row;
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

  // Hold the first row of each bank in flops
  // The first row of an event would have to be read before any registered
  // request can know that the event starts, so the datapath never reads it
  // from the RAM. Every write to row zero goes into the held copy at the same
  // edge as into the RAM.
  row_t [Sources-1:0] source_row;

  assign source_row[N_BANKS-1:0] = bank_rdata;

  if (HELD_FIRST_ROW) begin : g_held
    row_t [N_BANKS-1:0] held_row;

    tcj_copies #(
        .COPIES(BankCopies)
    ) u_held_copies (
        .clk  (clk),
        .clear(1'b0),
        .d    (next_first),
        .q    (held_copy)
    );

    for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
      always_ff @(posedge clk) begin
        if (refill_sel[b] && data_row == '0) begin
          held_row[b] <= dp_row;
        end else if (apb_sel[b] && window_we && window_row == '0) begin
          held_row[b] <= (held_row[b] & ~apb_mask) | (apb_row & apb_mask);
        end
      end
    end

    assign source_row[Sources-1:N_BANKS] = held_row;
  end else begin : g_no_held
    // verilator lint_off UNUSEDSIGNAL
    logic unused_next_first;
    assign unused_next_first = next_first;
    // verilator lint_on UNUSEDSIGNAL

    assign held_copy = '0;
    assign source_row[Sources-1:N_BANKS] = '0;
  end

  // Decode the datapath row, one source select copy per word
  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_rd_mask_word
    localparam int Base = w * MaskSlotW;
    logic [1:0] source;

    assign source = {held_copy[w], bank_copy[w]};
    assign dp_row[Base+:MaskSlotW] = source_row[source][Base+:MaskSlotW];
    assign rd_mask[w*MaskDataW+:MaskDataW] = dp_row[Base+:MaskDataW];
  end

  if (MASK_WORDS == 0) begin : g_no_mask
    assign rd_mask = '0;
  end

  for (genvar m = 0; m < GainWords; m++) begin : g_rd_gain_word
    localparam int Base = GainBase + m * GainSlotW;
    localparam int Copy = MASK_WORDS + m;
    logic [1:0] source;

    assign source = {held_copy[Copy], bank_copy[Copy]};
    assign dp_row[Base+:GainSlotW] = source_row[source][Base+:GainSlotW];
    assign rd_gain[0][2*m] = dp_row[Base+:GAIN_W];
    assign rd_gain[0][2*m+1] = dp_row[Base+GAIN_W+:GAIN_W];
  end

  // Select the further gain copies
  for (genvar c = 1; c < GAIN_COPIES; c++) begin : g_gain_copy
    for (genvar m = 0; m < GainWords; m++) begin : g_word
      localparam int Base = GainBase + m * GainSlotW;
      localparam int Copy = MASK_WORDS + c * GainWords + m;
      logic [1:0] source;
      logic [GainDataW-1:0] data;

      assign source = {held_copy[Copy], bank_copy[Copy]};
      assign data = source_row[source][Base+:GainDataW];
      assign rd_gain[c][2*m] = data[GAIN_W-1:0];
      assign rd_gain[c][2*m+1] = data[GAIN_W+:GAIN_W];
    end
  end

  // Check the parity of every source and select one
  // Each check runs on its own registered row, so only the source select
  // lies between the control copies and rd_parity_err.
  logic [Sources-1:0] source_parity_err;

  for (genvar s = 0; s < Sources; s++) begin : g_parity
    logic [MASK_WORDS+GainWords-1:0] word_bad;

    for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask_word
      assign word_bad[w] = ^source_row[s][w*MaskSlotW+:MaskSlotW];
    end

    for (genvar m = 0; m < GainWords; m++) begin : g_gain_word
      assign word_bad[MASK_WORDS+m] = ^source_row[s][GainBase+m*GainSlotW+:GainSlotW];
    end

    assign source_parity_err[s] = |word_bad;
  end

  assign rd_parity_err = source_parity_err[{held_copy[ControlCopy], control_bank}];

  // Follow each APB request to its registered row
  // The window's RAM access is one edge after the request, and its row leaves
  // the RAM output register two edges after that.
  localparam int PendDepth = 3;

  logic [PendDepth-1:0] apb_pend;
  logic [PendDepth-1:0] apb_pend_read;
  logic [PendDepth-1:0] apb_pend_bank;
  logic [PendDepth-1:0][ram.WORD_W-1:0] apb_pend_word;
  row_t apb_row_read;
  logic [31:0] apb_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_pend <= '0;
    end else begin
      apb_pend <= {apb_pend[PendDepth-2:0], ram.req};
    end
  end

  always_ff @(posedge clk) begin
    apb_pend_read <= {apb_pend_read[PendDepth-2:0], ram.req && !ram.we};
    apb_pend_bank <= {apb_pend_bank[PendDepth-2:0], idle_bank};
    apb_pend_word <= {apb_pend_word[PendDepth-2:0], ram.word};
  end

  // Select the APB word from the registered row
  assign apb_row_read = bank_rdata[apb_pend_bank[PendDepth-1]];

  always_comb begin
    apb_rdata = '0;
    for (int w = 0; w < MASK_WORDS; w++) begin
      if (apb_pend_word[PendDepth-1] == ram.WORD_W'(w)) begin
        apb_rdata = apb_row_read[w*MaskSlotW+:MaskDataW];
      end
    end
    for (int m = 0; m < GainWords; m++) begin
      if (apb_pend_word[PendDepth-1] == ram.WORD_W'(MASK_WORDS + m)) begin
        apb_rdata[GAIN_W-1:0] = apb_row_read[GainBase+m*GainSlotW+:GAIN_W];
        apb_rdata[ApbGainHi+:GAIN_W] = apb_row_read[GainBase+m*GainSlotW+GAIN_W+:GAIN_W];
      end
    end
  end

  // Answer four edges after the request, from flops only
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
      apb_ack    <= apb_pend[PendDepth-1];
      apb_answer <= (apb_pend[PendDepth-1] && apb_pend_read[PendDepth-1]) ? apb_rdata : '0;
    end
  end

  assign ram.ack   = apb_ack;
  assign ram.rdata = apb_answer;

endmodule
