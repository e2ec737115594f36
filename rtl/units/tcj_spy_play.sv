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
    output logic read,
    output logic [SPY_ROW_W-1:0] read_row,
    output logic done
);

  typedef enum logic [1:0] {
    IDLE,
    WAIT,
    ACTIVE
  } play_state_e;

  play_state_e state;
  logic fetch;
  logic ready;
  logic stop_req;
  logic stopping;
  logic final_event;
  logic endless;
  logic [ETA_BITS-1:0] burst;
  logic [PLAY_EVENTS_W-1:0] events_left;
  logic [PLAY_PASSES_W-1:0] passes_left;

  // Play an event only from its start, once word 0 has been fetched. A stop
  // stays out of the start test for one edge, so an event that starts at the
  // edge the stop completes is still played.
  logic boundary;
  logic begin_event;
  logic last_of_count;
  logic ending_active;
  logic finish;

  assign boundary = (state == WAIT) || (state == ACTIVE && last_word);
  assign begin_event = ev_start && boundary && ready && !stopping && !final_event;
  assign last_of_count = !endless && (events_left == PLAY_EVENTS_W'(1))
      && (passes_left == PLAY_PASSES_W'(1));
  assign ending_active = (state == ACTIVE) && last_word && !begin_event;
  assign finish = ((state == WAIT) && (stop_req || stopping) && !begin_event)
      || (ending_active && (final_event || stop_req || stopping));

  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state <= IDLE;
      fetch <= 1'b0;
      ready <= 1'b0;
      stop_req <= 1'b0;
      stopping <= 1'b0;
      final_event <= 1'b0;
      burst <= '0;
    end else if (start) begin
      state <= WAIT;
      fetch <= 1'b1;
      ready <= 1'b0;
      stop_req <= 1'b0;
      stopping <= 1'b0;
      final_event <= 1'b0;
      burst <= '0;
    end else begin
      fetch <= 1'b0;
      if (fetch) ready <= 1'b1;
      if (stop && state != IDLE) stop_req <= 1'b1;
      if (stop_req) stopping <= 1'b1;

      if (begin_event) begin
        state <= ACTIVE;
        final_event <= last_of_count;
        burst <= ETA_BITS'(N_ETA - 1);
      end else begin
        if (burst != '0) burst <= burst - ETA_BITS'(1);
        if (finish) begin
          state <= IDLE;
          ready <= 1'b0;
          stop_req <= 1'b0;
          stopping <= 1'b0;
          final_event <= 1'b0;
        end else if (ending_active) begin
          state <= WAIT;
        end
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

  // Walk the rows. Word 0 of an event is fetched ahead, at the end of the
  // previous event or after START, and words 1 on are read from the event's
  // start, each one edge before the datapath takes it.
  logic [SPY_ROW_W-1:0] row;
  logic [ETA_BITS-1:0] row_word;
  logic [PLAY_EVENTS_W-1:0] row_event;
  logic pass_end;

  assign read = fetch || begin_event || (burst != '0);
  assign read_row = row;
  assign pass_end = (row_word == ETA_BITS'(N_ETA - 1))
      && (row_event == cfg.events - PLAY_EVENTS_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row <= '0;
      row_word <= '0;
      row_event <= '0;
    end else if (start) begin
      row <= cfg.first_row;
      row_word <= '0;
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

  // Report the end of playback, by count, stop or soft reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= (state != IDLE) && (soft_rst || finish);
    end
  end

  assign playing = state != IDLE;
  assign playing_next = rst_n && !soft_rst && (start || (playing && !finish));
  assign play = state == ACTIVE;

endmodule
