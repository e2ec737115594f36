// Input spy buffers

module tcj_spy_in
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Capture
    input logic capture,
    input logic [SPY_ROW_W-1:0] capture_row,
    input lane_word_t [N_LANES-1:0] capture_word,

    // Playback reads
    input logic play_read,
    input logic play_hold,
    input logic play_take,
    input logic [SPY_ROW_W-1:0] play_row,
    output lane_word_t [N_LANES-1:0] play_word,

    // Window read of one lane, issued one edge before the access acts
    input logic early_read,
    input logic [LANE_BITS-1:0] early_lane,
    input logic [SPY_ROW_W-1:0] early_row,
    input logic early_half,
    output logic [31:0] early_rdata,

    // Window write to one lane, issued one edge before it acts
    input logic early_write,
    input logic [SPY_ROW_W-1:0] early_write_row,
    input logic early_write_half,
    input logic [31:0] write_data
);

  localparam int HalfW = LANE_W / 2;

  lane_word_t [N_LANES-1:0] rdata;

  // Register the window write for each lane's macro, so that the decoded
  // request reaches the address, enable and mask pins from flops only
  logic [N_LANES-1:0] write_hit;
  logic [SPY_ROW_W-1:0] write_row;
  logic [N_LANES-1:0] write_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_hit <= '0;
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        write_hit[l] <= early_write && (early_lane == LANE_BITS'(l));
      end
    end
  end

  always_ff @(posedge clk) begin
    write_row <= early_write_row;
  end

  // Keep one half select per macro, because each drives its whole mask
  for (genvar l = 0; l < N_LANES; l++) begin : g_half
    tcj_copy #(
        .WIDTH(1)
    ) u_half (
        .clk(clk),
        .clear(1'b0),
        .d(early_write_half),
        .q(write_half[l])
    );
  end

  // Give the window read the port. It only meets a capture at a freeze edge,
  // which writes a row of a slot that keeps an invalid record, and a playback
  // read at the edge where playback ends, so both are dropped.
  logic capture_now;
  logic play_now;
  logic [SPY_ROW_W-1:0] addr;

  assign capture_now = capture && !early_read;
  assign play_now = play_read && !early_read;
  assign addr = early_read ? early_row : capture ? capture_row : play_row;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    logic read_hit;
    lane_word_t write_mask;

    assign read_hit = early_read && (early_lane == LANE_BITS'(l));
    assign write_mask = write_half[l] ? {{HalfW{1'b1}}, {HalfW{1'b0}}} :
        {{HalfW{1'b0}}, {HalfW{1'b1}}};

    tcj_ram_sp #(
        .DEPTH(SPY_ROWS),
        .WIDTH(LANE_W)
    ) u_ram (
        .clk(clk),
        .en(capture_now || play_now || read_hit || write_hit[l]),
        .we(capture_now || write_hit[l]),
        .addr(write_hit[l] ? write_row : addr),
        .wdata(capture_now ? capture_word[l] : {write_data, write_data}),
        .wmask(capture_now ? '1 : write_mask),
        .rdata(rdata[l])
    );
  end

  // Take every read word into a flop after the RAM
  // Played words and window reads share these flops, because the window is
  // refused while playback runs.
  logic read_done;

  // A held playback read stays at the RAM output until its take.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= (play_now && !play_hold) || early_read;
    end
  end

  always_ff @(posedge clk) begin
    if (read_done || play_take) play_word <= rdata;
  end

  // Select the half word of the lane read last
  logic [LANE_BITS-1:0] read_lane;
  logic read_half;

  always_ff @(posedge clk) begin
    if (early_read) begin
      read_lane <= early_lane;
      read_half <= early_half;
    end
  end

  assign early_rdata = read_half ? play_word[read_lane][LANE_W-1:HalfW]
      : play_word[read_lane][HalfW-1:0];

endmodule
