// Frame spy buffer

module tcj_spy_frame
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic armed,
    input logic arm,

    // Output frames and the slot of the frame being sent
    input logic [OUT_W-1:0] tx_data,
    input logic tx_valid,
    input logic tx_first,
    input logic tx_last,
    input logic take,
    input logic [SPY_SLOT_W-1:0] slot,

    // Last word stored, with its fields
    output logic done,
    output logic [SPY_SLOT_W-1:0] done_slot,
    output logic [BUNCH_W-1:0] done_bunch,
    output logic [ORBIT_W-1:0] done_orbit,

    // Window access, a read at its acting edge and a write taken there and
    // written at the next one
    input logic window_read,
    input logic window_write,
    input logic [FRAME_ROW_W-1:0] window_row,
    input logic [FRAME_WORD_W-1:0] window_word,
    input logic [31:0] write_data,
    output logic [31:0] window_rdata
);

  localparam int Words = OUT_W / 32;

  // Sample the frame words as sent
  // A soft reset leaves the sample alone, because the word sent at its edge
  // can end a complete frame, whose record must become valid one edge later.
  logic sample_valid;
  logic sample_last;
  logic sample_take;
  logic [OUT_W-1:0] sample_data;
  logic [FRAME_ROW_W-1:0] sample_row;
  logic [FRAME_WORD_W-1:0] word_index;
  logic [FRAME_WORD_W-1:0] next_word;

  assign word_index = tx_first ? '0 : next_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      next_word <= '0;
    end else begin
      sample_valid <= tx_valid;
      if (tx_valid) next_word <= word_index + FRAME_WORD_W'(1);
    end
  end

  // Drop a word sampled at an arm edge, because its take belongs to the
  // capture before the arm and it would be stored under the new one
  always_ff @(posedge clk) begin
    if (tx_valid) begin
      sample_last <= tx_last;
      sample_take <= take && !arm;
      sample_data <= tx_data;
      sample_row  <= {slot, word_index};
    end
  end

  // Store the word one edge later, while armed
  logic store;

  assign store = armed && sample_valid && sample_take;
  assign done = store && sample_last;
  assign done_slot = sample_row[FRAME_ROW_W-1:FRAME_STRIDE_W];
  assign done_bunch = sample_data[FRAME_BUNCH_LSB+:BUNCH_W];
  assign done_orbit = sample_data[FRAME_ORBIT_LSB+:ORBIT_W];

  logic [OUT_W-1:0] rdata;

  // Register the window write at its acting edge, with one data select per
  // macro column and one mask enable per 32 bits, so that the macros take it
  // from flops only, and write it at the next edge, as the input buffers do.
  // An acting edge that samples rst_n low drops the write, and a write taken
  // before rst_n falls is still written, because the rows are not reset.
  // Nothing else uses the port at that edge. A store never meets a window
  // access, because the window is refused while armed, and the next window
  // access is requested after the answer. The mask is all ones but for a write.
  localparam int DataCopies = (OUT_W + 63) / 64;

  logic write_next;
  logic write;
  logic [FRAME_ROW_W-1:0] write_row;
  logic [DataCopies-1:0] write_data_select;
  logic [Words-1:0] write_mask_word;
  logic [OUT_W-1:0] wdata;
  logic [OUT_W-1:0] wmask;

  assign write_next = window_write && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write <= 1'b0;
    end else begin
      write <= window_write;
    end
  end

  always_ff @(posedge clk) begin
    write_row <= window_row;
    for (int w = 0; w < Words; w++) begin
      write_mask_word[w] <= !write_next || (window_word == FRAME_WORD_W'(w));
    end
  end

  tcj_copies #(
      .WIDTH (1),
      .COPIES(DataCopies),
      .CLEAR (1'b1)
  ) u_write_data_select (
      .clk  (clk),
      .clear(!rst_n),
      .d    (window_write),
      .q    (write_data_select)
  );

  for (genvar w = 0; w < Words; w++) begin : g_word
    assign wdata[32*w+:32] = write_data_select[w/2] ? write_data : sample_data[32*w+:32];
    assign wmask[32*w+:32] = {32{write_mask_word[w]}};
  end

  tcj_ram_sp #(
      .DEPTH(FRAME_ROWS),
      .WIDTH(OUT_W)
  ) u_ram (
      .clk(clk),
      .en(window_read || store || write),
      .we(store || write),
      .addr(window_read ? window_row : write ? write_row : sample_row),
      .wdata(wdata),
      .wmask(wmask),
      .rdata(rdata)
  );

  // Take the read row into a flop after the RAM
  logic read_done;
  logic [OUT_W-1:0] read_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= window_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) read_row <= rdata;
  end

  // Return the word read
  // The word select is registered in one copy per byte of the answer, as the
  // input buffers' lane and half selects are, so that each copy selects the
  // eight bits of its own byte only.
  localparam int Bytes = 4;

  logic [Bytes-1:0][FRAME_WORD_W-1:0] read_word;

  for (genvar b = 0; b < Bytes; b++) begin : g_byte
    tcj_copy #(
        .WIDTH(FRAME_WORD_W)
    ) u_read_word (
        .clk(clk),
        .clear(1'b0),
        .d(window_read ? window_word : read_word[b]),
        .q(read_word[b])
    );

    assign window_rdata[8*b+:8] = read_row[32*read_word[b]+8*b+:8];
  end

endmodule
