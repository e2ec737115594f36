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
    input logic [SPY_ROW_W-1:0] play_row,
    output lane_word_t [N_LANES-1:0] play_word,

    // Window access to one lane
    input logic access,
    input logic access_we,
    input logic [LANE_BITS-1:0] access_lane,
    input logic [SPY_ROW_W-1:0] access_row,
    input logic access_half,
    input logic [31:0] access_wdata,
    output logic [31:0] access_rdata
);

  localparam int HalfW = LANE_W / 2;

  lane_word_t [N_LANES-1:0] rdata;

  // Share each lane's port between capture, playback and the window, which
  // the spy state keeps apart
  logic [SPY_ROW_W-1:0] addr;
  lane_word_t access_mask;

  assign addr = capture ? capture_row : play_read ? play_row : access_row;
  assign access_mask = access_half ? {{HalfW{1'b1}}, {HalfW{1'b0}}} : {{HalfW{1'b0}}, {HalfW{1'b1}}};

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    logic hit;

    assign hit = access && (access_lane == LANE_BITS'(l));

    tcj_ram_sp #(
        .DEPTH(SPY_ROWS),
        .WIDTH(LANE_W)
    ) u_ram (
        .clk(clk),
        .en(capture || play_read || hit),
        .we(capture || (hit && access_we)),
        .addr(addr),
        .wdata(capture ? capture_word[l] : {access_wdata, access_wdata}),
        .wmask(capture ? '1 : access_mask),
        .rdata(rdata[l])
    );
  end

  // Hold each played word in a register after the RAM
  logic play_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      play_load <= 1'b0;
    end else begin
      play_load <= play_read;
    end
  end

  always_ff @(posedge clk) begin
    if (play_load) play_word <= rdata;
  end

  // Return the half word of the lane read last
  logic [LANE_BITS-1:0] read_lane;
  logic read_half;

  always_ff @(posedge clk) begin
    if (access) begin
      read_lane <= access_lane;
      read_half <= access_half;
    end
  end

  assign access_rdata = read_half ? rdata[read_lane][LANE_W-1:HalfW] : rdata[read_lane][HalfW-1:0];

endmodule
