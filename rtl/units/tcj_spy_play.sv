// Playback sequencer

module tcj_spy_play
  import tcj_pkg::*;
  import tcj_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    input logic start,
    input logic stop,
    input play_cfg_t cfg,

    input logic ev_start,
    input logic last_word,

    output logic playing,
    output logic playing_next,
    output logic play,
    output logic play_ready,
    output logic read,
    output logic [SPY_ROW_W-1:0] read_row,
    output logic load,
    output logic load_ram,
    output logic keep_ahead,
    output logic done
);

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    ACTIVE
  } play_state_e;

  play_state_e state;
  logic fetch_second;
  logic fetch_third;
  logic ready;
  logic stop_req;
  logic stopping;
  logic final_event;
  logic endless;
  logic [ETA_BITS:0] burst;
  logic [PLAY_EVENTS_W-1:0] events_left;
  logic [PLAY_PASSES_W-1:0] passes_left;

  // Play an event only from its start, once words 0 and 1 have been fetched.
  // Word 2 is fetched one edge later, in time for the edge after the start.
  // A stop stays out of the start test for one edge, so an event that starts
  // at the edge the stop completes is still played. Whether an event that
  // starts now is played is held in a flop, so that rx can select its words
  // in the cycle of the start.
  logic begin_event;
  logic last_of_count;
  logic ending_active;
  logic finish;

  assign begin_event = ev_start && play_ready;
  assign last_of_count = !endless && (events_left == PLAY_EVENTS_W'(1))
      && (passes_left == PLAY_PASSES_W'(1));
  assign ending_active = (state == ACTIVE) && last_word && !begin_event;
  assign finish = ((state == WAIT) && (stop_req || stopping) && !begin_event)
      || (ending_active && (final_event || stop_req || stopping));

  play_state_e state_next;
  logic ready_next;
  logic stop_req_next;
  logic stopping_next;
  logic final_event_next;

  always_comb begin
    state_next = state;
    ready_next = ready;
    stop_req_next = stop_req;
    stopping_next = stopping;
    final_event_next = final_event;
    if (fetch_second) ready_next = 1'b1;
    if (stop && state != IDLE) stop_req_next = 1'b1;
    if (stop_req) stopping_next = 1'b1;

    if (!rst_n || soft_rst) begin
      state_next = IDLE;
    end else if (start) begin
      state_next = WAIT;
    end else if (begin_event) begin
      state_next = ACTIVE;
      final_event_next = last_of_count;
    end else if (finish) begin
      state_next = IDLE;
    end else if (ending_active) begin
      state_next = WAIT;
    end

    // Clear the run flags at reset, START and the end of playback
    if (!rst_n || soft_rst || start || finish) begin
      ready_next = 1'b0;
      stop_req_next = 1'b0;
      stopping_next = 1'b0;
      final_event_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    state <= state_next;
    ready <= ready_next;
    stop_req <= stop_req_next;
    stopping <= stopping_next;
    final_event <= final_event_next;
    play <= state_next == ACTIVE;
    play_ready <= (state_next != IDLE) && ready_next && !stopping_next && !final_event_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      fetch_second <= 1'b0;
      fetch_third <= 1'b0;
      burst <= '0;
    end else if (start) begin
      fetch_second <= 1'b1;
      fetch_third <= 1'b0;
      burst <= '0;
    end else begin
      fetch_second <= 1'b0;
      fetch_third  <= fetch_second;
      if (begin_event) begin
        burst <= (ETA_BITS + 1)'(N_ETA);
      end else if (burst != '0) begin
        burst <= burst - (ETA_BITS + 1)'(1);
      end
    end
  end

  // Count the events and passes left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_left <= '0;
      passes_left <= '0;
      endless <= 1'b0;
    end else if (start) begin
      events_left <= cfg.events;
      passes_left <= cfg.passes;
      endless <= cfg.passes == '0;
    end else if (begin_event) begin
      if (events_left == PLAY_EVENTS_W'(1)) begin
        events_left <= cfg.events;
        passes_left <= passes_left - PLAY_PASSES_W'(1);
      end else begin
        events_left <= events_left - PLAY_EVENTS_W'(1);
      end
    end
  end

  // Walk the rows
  // Words 0, 1 and 2 of an event are read ahead, at START and the two edges
  // after it or at the last three edges of the previous event, and words 3 on
  // from the edge after the start, each two edges before rx selects it. The
  // reads depend on flops only, because the event start arrives too late for
  // the RAM pins. Word 0 waits in the flops after the RAM, word 1 in the
  // staging flops and word 2 at the RAM output, which nothing else reads
  // while playback runs.
  logic [SPY_ROW_W-1:0] row;
  logic [ETA_BITS-1:0] row_word;
  logic [PLAY_EVENTS_W-1:0] row_event;
  logic pass_end;

  assign read = start || fetch_second || fetch_third || (burst != '0);
  assign read_row = start ? cfg.first_row : row;
  assign pass_end = (row_word == ETA_BITS'(N_ETA - 1))
      && (row_event == cfg.events - PLAY_EVENTS_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row <= '0;
      row_word <= '0;
      row_event <= '0;
    end else if (start) begin
      row <= cfg.first_row + SPY_ROW_W'(1);
      row_word <= ETA_BITS'(1);
      row_event <= '0;
    end else if (read) begin
      row_word <= row_word + ETA_BITS'(1);
      if (pass_end) begin
        row <= cfg.first_row;
        row_event <= '0;
      end else begin
        row <= row + SPY_ROW_W'(1);
        if (row_word == ETA_BITS'(N_ETA - 1)) row_event <= row_event + PLAY_EVENTS_W'(1);
      end
    end
  end

  // Note what the last read left at the RAM output
  logic second_out;
  logic other_out;
  logic began;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      second_out <= 1'b0;
      other_out <= 1'b0;
      began <= 1'b0;
    end else begin
      second_out <= read && !start && (row_word == ETA_BITS'(1));
      other_out <= read && (start || (row_word != ETA_BITS'(1) && row_word != ETA_BITS'(2)));
      began <= begin_event;
    end
  end

  // Take each word into the flops after the RAM in turn
  // Word 1 comes from the RAM output when the event starts right after its
  // read, and from the staging flops otherwise. Word 2 is taken at the edge
  // after the start, and every other word at the edge after its read. The
  // start only enables the load, so that the late start strobe selects no
  // data.
  assign load = other_out || began || begin_event;
  assign load_ram = other_out || began || second_out;
  assign keep_ahead = second_out;

  // Report the end of playback, by count, stop or soft reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= (state != IDLE) && (soft_rst || finish);
    end
  end

  assign playing = state != IDLE;
  assign playing_next = state_next != IDLE;

endmodule
