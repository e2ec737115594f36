// Input lane select checks

module tcj_rx_lane_chk
  import tcj_pkg::*;
#(
    parameter int DEPTH = 3,
    parameter int COPIES = 3,
    parameter int TOWER_COPY = 1,
    parameter int POS_W = 2,
    parameter int PICK_W = DEPTH + 1
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input lane_word_t pin_data,
    input lane_word_t near_data,
    input lane_word_t far_data,
    input logic [tcj_crc_pkg::CRC_W-1:0] pin_crc,
    input logic [tcj_crc_pkg::CRC_W-1:0] near_crc,
    input logic [tcj_crc_pkg::CRC_W-1:0] far_crc,
    input logic reading_next,
    input logic first_next,
    input logic last_next,
    input logic delivering,
    input logic lock_now,
    input logic [POS_W-1:0] found_position,
    input logic [POS_W-1:0] position,
    input logic play_next,
    input lane_word_t play_word,
    input logic [PICK_W-1:0] pick_next,
    input logic [COPIES-1:0][PICK_W-1:0] pick,
    input logic [1:0] play_pick,
    input logic later_next,
    input logic play_now,
    input logic [COPIES-1:0][DEPTH-1:0] hot,
    input logic [1:0] keep,
    input lane_word_t word,
    input raw_tower_t [TOWERS_PER_WORD-1:0] tower,
    input logic crc_error
);

  import tcj_crc_pkg::CRC_W;
  import tcj_crc_pkg::CRC_INIT;

  localparam int TowerW = $bits(lane_tower_t);
  localparam int RawW = $bits(raw_tower_t);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Keep every select copy equal to its master
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    a_pick_copy :
    assert property (##1 pick[c] == $past(pick_next));
  end

  a_play_pick_copy :
  assert property (##1 play_pick == $past({later_next, play_next}));

  a_keep_copy :
  assert property (##1 keep == $past({delivering, play_next || delivering}));

  // Select what the window position and the playback choice give
  logic [POS_W-1:0] read_position;
  logic [DEPTH-1:0] read_hot;

  assign read_position = lock_now ? found_position : position;
  assign read_hot = DEPTH'(1) << read_position;

  for (genvar c = 0; c < COPIES; c++) begin : g_hot
    a_pick_position :
    assert property (delivering && (c != TOWER_COPY || !play_now) |-> hot[c] == read_hot);
  end

  a_pick_play :
  assert property (play_next || delivering |-> play_now == play_next);

  // Form the lane outputs as a direct mux would
  lane_word_t window[DEPTH];
  logic [CRC_W-1:0] window_crc[DEPTH];
  lane_word_t word_ref;
  lane_word_t taken_ref;

  assign window[0] = pin_data;
  assign window[1] = near_data;
  assign window[2] = far_data;
  assign window_crc[0] = pin_crc;
  assign window_crc[1] = near_crc;
  assign window_crc[2] = far_crc;
  assign word_ref = delivering ? window[read_position] : '0;
  assign taken_ref = play_next ? play_word : word_ref;

  a_word :
  assert property (##1 word == $past(word_ref));

  for (genvar s = 0; s < TOWERS_PER_WORD; s++) begin : g_tower
    a_tower :
    assert property (##1 tower[s] == $past(taken_ref[s*TowerW+:RawW]));
  end

  // Check the CRC of the registered word, as the lane did before the check
  // moved ahead of its register
  logic read_now;
  logic first_now;
  logic last_now;
  logic delivered;
  logic [CRC_W-1:0] crc_ref;
  logic [CRC_W-1:0] crc_ref_next;
  logic [CRC_W-1:0] side_ref;

  always_ff @(posedge clk) begin
    read_now  <= reading_next;
    first_now <= first_next;
    last_now  <= last_next;
    delivered <= delivering && rst_n && !soft_rst;
    side_ref  <= window_crc[read_position];
    if (read_now) crc_ref <= crc_ref_next;
  end

  assign crc_ref_next = tcj_crc_pkg::crc16_update64(first_now ? CRC_INIT : crc_ref, word);

  a_crc_error :
  assert property (##1 crc_error == (delivered && last_now && (crc_ref_next != side_ref)));

endmodule

bind tcj_rx_lane tcj_rx_lane_chk #(
    .DEPTH(Depth),
    .COPIES(PickCopies),
    .TOWER_COPY(PickTower),
    .POS_W(PosW),
    .PICK_W($bits(pick_t))
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(soft_rst),
    .pin_data(pin_data),
    .near_data(buf_data[0]),
    .far_data(buf_data[1]),
    .pin_crc(pin_crc),
    .near_crc(buf_crc[0]),
    .far_crc(buf_crc[1]),
    .reading_next(reading_next),
    .first_next(first_next),
    .last_next(last_next),
    .delivering(delivering),
    .lock_now(lock_now),
    .found_position(found_position),
    .position(position),
    .play_next(play_next),
    .play_word(play_word),
    .pick_next(pick_next),
    .pick(pick),
    .play_pick(play_pick),
    .later_next(later_next),
    .play_now(play_now),
    .hot(hot),
    .keep({keep_word, keep_tower}),
    .word(word),
    .tower(tower),
    .crc_error(crc_error)
);
