// Frame spy buffer

module tcj_spy_frame
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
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
    output flags_t done_flags,

    // Window access
    input logic access,
    input logic access_we,
    input logic [FRAME_ROW_W-1:0] access_row,
    input logic [FRAME_WORD_W-1:0] access_word,
    input logic [31:0] access_wdata,
    output logic [31:0] access_rdata
);

  localparam int Words = OUT_W / 32;

  // Sample the frame words as sent
  logic sample_valid;
  logic sample_last;
  logic sample_take;
  logic [OUT_W-1:0] sample_data;
  logic [FRAME_ROW_W-1:0] sample_row;
  logic [FRAME_WORD_W-1:0] word_index;
  logic [FRAME_WORD_W-1:0] next_word;

  assign word_index = tx_first ? '0 : next_word;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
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
  assign done_flags = sample_data[FRAME_FLAGS_LSB+:FLAG_W];

  logic [OUT_W-1:0] rdata;
  logic [OUT_W-1:0] access_mask;

  for (genvar w = 0; w < Words; w++) begin : g_mask
    assign access_mask[32*w+:32] = {32{access_word == FRAME_WORD_W'(w)}};
  end

  tcj_ram_sp #(
      .DEPTH(FRAME_ROWS),
      .WIDTH(OUT_W)
  ) u_ram (
      .clk(clk),
      .en(store || access),
      .we(store || (access && access_we)),
      .addr(store ? sample_row : access_row),
      .wdata(store ? sample_data : {Words{access_wdata}}),
      .wmask(store ? '1 : access_mask),
      .rdata(rdata)
  );

  // Return the word read last
  logic [FRAME_WORD_W-1:0] read_word;

  always_ff @(posedge clk) begin
    if (access) read_word <= access_word;
  end

  assign access_rdata = rdata[32*read_word+:32];

endmodule
