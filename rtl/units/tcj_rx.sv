// Input lanes

module tcj_rx
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [N_LANES*LANE_W-1:0] rx_data,
    input logic [N_LANES-1:0] rx_valid,
    input logic [N_LANES-1:0] rx_first,
    input logic [N_LANES*16-1:0] rx_crc,
    tcj_timing_if.sink timing,
    tcj_cfg_if.unit cfg,
    tcj_arrival_if.source arrival,
    tcj_flag_if.source flag,
    tcj_status_if.rx status,
    tcj_spy_lane_if.rx spy
);

  localparam int CrcW = tcj_crc_pkg::CRC_W;

  // Sequence the event words. Word j is read in the cycle before edge E_k + j + 2, one
  // edge after its latest allowed arrival.
  typedef struct packed {
    logic reading;
    logic first;
    logic last;
    logic [ETA_BITS-1:0] index;
  } sequence_t;

  typedef struct packed {
    logic reading;
    logic last;
    logic [ETA_BITS-1:0] index;
  } count_t;

  sequence_t sequence_next;
  count_t count_q;
  logic [TAG_W-1:0] tag;
  logic bank;
  logic last_word;

  always_comb begin
    sequence_next = '{
        reading: count_q.reading,
        first: 1'b0,
        last: count_q.last,
        index: count_q.index
    };
    if (!rst_n || cfg.soft_rst) begin
      sequence_next.reading = 1'b0;
      sequence_next.index   = '0;
    end else if (timing.ev_start) begin
      sequence_next.reading = 1'b1;
      sequence_next.index   = '0;
    end else if (count_q.reading) begin
      sequence_next.reading = !count_q.last;
      sequence_next.index   = count_q.index + ETA_BITS'(1);
    end
    // Mark the first and last words from the start strobe and the present
    // index, so that every lane sees them two gates after the start
    sequence_next.first = sequence_next.reading && timing.ev_start;
    sequence_next.last = sequence_next.reading && !timing.ev_start
        && (count_q.index == ETA_BITS'(N_ETA - 2));
  end

  always_ff @(posedge clk) begin
    count_q <= {sequence_next.reading, sequence_next.last, sequence_next.index};
  end

  assign last_word = count_q.last;

  // Copy the sequence for each consumer, so that no flop drives more than a
  // few dozen loads. Each copy loads the same next value as the master, reset
  // included.
  sequence_t arrival_copy;
  count_t spy_copy;

  tcj_copy #(
      .WIDTH($bits(sequence_t))
  ) u_arrival_copy (
      .clk(clk),
      .clear(1'b0),
      .d(sequence_next),
      .q(arrival_copy)
  );

  tcj_copy #(
      .WIDTH($bits(count_t))
  ) u_spy_copy (
      .clk(clk),
      .clear(1'b0),
      .d({sequence_next.reading, sequence_next.last, sequence_next.index}),
      .q(spy_copy)
  );

  always_ff @(posedge clk) begin
    if (timing.ev_start) begin
      tag  <= timing.ev_tag;
      bank <= timing.ev_bank;
    end
  end

  // Remember a marker for the first event after a resync, which unlocks every lane
  logic lock_armed;
  logic unlock;

  assign unlock = timing.ev_start && timing.ev_resync;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      lock_armed <= 1'b0;
    end else begin
      lock_armed <= !timing.ev_start && (lock_armed || timing.marker);
    end
  end

  // Replace the words of a played event with the stored ones. Playback of an
  // event is known in the cycle of its start, and the spy gives each played
  // word in the cycle before its delivery.
  logic play_next;

  assign play_next = (timing.ev_start && spy.play_ready) || (spy.play && !last_word);

  // Align and check each lane
  lane_word_t [N_LANES-1:0] word;
  raw_tower_t [N_LANES-1:0][TOWERS_PER_WORD-1:0] tower;
  logic [N_LANES-1:0] masked;
  logic [N_LANES-1:0] crc_error;
  logic [N_LANES-1:0] fail;
  logic [N_LANES-1:0] locked;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    tcj_rx_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .soft_rst(cfg.soft_rst),
        .pin_data(rx_data[l*LANE_W+:LANE_W]),
        .pin_valid(rx_valid[l]),
        .pin_first(rx_first[l]),
        .pin_crc(rx_crc[l*CrcW+:CrcW]),
        .marker(timing.marker),
        .starting(timing.ev_start),
        .unlock(unlock),
        .armed(lock_armed),
        .reading_next(sequence_next.reading),
        .first_next(sequence_next.first),
        .last_next(sequence_next.last),
        .play_next(play_next),
        .play_ready(spy.play_ready),
        .play_word(spy.play_word[l]),
        .word(word[l]),
        .tower(tower[l]),
        .masked(masked[l]),
        .crc_error(crc_error[l]),
        .fail(fail[l]),
        .locked(locked[l])
    );
  end

  // Post the event flags after the last word. A lane masked anywhere in an event
  // stays masked to its end, so the last word alone decides FLAG_LANE.
  logic post;
  flags_t post_flags;
  logic [TAG_W-1:0] post_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      post <= 1'b0;
    end else begin
      post <= last_word;
    end
  end

  // Flag a played event as played only, because its words never came from the lanes
  flags_t event_flags;

  always_comb begin
    event_flags = '0;
    event_flags[FLAG_LANE] = |masked && !spy.play;
    event_flags[FLAG_CRC] = |crc_error && !spy.play;
    event_flags[FLAG_PLAYBACK] = spy.play;
  end

  always_ff @(posedge clk) begin
    if (last_word) begin
      post_tag   <= tag;
      post_flags <= event_flags;
    end
  end

  // Register the status pulses
  logic [N_LANES-1:0] fail_pulse;
  logic [N_LANES-1:0] crc_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      fail_pulse <= '0;
      crc_pulse  <= '0;
    end else begin
      fail_pulse <= fail;
      crc_pulse  <= crc_error;
    end
  end

  assign arrival.tower = tower;
  assign arrival.valid = arrival_copy.reading;
  assign arrival.first = arrival_copy.first;
  assign arrival.last = arrival_copy.last;
  assign arrival.index = arrival_copy.index;
  assign arrival.tag = tag;
  assign arrival.bank = bank;

  assign flag.valid = post;
  assign flag.tag = post_tag;
  assign flag.flags = post_flags;

  assign spy.valid = spy_copy.reading;
  assign spy.last = spy_copy.last;
  assign spy.index = spy_copy.index;
  // Give the spy the lane words and the registered CRC result, so that no spy
  // output depends on the playback inputs or waits on the CRC tree. Input
  // capture and playback never run together.
  assign spy.word = word;
  assign spy.masked = masked;
  assign spy.crc_error = crc_pulse;

  assign status.lane_locked = locked;
  assign status.lane_fail = fail_pulse;
  assign status.lane_crc = crc_pulse;

endmodule
