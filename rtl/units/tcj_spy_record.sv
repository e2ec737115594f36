// Spy slots and event records

module tcj_spy_record
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic armed,
    input logic arm,

    // Event starts and the lane masks at the last word
    input logic ev_start,
    input logic [TAG_W-1:0] ev_tag,
    input logic ev_bank,
    input logic lane_valid,
    input logic lane_last,
    input logic lane_play,
    input logic [N_LANES-1:0] lane_masked,
    // CRC result, one edge after the last word
    input logic [N_LANES-1:0] lane_crc_error,
    output logic capturing,
    output logic [SPY_SLOT_W-1:0] capture_slot,

    // Frame slot by tag, and the frame's completion
    input logic frame_start,
    input logic [TAG_W-1:0] frame_tag,
    output logic frame_take,
    output logic [SPY_SLOT_W-1:0] frame_slot,
    input logic frame_done,
    input logic [SPY_SLOT_W-1:0] done_slot,
    input logic [BUNCH_W-1:0] done_bunch,
    input logic [ORBIT_W-1:0] done_orbit,

    // Last completed event and the record window
    output logic held,
    output logic [SPY_SLOT_W-1:0] held_slot,
    input logic [SPY_SLOT_W-1:0] read_slot,
    input logic [1:0] read_word,
    output logic [31:0] read_data
);

  record_t record[SPY_EVENTS];
  logic [SPY_EVENTS-1:0] valid;
  logic [N_TAGS-1:0] tag_valid;
  logic [SPY_SLOT_W-1:0] tag_slot[N_TAGS];
  logic [SPY_SLOT_W-1:0] next_slot;

  // Give each event started while armed the next slot. A start at the soft
  // reset edge belongs to an event that the soft reset drops.
  logic allocate;

  assign allocate = armed && ev_start && !soft_rst;

  always_ff @(posedge clk) begin
    if (!rst_n || arm) begin
      next_slot <= '0;
      tag_valid <= '0;
      capturing <= 1'b0;
    end else if (soft_rst) begin
      tag_valid <= '0;
      capturing <= 1'b0;
    end else if (allocate) begin
      next_slot <= next_slot + SPY_SLOT_W'(1);
      tag_valid[ev_tag] <= 1'b1;
      capturing <= 1'b1;
    end else if (!armed || (lane_valid && lane_last)) begin
      capturing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      capture_slot <= next_slot;
      tag_slot[ev_tag] <= next_slot;
    end
  end

  // Mark completed frames valid; a slot taken by a new event turns invalid
  always_ff @(posedge clk) begin
    if (!rst_n || arm) begin
      valid <= '0;
      held <= 1'b0;
      held_slot <= '0;
    end else begin
      if (frame_done) begin
        valid[done_slot] <= 1'b1;
        held <= 1'b1;
        held_slot <= done_slot;
      end
      if (allocate) valid[next_slot] <= 1'b0;
    end
  end

  // Fill the record fields as they become known. A played event keeps zero
  // lane bits, because its words never came from the lanes.
  logic masks_now;
  logic crc_now;
  logic crc_play;
  logic [SPY_SLOT_W-1:0] crc_slot;

  assign masks_now = armed && capturing && lane_valid && lane_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_now <= 1'b0;
    end else begin
      crc_now <= masks_now && !arm;
    end
  end

  always_ff @(posedge clk) begin
    if (masks_now) begin
      crc_play <= lane_play;
      crc_slot <= capture_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      record[next_slot].tag  <= ev_tag;
      record[next_slot].bank <= ev_bank;
    end
    if (masks_now) begin
      record[capture_slot].masked <= lane_play ? '0 : lane_masked;
    end
    if (crc_now) begin
      record[crc_slot].crc_error <= crc_play ? '0 : lane_crc_error;
    end
    if (frame_done) begin
      record[done_slot].bunch <= done_bunch;
      record[done_slot].orbit <= done_orbit;
    end
  end

  // Look up the slot of each frame at its start
  always_ff @(posedge clk) begin
    if (!rst_n || arm || soft_rst) begin
      frame_take <= 1'b0;
    end else if (frame_start) begin
      frame_take <= armed && tag_valid[frame_tag];
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) frame_slot <= tag_slot[frame_tag];
  end

  // Read a record word
  record_t shown;

  assign shown = record[read_slot];

  always_comb begin
    read_data = '0;
    case (read_word)
      2'd0: begin
        read_data[BUNCH_W-1:0] = shown.bunch;
        read_data[BUNCH_W+:TAG_W] = shown.tag;
        read_data[BUNCH_W+TAG_W] = shown.bank;
        read_data[RECORD_VALID] = valid[read_slot];
      end
      2'd1: read_data = shown.orbit;
      2'd2: read_data[N_LANES-1:0] = shown.masked;
      default: read_data[N_LANES-1:0] = shown.crc_error;
    endcase
  end

endmodule
