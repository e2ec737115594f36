// Input lane testbench

module tcj_rx_tb;
  import tcj_pkg::*;

  localparam int Period = 10;
  localparam int Events = 700;
  localparam int Edges = Events * (N_ETA + 8) + 4 * N_ETA;

  typedef enum int {
    UNLOCKED,
    LOCKED,
    FAILED
  } lane_state_e;

  logic clk = 1'b0;
  always #(Period / 2) clk = !clk;

  logic rst_n;
  logic [N_LANES*LANE_W-1:0] rx_data;
  logic [N_LANES-1:0] rx_valid;
  logic [N_LANES-1:0] rx_first;
  logic [N_LANES*16-1:0] rx_crc;

  tcj_timing_if timing ();
  tcj_cfg_if cfg ();
  tcj_arrival_if arrival ();
  tcj_flag_if flag ();
  tcj_status_if status ();
  tcj_spy_lane_if spy ();

  tcj_rx dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_data(rx_data),
      .rx_valid(rx_valid),
      .rx_first(rx_first),
      .rx_crc(rx_crc),
      .timing(timing.sink),
      .cfg(cfg.unit),
      .arrival(arrival.source),
      .flag(flag.source),
      .status(status.rx),
      .spy(spy.rx)
  );

  // Leave playback off
  assign spy.play = 1'b0;
  assign spy.play_ready = 1'b0;
  assign spy.play_word = '0;

  // Pins of every lane at every edge
  lane_word_t pin_data[N_LANES][];
  bit pin_valid[N_LANES][];
  bit pin_first[N_LANES][];
  bit [15:0] pin_crc[N_LANES][];

  // Event schedule as the timing unit would give it
  typedef struct {
    longint ek;
    int tag;
    bit bank;
    bit resync;
  } event_t;

  event_t events[$];
  int start_at[];
  bit marker_at[];
  bit soft_at[];
  bit reset_at[];
  longint last_edge;

  // Expected outputs by edge
  int exp_event[];
  int exp_index[];
  lane_word_t exp_word[][N_LANES];
  int exp_post[];
  bit [15:0] exp_post_flags[];
  bit [N_LANES-1:0] exp_fail[];
  bit [N_LANES-1:0] exp_crc[];
  bit [N_LANES-1:0] locked_after[];

  // Coverage
  int n_lock[3];
  int n_valid_drop = 0;
  int n_first_missing = 0;
  int n_first_extra = 0;
  int n_crc_bad = 0;
  int n_slip = 0;
  int n_out_of_window = 0;
  int n_crc_flag = 0;
  int n_fail = 0;
  int n_soft = 0;
  int n_reset = 0;
  int n_resync_unlock = 0;
  int n_relock = 0;
  int n_burst = 0;
  int n_stray = 0;
  int errors = 0;
  int checks = 0;

  // CRC-16 0x1021, bit 63 first, written bit by bit
  function automatic bit [15:0] crc_word(input bit [15:0] crc, input bit [63:0] data);
    bit feedback;
    for (int b = 63; b >= 0; b--) begin
      feedback = crc[15] ^ data[b];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  // Write one lane word, later events overwrite earlier ones
  function automatic void put(input int lane, input longint when, input lane_word_t data,
                              input bit first, input bit [15:0] crc);
    if (when < 0 || when >= last_edge) return;
    pin_data[lane][when]  = data;
    pin_valid[lane][when] = 1;
    pin_first[lane][when] = first;
    pin_crc[lane][when]   = crc;
  endfunction

  // Build the schedule and the lane traffic
  task automatic generate_traffic();
    longint ek;
    int lead[N_LANES];
    int hold[N_LANES];
    lane_word_t words[];
    bit [15:0] crc;
    longint at;
    event_t ev;
    int fault;
    int j;
    bit burst;
    bit gap;

    last_edge = Edges;
    foreach (pin_data[l]) begin
      pin_data[l]  = new[Edges];
      pin_valid[l] = new[Edges];
      pin_first[l] = new[Edges];
      pin_crc[l]   = new[Edges];
      for (int t = 0; t < Edges; t++) begin
        pin_data[l][t] = {$urandom, $urandom};
        pin_crc[l][t]  = 16'($urandom);
      end
      lead[l] = $urandom_range(2) - 1;
      hold[l] = 0;
    end
    start_at  = new[Edges];
    marker_at = new[Edges];
    soft_at   = new[Edges];
    reset_at  = new[Edges];
    foreach (start_at[t]) start_at[t] = -1;
    words = new[N_ETA];

    ek = 12;
    for (int k = 0; k < Events; k++) begin
      if (ek + 2 * N_ETA + D_MIN + 8 >= Edges) break;
      ev.ek = ek;
      ev.tag = k % N_TAGS;
      ev.bank = 1'($urandom);
      ev.resync = 0;
      gap = 0;
      if (k > 0 && $urandom_range(99) < 6) begin
        gap = 1;
        // A drain gap as after a resync
        ev.ek = ek + D_MIN + $urandom_range(2, N_ETA);
        ev.resync = $urandom_range(1);
      end
      ek = ev.ek;
      events.push_back(ev);
      start_at[ek+1] = k;

      // Markers: between events, with the event start, or inside the previous event
      if (k == 3 || $urandom_range(99) < 22 || (ev.resync && $urandom_range(1))) begin
        case ($urandom_range(
            3
        ))
          0: marker_at[ek] = 1;
          1: marker_at[ek-$urandom_range(1, 4)] = 1;
          2: marker_at[ek+$urandom_range(1, 3)] = 1;
          default: marker_at[ek-$urandom_range(5, N_ETA-1)] = 1;
        endcase
      end

      // Every lane drops a word after locking on an event whose word 0 coincides
      // with the next marker
      burst = (k % 50 == 25);
      if (burst) begin
        marker_at[ek-3] = 1;
        marker_at[ek+1] = 1;
        n_burst++;
      end

      // Lane words with slips, protocol faults and CRC faults
      for (int l = 0; l < N_LANES; l++) begin
        if (hold[l] > 0) begin
          hold[l]--;
          if (hold[l] == 0) lead[l] = $urandom_range(2) - 1;
        end else if (k > 6 && $urandom_range(999) < 8) begin
          lead[l] = $urandom_range(1) ? 2 : -2;
          hold[l] = $urandom_range(3, 12);
          n_out_of_window++;
        end else if (k > 6 && $urandom_range(999) < 20) begin
          if (lead[l] == -1) lead[l] = 0;
          else if (lead[l] == 1) lead[l] = 0;
          else lead[l] = $urandom_range(1) ? 1 : -1;
          n_slip++;
        end

        // A stray first word in a drain gap, one or two edges ahead of word 0
        if (gap && $urandom_range(2) == 0) begin
          put(l, ek + lead[l] - $urandom_range(1, 2), {$urandom, $urandom}, 1, 16'($urandom));
          n_stray++;
        end

        crc = 16'hFFFF;
        for (int w = 0; w < N_ETA; w++) begin
          words[w] = {$urandom, $urandom};
          crc = crc_word(crc, words[w]);
        end
        fault = (k > 6) ? $urandom_range(999) : 1000;
        for (int w = 0; w < N_ETA; w++) begin
          at = ek + w + lead[l];
          put(l, at, words[w], w == 0, (w == N_ETA - 1) ? crc : 16'($urandom));
        end
        j  = $urandom_range(N_ETA - 1);
        at = ek + j + lead[l];
        if (burst) begin
          at = ek + N_ETA / 2 + lead[l];
          fault = 0;
        end
        if (at >= 0 && at < Edges) begin
          if (fault < 6) begin
            pin_valid[l][at] = 0;
            n_valid_drop++;
          end else if (fault < 10) begin
            at = ek + lead[l];
            pin_first[l][at] = 0;
            n_first_missing++;
          end else if (fault < 14 && j > 0) begin
            pin_first[l][at] = 1;
            n_first_extra++;
          end else if (fault < 20) begin
            at = ek + N_ETA - 1 + lead[l];
            pin_crc[l][at] = pin_crc[l][at] ^ 16'(1 << $urandom_range(15));
            n_crc_bad++;
          end else if (fault < 26) begin
            pin_data[l][at] = pin_data[l][at] ^ (64'd1 << $urandom_range(63));
            n_crc_bad++;
          end
        end
      end
      ek += N_ETA;
    end

    // Soft resets, some on an event start, and hard resets
    for (int r = 0; r < 8; r++) begin
      at = events[$urandom_range(40, events.size()-20)].ek + $urandom_range(N_ETA + 4);
      if (r % 3 == 0) at = events[$urandom_range(40, events.size()-20)].ek + 1;
      soft_at[at] = 1;
      if (at >= 1 && start_at[at+1] >= 0) start_at[at+1] = -1;
    end
    for (int r = 0; r < 3; r++) begin
      at = events[$urandom_range(40, events.size()-20)].ek + $urandom_range(N_ETA);
      for (int c = 0; c < r + 1; c++) reset_at[at+c] = 1;
    end
    for (int t = 0; t < 3; t++) reset_at[t] = 1;
    for (int t = 0; t < Edges; t++) begin
      if (reset_at[t]) begin
        start_at[t] = -1;
        if (t > 0) marker_at[t-1] = 0;
      end
    end
  endtask

  // Reference model, one edge at a time
  lane_state_e state[N_LANES];
  int lane_lead[N_LANES];
  bit [15:0] lane_crc[N_LANES];
  longint fail_pin[N_LANES];
  bit pending[N_LANES];
  bit try_lock[N_LANES];
  bit armed;
  int current;
  bit lane_flag;
  bit crc_flag;

  function automatic void model_word(input longint t);
    event_t ev;
    int j;
    longint at;
    bit ok;
    int found;
    int found_lead;
    bit quiet;

    ev = events[current];
    j = int'(t - ev.ek - 2);
    quiet = soft_at[t] || reset_at[t];
    exp_event[t] = current;
    exp_index[t] = j;
    if (j == 0) begin
      lane_flag = 0;
      crc_flag  = 0;
      for (int l = 0; l < N_LANES; l++) begin
        if (try_lock[l] && state[l] != LOCKED) begin
          found = 0;
          found_lead = 0;
          for (int d = -1; d <= 1; d++) begin
            at = ev.ek + d;
            if (pin_valid[l][at] && pin_first[l][at]) begin
              found++;
              found_lead = d;
            end
          end
          if (found == 1) begin
            if (state[l] == FAILED) n_relock++;
            state[l] = LOCKED;
            lane_lead[l] = found_lead;
            n_lock[found_lead+1]++;
          end
        end
      end
    end

    for (int l = 0; l < N_LANES; l++) begin
      exp_word[t][l] = '0;
      if (state[l] != LOCKED) begin
        lane_flag = 1;
        continue;
      end
      at = ev.ek + j + lane_lead[l];
      ok = pin_valid[l][at] && (pin_first[l][at] == (j == 0));
      if (!ok) begin
        state[l] = FAILED;
        fail_pin[l] = at;
        lane_flag = 1;
        if (!quiet) exp_fail[t+1][l] = 1;
        n_fail++;
        continue;
      end
      exp_word[t][l] = pin_data[l][at];
      lane_crc[l] = crc_word((j == 0) ? 16'hFFFF : lane_crc[l], pin_data[l][at]);
      if (j == N_ETA - 1 && lane_crc[l] != pin_crc[l][at]) begin
        state[l] = FAILED;
        fail_pin[l] = at;
        crc_flag = 1;
        n_crc_flag++;
        if (!quiet) begin
          exp_fail[t+1][l] = 1;
          exp_crc[t+1][l]  = 1;
        end
      end
    end

    if (j == N_ETA - 1) begin
      if (!quiet) begin
        exp_post[t+1] = current;
        exp_post_flags[t+1] = '0;
        exp_post_flags[t+1][FLAG_LANE] = lane_flag;
        exp_post_flags[t+1][FLAG_CRC] = crc_flag;
      end
      current = -1;
    end
  endfunction

  task automatic run_model();
    exp_event = new[Edges + 2];
    exp_index = new[Edges + 2];
    exp_word = new[Edges + 2];
    exp_post = new[Edges + 2];
    exp_post_flags = new[Edges + 2];
    exp_fail = new[Edges + 2];
    exp_crc = new[Edges + 2];
    locked_after = new[Edges + 2];
    foreach (exp_event[t]) begin
      exp_event[t] = -1;
      exp_post[t]  = -1;
    end
    foreach (state[l]) begin
      state[l] = UNLOCKED;
      pending[l] = 0;
      try_lock[l] = 0;
    end
    armed   = 0;
    current = -1;

    for (longint t = 0; t < Edges; t++) begin
      // Word of the running event, read in the cycle before this edge
      if (current >= 0) model_word(t);

      // A marker at edge m arms every lane that was not LOCKED at m, by the pin edge of
      // its failure. The first event after a resync is armed by any marker since the last
      // event start, because every lane is unlocked for it.
      if (t > 0 && marker_at[t-1]) begin
        armed = 1;
        foreach (state[l]) begin
          if (state[l] == UNLOCKED || (state[l] == FAILED && fail_pin[l] < t - 1)) pending[l] = 1;
        end
      end
      if (start_at[t] >= 0) begin
        if (events[start_at[t]].resync) begin
          foreach (state[l]) state[l] = UNLOCKED;
          n_resync_unlock++;
        end
        foreach (state[l]) begin
          try_lock[l] = events[start_at[t]].resync ? armed : pending[l];
          pending[l]  = 0;
        end
        armed   = 0;
        current = start_at[t];
      end

      // Resets
      if (soft_at[t] || reset_at[t]) begin
        foreach (state[l]) begin
          state[l]   = UNLOCKED;
          pending[l] = 0;
        end
        armed   = 0;
        current = -1;
        if (soft_at[t]) n_soft++;
        if (reset_at[t] && t > 0 && !reset_at[t-1]) n_reset++;
      end

      foreach (state[l]) locked_after[t][l] = (state[l] == LOCKED);
    end
  endtask

  task automatic expect_eq(input string what, input longint t, input longint seen,
                           input longint want);
    checks++;
    if (seen != want) begin
      errors++;
      if (errors <= 20)
        $display("  FAIL edge %0d: %s: seen %0h, expected %0h", t, what, seen, want);
    end
  endtask

  // Compare the outputs present before edge t
  task automatic check_edge(input longint t);
    int e;
    expect_eq("arrival.valid", t, arrival.valid, exp_event[t] >= 0);
    if (exp_event[t] >= 0 && arrival.valid) begin
      e = exp_event[t];
      expect_eq("arrival.index", t, arrival.index, exp_index[t]);
      expect_eq("arrival.first", t, arrival.first, exp_index[t] == 0);
      expect_eq("arrival.last", t, arrival.last, exp_index[t] == N_ETA - 1);
      expect_eq("arrival.tag", t, arrival.tag, events[e].tag);
      expect_eq("arrival.bank", t, arrival.bank, events[e].bank);
      for (int l = 0; l < N_LANES; l++) begin
        for (int s = 0; s < TOWERS_PER_WORD; s++) begin
          expect_eq($sformatf("tower lane %0d slot %0d", l, s), t, arrival.tower[l][s],
                    exp_word[t][l][16*s+:13]);
        end
      end
    end
    expect_eq("flag.valid", t, flag.valid, exp_post[t] >= 0);
    if (exp_post[t] >= 0 && flag.valid) begin
      expect_eq("flag.tag", t, flag.tag, events[exp_post[t]].tag);
      expect_eq("flag.flags", t, flag.flags, exp_post_flags[t]);
    end
    expect_eq("lane_fail", t, status.lane_fail, exp_fail[t]);
    expect_eq("lane_crc", t, status.lane_crc, exp_crc[t]);
    expect_eq("lane_locked", t, status.lane_locked, locked_after[t-1]);
  endtask

  initial begin
    void'($urandom(32'd4242));
    $display("tcj_rx_tb: N_ETA %0d, %0d lanes, %0d events", N_ETA, N_LANES, Events);
    $display("generating lane traffic");
    generate_traffic();
    $display("running the model");
    run_model();
    $display("simulating %0d edges", Edges);

    timing.frame_start = 0;
    cfg.thr = '0;
    cfg.live_bank = 0;
    @(posedge clk);
    for (longint t = 0; t < Edges; t++) begin
      @(negedge clk);
      rst_n = !reset_at[t];
      cfg.soft_rst = soft_at[t];
      for (int l = 0; l < N_LANES; l++) begin
        rx_data[l*LANE_W+:LANE_W] = pin_data[l][t];
        rx_valid[l] = pin_valid[l][t];
        rx_first[l] = pin_first[l][t];
        rx_crc[l*16+:16] = pin_crc[l][t];
      end
      timing.marker = (t > 0) && marker_at[t-1];
      timing.ev_start = start_at[t] >= 0;
      timing.ev_tag = (start_at[t] >= 0) ? TAG_W'(events[start_at[t]].tag) : TAG_W'($urandom);
      timing.ev_bank = (start_at[t] >= 0) ? events[start_at[t]].bank : 1'($urandom);
      timing.ev_resync = (start_at[t] >= 0) ? events[start_at[t]].resync : 1'($urandom);
      #1;
      if (t >= 3) check_edge(t);
      if (t % 5000 == 0) $display("  edge %0d, %0d errors", t, errors);
    end

    $display("summary: locks at lead -1/0/+1: %0d/%0d/%0d, relocks after failure %0d", n_lock[0],
             n_lock[1], n_lock[2], n_relock);
    $display("summary: %0d slips, %0d out-of-window stretches, %0d valid drops, %0d marker bursts",
             n_slip, n_out_of_window, n_valid_drop, n_burst);
    $display("summary: %0d missing, %0d extra and %0d stray first flags, %0d CRC faults injected",
             n_first_missing, n_first_extra, n_stray, n_crc_bad);
    $display("summary: %0d lane failures, %0d CRC flags, %0d soft resets, %0d resets, %0d resyncs",
             n_fail, n_crc_flag, n_soft, n_reset, n_resync_unlock);
    if (n_lock[0] == 0 || n_lock[1] == 0 || n_lock[2] == 0) begin
      errors++;
      $display("  FAIL: a lead was never locked");
    end
    if (n_relock == 0 || n_crc_flag == 0 || n_soft == 0 || n_reset == 0 || n_resync_unlock == 0
        || n_stray == 0)
    begin
      errors++;
      $display("  FAIL: a listed case was not reached");
    end
    if (errors == 0) $display("tcj_rx_tb: PASS, %0d checks", checks);
    else $display("tcj_rx_tb: FAIL, %0d errors in %0d checks", errors, checks);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
