// Input lane alignment and check

module tcj_rx_lane
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    input lane_word_t pin_data,
    input logic pin_valid,
    input logic pin_first,
    input logic [tcj_crc_pkg::CRC_W-1:0] pin_crc,

    input logic marker,
    input logic starting,
    input logic unlock,
    input logic armed,

    // Word read in the next cycle, and the word read now
    input logic reading_next,
    input logic first_next,
    input logic reading,
    input logic first_word,
    input logic last_word,

    output lane_word_t word_next,
    output lane_word_t word,
    output logic masked,
    output logic crc_error,
    output logic fail,
    output logic locked
);

  import tcj_crc_pkg::CRC_W;
  import tcj_crc_pkg::CRC_INIT;

  localparam int Depth = 3;
  localparam int PosW = 2;
  localparam logic [1:0] LateLead = 2'd0;

  typedef enum logic [1:0] {
    UNLOCKED,
    LOCKED,
    FAILED
  } lane_state_e;

  // Capture the pins every cycle. The word of the next read cycle is taken
  // one edge ahead, so position 0 is the pins (a lead of +1) and position 2
  // the older buffer word (a lead of -1).
  lane_word_t buf_data[Depth-1];
  logic [Depth-2:0] buf_valid;
  logic [Depth-2:0] buf_first;
  logic [CRC_W-1:0] buf_crc[Depth-1];

  always_ff @(posedge clk) begin
    buf_data[0]  <= pin_data;
    buf_valid[0] <= pin_valid;
    buf_first[0] <= pin_first;
    buf_crc[0]   <= pin_crc;
    for (int p = 1; p < Depth - 1; p++) begin
      buf_data[p]  <= buf_data[p-1];
      buf_valid[p] <= buf_valid[p-1];
      buf_first[p] <= buf_first[p-1];
      buf_crc[p]   <= buf_crc[p-1];
    end
  end

  lane_word_t window_data[Depth];
  logic [Depth-1:0] window_valid;
  logic [Depth-1:0] window_first;
  logic [CRC_W-1:0] window_crc[Depth];

  always_comb begin
    window_data[0]  = pin_data;
    window_valid[0] = pin_valid;
    window_first[0] = pin_first;
    window_crc[0]   = pin_crc;
    for (int p = 1; p < Depth; p++) begin
      window_data[p]  = buf_data[p-1];
      window_valid[p] = buf_valid[p-1];
      window_first[p] = buf_first[p-1];
      window_crc[p]   = buf_crc[p-1];
    end
  end

  lane_state_e state;
  logic [PosW-1:0] position;

  // Check the CRC of the word read now. A mismatch fails the lane from the
  // next word on, which is word 0 of the next event, decided in this cycle.
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_next;
  logic [CRC_W-1:0] word_crc;
  logic delivered;

  assign crc_next = tcj_crc_pkg::crc16_update64(first_word ? CRC_INIT : crc, word);

  always_ff @(posedge clk) begin
    if (reading) crc <= crc_next;
  end

  assign crc_error = delivered && last_word && (crc_next != word_crc);

  // State seen by the word decided now
  lane_state_e state_now;

  assign state_now = unlock ? UNLOCKED : crc_error ? FAILED : state;

  // Try to lock on the event that starts now if the lane was not LOCKED at
  // the marker
  logic pending;
  logic try_lock;
  logic try_lock_now;
  logic missed_marker;

  assign try_lock_now = !starting ? try_lock :
      unlock ? (armed || marker) : (pending || (marker && missed_marker));

  // Find word 0 as the only first-word flag in the window
  logic [Depth-1:0] starts;
  logic seen;
  logic twice;
  logic found;
  logic [PosW-1:0] found_position;

  assign starts = window_valid & window_first;

  always_comb begin
    seen = 1'b0;
    twice = 1'b0;
    found_position = '0;
    for (int p = 0; p < Depth; p++) begin
      if (starts[p]) begin
        twice = twice || seen;
        seen = 1'b1;
        found_position = PosW'(p);
      end
    end
  end

  assign found = seen && !twice;

  // Select the word at the lane's lead
  logic lock_now;
  logic [PosW-1:0] read_position;
  lane_word_t read_data;
  logic read_valid;
  logic read_first;

  assign lock_now = reading_next && first_next && try_lock_now && (state_now != LOCKED) && found;
  assign read_position = lock_now ? found_position : position;
  assign read_data = window_data[read_position];
  assign read_valid = window_valid[read_position];
  assign read_first = window_first[read_position];

  // Check the protocol of a locked lane
  logic protocol_error;
  logic delivering;

  assign protocol_error = reading_next && (state_now == LOCKED) &&
      !(read_valid && (read_first == first_next));
  assign delivering = lock_now || (reading_next && (state_now == LOCKED) && !protocol_error);

  // Register the masked word for the next read cycle
  assign word_next = delivering ? read_data : '0;

  always_ff @(posedge clk) begin
    word <= word_next;
    word_crc <= window_crc[read_position];
  end

  // Keep this cycle's decision for the read cycle, where the marker and the
  // status see it as before
  logic lock_seen;
  logic protocol_seen;
  lane_state_e state_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      delivered <= 1'b0;
      masked <= 1'b0;
      lock_seen <= 1'b0;
      protocol_seen <= 1'b0;
      state_seen <= UNLOCKED;
      locked <= 1'b0;
    end else begin
      delivered <= delivering;
      masked <= reading_next && !delivering;
      lock_seen <= lock_now;
      protocol_seen <= protocol_error;
      state_seen <= state_now;
      locked <= state_now == LOCKED;
    end
  end

  // A failure read in the marker cycle happened before the marker unless the
  // lane is one word late
  assign missed_marker = (state_seen != LOCKED && !lock_seen) ||
      (fail && position != LateLead);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      pending  <= 1'b0;
      try_lock <= 1'b0;
    end else begin
      pending  <= !starting && (pending || (marker && missed_marker));
      try_lock <= try_lock_now;
    end
  end

  // Update the lane state
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state <= UNLOCKED;
      position <= '0;
    end else if (lock_now) begin
      state <= LOCKED;
      position <= found_position;
    end else if (protocol_error) begin
      state <= FAILED;
    end else begin
      state <= state_now;
      if (unlock) position <= '0;
    end
  end

  assign fail = protocol_seen || crc_error;

endmodule
