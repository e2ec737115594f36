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
    input logic reading,
    input logic first_word,
    input logic last_word,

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

  // Capture the pins every cycle. Position 0 holds a lead of +1 and position 2 a lead of -1.
  lane_word_t buf_data[Depth];
  logic [Depth-1:0] buf_valid;
  logic [Depth-1:0] buf_first;
  logic [CRC_W-1:0] buf_crc[Depth];

  always_ff @(posedge clk) begin
    buf_data[0]  <= pin_data;
    buf_valid[0] <= pin_valid;
    buf_first[0] <= pin_first;
    buf_crc[0]   <= pin_crc;
    for (int p = 1; p < Depth; p++) begin
      buf_data[p]  <= buf_data[p-1];
      buf_valid[p] <= buf_valid[p-1];
      buf_first[p] <= buf_first[p-1];
      buf_crc[p]   <= buf_crc[p-1];
    end
  end

  lane_state_e state;
  logic [PosW-1:0] position;

  // Find word 0 as the only first-word flag in the window
  logic [Depth-1:0] starts;
  logic seen;
  logic twice;
  logic found;
  logic [PosW-1:0] found_position;

  assign starts = buf_valid & buf_first;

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
  logic try_lock;
  logic lock_now;
  logic [PosW-1:0] read_position;
  lane_word_t read_data;
  logic read_valid;
  logic read_first;
  logic [CRC_W-1:0] read_crc;

  assign lock_now = reading && first_word && try_lock && (state != LOCKED) && found;
  assign read_position = lock_now ? found_position : position;
  assign read_data = buf_data[read_position];
  assign read_valid = buf_valid[read_position];
  assign read_first = buf_first[read_position];
  assign read_crc = buf_crc[read_position];

  // Check the protocol of a locked lane
  logic protocol_error;
  logic delivering;

  assign protocol_error = reading && (state == LOCKED) && !(read_valid && (read_first == first_word));
  assign delivering = lock_now || (reading && (state == LOCKED) && !protocol_error);

  // Accumulate the CRC over the event
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_next;

  assign crc_next = tcj_crc_pkg::crc16_update64(first_word ? CRC_INIT : crc, read_data);

  always_ff @(posedge clk) begin
    if (reading) crc <= crc_next;
  end

  assign crc_error = delivering && last_word && (crc_next != read_crc);

  // Try to lock on the next event if the lane was not LOCKED at the marker. A failure
  // read in the marker cycle happened before the marker unless the lane is one word late.
  logic pending;
  logic missed_marker;

  assign missed_marker = (state != LOCKED && !lock_now) || (fail && position != LateLead);

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      pending  <= 1'b0;
      try_lock <= 1'b0;
    end else begin
      pending <= !starting && (pending || (marker && missed_marker));
      if (starting) begin
        try_lock <= unlock ? (armed || marker) : (pending || (marker && missed_marker));
      end
    end
  end

  // Update the lane state
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || unlock) begin
      state <= UNLOCKED;
      position <= '0;
    end else if (lock_now) begin
      state <= LOCKED;
      position <= found_position;
    end else if (protocol_error || crc_error) begin
      state <= FAILED;
    end
  end

  assign word   = delivering ? read_data : '0;
  assign masked = reading && !delivering;
  assign fail   = protocol_error || crc_error;
  assign locked = state == LOCKED;

endmodule
