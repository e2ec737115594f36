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

    // Word read in the next cycle
    input logic reading_next,
    input logic first_next,
    input logic last_next,

    // Played word of the next cycle
    input logic play_next,
    input logic play_ready,
    input lane_word_t play_word,

    output lane_word_t word,
    output raw_tower_t [TOWERS_PER_WORD-1:0] tower,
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
  localparam int TowerW = $bits(lane_tower_t);
  localparam int RawW = $bits(raw_tower_t);

  typedef enum logic [1:0] {
    UNLOCKED,
    LOCKED,
    FAILED
  } lane_state_e;

  // Capture the pins every cycle. The word of the next read cycle is taken
  // one edge ahead, so position 0 is the pins (a lead of +1) and position 2
  // the older buffer word (a lead of -1). Each word's own share of the CRC
  // update is formed from the pins and buffered with it, so that the check
  // of a selected word is a 16-bit XOR and a compare.
  lane_word_t buf_data[Depth-1];
  logic [Depth-2:0] buf_valid;
  logic [Depth-2:0] buf_first;
  logic [CRC_W-1:0] buf_crc[Depth-1];
  logic [CRC_W-1:0] buf_share[Depth-1];
  logic [CRC_W-1:0] pin_share;

  assign pin_share = tcj_crc_pkg::crc16_update64('0, pin_data);

  always_ff @(posedge clk) begin
    buf_data[0]  <= pin_data;
    buf_valid[0] <= pin_valid;
    buf_first[0] <= pin_first;
    buf_crc[0]   <= pin_crc;
    buf_share[0] <= pin_share;
    for (int p = 1; p < Depth - 1; p++) begin
      buf_data[p]  <= buf_data[p-1];
      buf_valid[p] <= buf_valid[p-1];
      buf_first[p] <= buf_first[p-1];
      buf_crc[p]   <= buf_crc[p-1];
      buf_share[p] <= buf_share[p-1];
    end
  end

  lane_word_t window_data[Depth];
  logic [Depth-1:0] window_valid;
  logic [Depth-1:0] window_first;
  logic [CRC_W-1:0] window_crc[Depth];
  logic [CRC_W-1:0] window_share[Depth];

  always_comb begin
    window_data[0]  = pin_data;
    window_valid[0] = pin_valid;
    window_first[0] = pin_first;
    window_crc[0]   = pin_crc;
    window_share[0] = pin_share;
    for (int p = 1; p < Depth; p++) begin
      window_data[p]  = buf_data[p-1];
      window_valid[p] = buf_valid[p-1];
      window_first[p] = buf_first[p-1];
      window_crc[p]   = buf_crc[p-1];
      window_share[p] = buf_share[p-1];
    end
  end

  lane_state_e state;
  logic [PosW-1:0] position;

  // State seen by the word decided now. The CRC result of the word read now
  // was registered with that word.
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

  // Check the flags at the lane's lead. Only a lane that is LOCKED in this
  // cycle is checked, and it reads at its position, so the lock decision is
  // not waited for.
  logic lock_now;
  logic read_valid;
  logic read_first;

  assign lock_now   = reading_next && first_next && try_lock_now && (state_now != LOCKED) && found;
  assign read_valid = window_valid[position];
  assign read_first = window_first[position];

  // Check the protocol of a locked lane
  logic protocol_error;
  logic delivering;

  assign protocol_error = reading_next && (state_now == LOCKED) &&
      !(read_valid && read_first == first_next);
  assign delivering = lock_now || (reading_next && (state_now == LOCKED) && !protocol_error);

  // Keep this cycle's decision for the read cycle, where the marker and the
  // status see it as before
  logic lock_seen;
  logic protocol_seen;
  lane_state_e state_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      masked <= 1'b0;
      lock_seen <= 1'b0;
      protocol_seen <= 1'b0;
      state_seen <= UNLOCKED;
      locked <= 1'b0;
    end else begin
      masked <= reading_next && !delivering;
      lock_seen <= lock_now;
      protocol_seen <= protocol_error;
      state_seen <= state_now;
      locked <= state_now == LOCKED;
    end
  end

  // A failure read in the marker cycle happened before the marker unless the
  // lane is one word late
  assign missed_marker = (state_seen != LOCKED && !lock_seen) || (fail && position != LateLead);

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
  lane_state_e state_next;
  logic [PosW-1:0] position_next;

  always_comb begin
    state_next = state_now;
    position_next = position;
    if (!rst_n || soft_rst) begin
      state_next = UNLOCKED;
      position_next = '0;
    end else if (lock_now) begin
      state_next = LOCKED;
      position_next = found_position;
    end else if (protocol_error) begin
      state_next = FAILED;
    end else if (unlock) begin
      position_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    state <= state_next;
    position <= position_next;
  end

  // Choose the window position of the next cycle's word one edge ahead. Word
  // 1 onwards comes from the lane's position. Word 0 comes from the only
  // first-word flag in the window when there is one, and otherwise from the
  // position, because a lane that locks or stays LOCKED delivers exactly
  // those words. The pins alone are not seen yet, so a lane at position 0
  // with one older flag in the window is given the guard, and its pins win
  // over that flag when they carry a flag too.
  typedef struct packed {
    logic [Depth-1:0] hot;
    logic guard;
  } pick_t;

  typedef struct packed {
    logic later;
    logic played;
  } play_pick_t;

  localparam int PickWord = 0;
  localparam int PickTower = 1;
  localparam int PickCrc = 2;
  localparam int PickCopies = 3;

  logic later_next;
  logic [Depth-1:1] starts_next;
  logic [PosW-1:0] position_kept;
  pick_t pick_locked;
  pick_t pick_kept;
  pick_t pick_next;

  assign later_next  = reading_next && !last_next;
  assign starts_next = starts[Depth-2:0];

  function automatic pick_t pick_for(input logic later, input logic [Depth-1:1] older_starts,
                                     input logic [PosW-1:0] lane_position);
    pick_t choice;
    choice = '0;
    if (later || (older_starts[1] && older_starts[2])) begin
      choice.hot = Depth'(1) << lane_position;
    end else if (older_starts[2]) begin
      choice.hot[2] = 1'b1;
      choice.guard  = lane_position == '0;
    end else if (older_starts[1]) begin
      choice.hot[1] = 1'b1;
      choice.guard  = lane_position == '0;
    end else begin
      choice.hot[0] = 1'b1;
    end
    return choice;
  endfunction

  // Form the select for both outcomes of the lock decision and choose last.
  // The decision waits on the event start, the marker and the whole window.
  assign position_kept = (!rst_n || soft_rst || unlock) ? '0 : position;
  assign pick_locked = pick_for(later_next, starts_next, found_position);
  assign pick_kept = pick_for(later_next, starts_next, position_kept);
  assign pick_next = lock_now ? pick_locked : pick_kept;

  // Copy the select per group of loads: the word, the towers and the CRC
  pick_t [PickCopies-1:0] pick;
  play_pick_t play_pick;

  tcj_copies #(
      .WIDTH ($bits(pick_t)),
      .COPIES(PickCopies)
  ) u_pick (
      .clk(clk),
      .clear(1'b0),
      .d(pick_next),
      .q(pick)
  );

  // The played choice of word 0 is the spy's play_ready flop. Later words
  // take the choice registered at the word before, which holds over the
  // event.
  tcj_copy #(
      .WIDTH($bits(play_pick_t))
  ) u_play_pick (
      .clk(clk),
      .clear(1'b0),
      .d({later_next, play_next}),
      .q(play_pick)
  );

  // Apply the guard per group
  logic [PickCopies-1:0] pins_win;
  logic [PickCopies-1:0][Depth-1:0] hot;
  logic play_now;

  for (genvar c = 0; c < PickCopies; c++) begin : g_hot
    assign pins_win[c] = pick[c].guard && pin_valid && pin_first;
    assign hot[c] = pins_win[c] ? Depth'(1) : pick[c].hot;
  end

  assign play_now = play_pick.later ? play_pick.played : play_ready;

  // Select the words
  lane_word_t word_pick;
  raw_tower_t [TOWERS_PER_WORD-1:0] tower_pick;
  logic [CRC_W-1:0] crc_pick;
  logic [CRC_W-1:0] share_pick;

  always_comb begin
    word_pick  = '0;
    crc_pick   = '0;
    share_pick = '0;
    for (int p = 0; p < Depth; p++) begin
      word_pick  = word_pick | (window_data[p] & {LANE_W{hot[PickWord][p]}});
      crc_pick   = crc_pick | (window_crc[p] & {CRC_W{hot[PickCrc][p]}});
      share_pick = share_pick | (window_share[p] & {CRC_W{hot[PickCrc][p]}});
    end
  end

  always_comb begin
    for (int s = 0; s < TOWERS_PER_WORD; s++) begin
      tower_pick[s] = raw_tower_t'(play_word[s*TowerW+:RawW]) & {RawW{play_now}};
      for (int p = 0; p < Depth; p++) begin
        tower_pick[s] = tower_pick[s]
            | (raw_tower_t'(window_data[p][s*TowerW+:RawW]) & {RawW{hot[PickTower][p] && !play_now}});
      end
    end
  end

  // Check the CRC of the word decided now and register the result with it.
  // A mismatch fails the lane from the next word on, which is word 0 of the
  // next event.
  localparam logic [CRC_W-1:0] InitAhead = tcj_crc_pkg::crc16_update64(CRC_INIT, '0);

  logic [CRC_W-1:0] crc_ahead;
  logic [CRC_W-1:0] crc_next;

  assign crc_next = (play_pick.later ? crc_ahead : InitAhead) ^ share_pick;

  // Run the CRC every cycle, and keep it already advanced over the next word's
  // position so that only the word's own share is left to add. Word 0 restarts
  // it, and only an event whose every word was delivered is checked.
  always_ff @(posedge clk) begin
    crc_ahead <= tcj_crc_pkg::crc16_update64(crc_next, '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      crc_error <= 1'b0;
    end else begin
      crc_error <= delivering && last_next && (crc_next != crc_pick);
    end
  end

  // Register the words unmasked. The mask of each is a flop of its own, so
  // the output is an AND of flops.
  lane_word_t word_q;
  raw_tower_t [TOWERS_PER_WORD-1:0] tower_q;
  logic keep_word;
  logic keep_tower;

  always_ff @(posedge clk) begin
    word_q  <= word_pick;
    tower_q <= tower_pick;
  end

  tcj_copy #(
      .WIDTH(2)
  ) u_keep (
      .clk(clk),
      .clear(1'b0),
      .d({delivering, play_next || delivering}),
      .q({keep_word, keep_tower})
  );

  assign word = word_q & {LANE_W{keep_word}};

  for (genvar s = 0; s < TOWERS_PER_WORD; s++) begin : g_tower
    assign tower[s] = tower_q[s] & {RawW{keep_tower}};
  end

  assign fail = protocol_seen || crc_error;

endmodule
