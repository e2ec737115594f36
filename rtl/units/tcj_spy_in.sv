// Input spy buffers

module tcj_spy_in
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture, written one edge later if still armed then
    input logic capture,
    input logic [SPY_ROW_W-1:0] capture_row,
    input lane_word_t [N_LANES-1:0] capture_word,
    input logic armed,

    // Playback reads and the loads of the words read
    input logic play_read,
    input logic [SPY_ROW_W-1:0] play_row,
    input logic play_load,
    input logic play_load_ram,
    input logic play_keep_ahead,
    output lane_word_t [N_LANES-1:0] play_word,

    // Playback owns the port in the next cycle
    input logic play_port_next,

    // Window read of one lane at its acting edge
    input logic window_read,
    input logic [LANE_BITS-1:0] window_lane,
    input logic [LANE_BITS-1:0] lane_next,
    input logic [SPY_ROW_W-1:0] window_row,
    input logic window_half,
    output logic [31:0] window_rdata,

    // Window write to one lane, written one edge after it acts
    input logic write,
    input logic [SPY_ROW_W-1:0] write_row,
    input logic write_half,
    input logic [31:0] write_data
);

  localparam int HalfW = LANE_W / 2;

  lane_word_t [N_LANES-1:0] rdata;

  // Register each macro's port selects
  // Every macro has its own copies, decided one edge ahead from the next
  // lane select, the window write and the playback state, so that its
  // address, enable, data and mask pins are selected by flops with few loads.
  // A window write is taken at its acting edge and written at the next one,
  // because the lane it uses is only known to be current at that edge.
  logic [N_LANES-1:0] lane_hit;
  logic [N_LANES-1:0] write_hit;
  logic [N_LANES-1:0] play_port;
  logic [N_LANES-1:0] write_data_select;
  logic [N_LANES-1:0] mask_high;
  logic [N_LANES-1:0] mask_low;
  logic [SPY_ROW_W-1:0] write_address;

  for (genvar l = 0; l < N_LANES; l++) begin : g_port
    logic write_next;

    // A write acted on at an edge that samples rst_n low is dropped, and its
    // data select and mask copies stay as for no write
    assign write_next = write && rst_n && lane_hit[l];

    tcj_copy #(
        .WIDTH(2),
        .CLEAR(1'b1)
    ) u_control (
        .clk(clk),
        .clear(!rst_n),
        .d({write_next, play_port_next}),
        .q({write_hit[l], play_port[l]})
    );

    // Keep a half word of the mask enabled unless the window writes the other half
    tcj_copy #(
        .WIDTH(4)
    ) u_select (
        .clk(clk),
        .clear(1'b0),
        .d({
          lane_next == LANE_BITS'(l),
          write_next,
          !(write_next && !write_half),
          !(write_next && write_half)
        }),
        .q({lane_hit[l], write_data_select[l], mask_high[l], mask_low[l]})
    );
  end

  always_ff @(posedge clk) begin
    write_address <= write_row;
  end

  // Register the capture
  logic capture_pending;
  logic [SPY_ROW_W-1:0] capture_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_pending <= 1'b0;
    end else begin
      capture_pending <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) capture_address <= capture_row;
  end

  // Stage the captured word, or word 1 of the next played event
  // Capture and playback never run together, so they share these flops, and
  // the playback port flag selects their data.
  lane_word_t [N_LANES-1:0] stage;

  for (genvar l = 0; l < N_LANES; l++) begin : g_stage
    always_ff @(posedge clk) begin
      if (capture || play_keep_ahead) stage[l] <= play_port[l] ? rdata[l] : capture_word[l];
    end
  end

  // Write a staged word only while still armed
  // A word taken at the freeze edge belongs to an event whose record stays
  // invalid, so it is dropped. Capture then never meets a window access or a
  // playback read, which both wait for the spy to leave the armed state, and
  // every port request below comes from a flop.
  logic capture_now;

  assign capture_now = capture_pending && armed;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    logic read_hit;

    assign read_hit = window_read && lane_hit[l];

    tcj_ram_sp #(
        .DEPTH(SPY_ROWS),
        .WIDTH(LANE_W)
    ) u_ram (
        .clk(clk),
        .en(capture_now || play_read || read_hit || write_hit[l]),
        .we(capture_now || write_hit[l]),
        .addr(write_hit[l] ? write_address : read_hit ? window_row : play_port[l] ? play_row : capture_address),
        .wdata(write_data_select[l] ? {write_data, write_data} : stage[l]),
        .wmask({{HalfW{mask_high[l]}}, {HalfW{mask_low[l]}}}),
        .rdata(rdata[l])
    );
  end

  // Take every read word into a flop after the RAM
  // Played words and window reads share these flops, because the window is
  // refused while playback runs.
  logic window_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_done <= 1'b0;
    end else begin
      window_done <= window_read;
    end
  end

  always_ff @(posedge clk) begin
    if (window_done || play_load) play_word <= (window_done || play_load_ram) ? rdata : stage;
  end

  // Select the half word of the lane read last
  // Each macro column has its own registered lane and half select, one copy
  // per byte of the answer, so that the read is one short select per column
  // and one final select between the columns.
  localparam int Columns = 2;
  localparam int ColumnLanes = N_LANES / Columns;
  localparam int ColumnBits = LANE_BITS - 1;
  localparam int Bytes = 4;

  typedef struct packed {
    logic half;
    logic [ColumnBits-1:0] lane;
  } read_select_t;

  logic read_column;
  read_select_t [Columns-1:0][Bytes-1:0] read_select;
  logic [Columns-1:0][31:0] column_rdata;

  always_ff @(posedge clk) begin
    if (window_read) read_column <= window_lane[LANE_BITS-1];
  end

  for (genvar c = 0; c < Columns; c++) begin : g_column
    for (genvar b = 0; b < Bytes; b++) begin : g_byte
      logic [ColumnLanes-1:0][1:0][7:0] lane_bytes;

      tcj_copy #(
          .WIDTH($bits(read_select_t))
      ) u_read_select (
          .clk(clk),
          .clear(1'b0),
          .d(window_read ? {window_half, window_lane[ColumnBits-1:0]} : read_select[c][b]),
          .q(read_select[c][b])
      );

      for (genvar i = 0; i < ColumnLanes; i++) begin : g_lane
        assign lane_bytes[i] = {
          play_word[c*ColumnLanes+i][HalfW+8*b+:8], play_word[c*ColumnLanes+i][8*b+:8]
        };
      end

      assign column_rdata[c][8*b+:8] = lane_bytes[read_select[c][b].lane][read_select[c][b].half];
    end
  end

  assign window_rdata = column_rdata[read_column];

endmodule
