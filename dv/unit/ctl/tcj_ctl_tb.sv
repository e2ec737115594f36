// Timing and event schedule testbench

module tcj_ctl_tb;
  import tcj_pkg::*;
  import tb_map_pkg::*;

  localparam int Period = 10;
  localparam int StartLag = FRAME_L - TX_LAT;
  localparam int DoneLag = FRAME_L + FRAME_WORDS - 1;
  localparam int DrainGap = N_ETA + D_MIN;

  logic clk = 1'b0;
  always #(Period / 2) clk = !clk;

  logic rst_n;
  logic bx_strobe;
  logic orbit_marker;
  logic resync;

  tcj_cfg_if cfg ();
  tcj_timing_if timing ();
  tcj_status_if status ();
  tcj_flag_if rx_flag ();
  tcj_flag_if cal_flag ();
  tcj_flag_if jet_flag ();

  tcj_ctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .orbit_marker(orbit_marker),
      .resync(resync),
      .cfg(cfg.ctl),
      .timing(timing.source),
      .status(status.ctl),
      .rx_flag(rx_flag.sink),
      .cal_flag(cal_flag.sink),
      .jet_flag(jet_flag.sink)
  );

  // Reference model of the timing rules, one step per edge
  typedef struct {
    longint ek;
    int tag;
    int bunch;
    bit [31:0] orbit;
    bit bank;
    bit [15:0] flags;
    bit live;
  } event_t;

  event_t events[$];
  int scan_from = 0;

  int m_bunch;
  bit [31:0] m_orbit;
  bit m_seen;
  bit m_synced;
  bit m_error_run;
  int m_last_bunch_len;
  int m_slot;
  int m_rotation;
  bit m_draining;
  bit m_resync_pending;
  bit m_has_last;
  longint m_last_start;
  int m_tag;
  bit m_live_bank;
  bit m_arm_pending;
  bit last_swap;
  bit last_advance;
  bit [31:0] m_arm_orbit;

  // Expected pulses by edge
  int exp_ev_start[longint];
  bit exp_marker[longint];
  bit exp_marker_err[longint];
  bit exp_slot_drop[longint];
  int exp_frame_start[longint];
  int exp_frame_done[longint];

  // Results
  int errors = 0;
  int checks = 0;
  int n_events = 0;
  int n_frames = 0;
  int n_drops = 0;
  int n_marker_err = 0;
  int n_swaps = 0;
  int n_swap_with_start = 0;
  int n_soft = 0;
  int n_hard = 0;
  int n_posts_same_cycle = 0;
  int n_late_checks = 0;
  longint now = -1;
  bit checking = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("  FAIL edge %0d: %s", now, what);
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint want);
    checks++;
    if (seen != want) fail($sformatf("%s: seen %0d, expected %0d", what, seen, want));
  endtask

  function automatic void model_reset();
    m_bunch = 0;
    m_orbit = 0;
    m_seen = 0;
    m_synced = 0;
    m_error_run = 0;
    m_last_bunch_len = ORBIT_LENGTH_DEFAULT;
    m_slot = 0;
    m_rotation = 0;
    m_draining = 0;
    m_resync_pending = 0;
    m_has_last = 0;
    m_tag = 0;
    for (int i = scan_from; i < events.size(); i++) events[i].live = 0;
  endfunction

  // Forget the pulses due after this edge, the counter pulses only at rst_n
  function automatic void drop_after(input longint limit, input bit all_pulses);
    tb_map#(int, longint)::drop_after(exp_ev_start, limit);
    tb_map#(int, longint)::drop_after(exp_frame_start, limit);
    tb_map#(int, longint)::drop_after(exp_frame_done, limit);
    if (!all_pulses) return;
    tb_map#(bit, longint)::drop_after(exp_marker, limit);
    tb_map#(bit, longint)::drop_after(exp_marker_err, limit);
    tb_map#(bit, longint)::drop_after(exp_slot_drop, limit);
  endfunction

  // Pins driven before this edge, and the captured values the rules act on at it
  bit pin_strobe = 0;
  bit pin_marker = 0;
  bit pin_resync = 0;
  bit in_rst_n;
  bit in_strobe;
  bit in_marker;
  bit in_resync;
  bit in_soft;
  int in_orbit_length;
  int in_slot;

  // Compare the outputs present at this edge
  task automatic check_outputs();
    int e;
    expect_eq("ev_start", timing.ev_start, exp_ev_start.exists(now));
    if (exp_ev_start.exists(now) && timing.ev_start) begin
      e = exp_ev_start[now];
      expect_eq("ev_tag", timing.ev_tag, events[e].tag);
      expect_eq("ev_bank", timing.ev_bank, events[e].bank);
      expect_eq("ev_resync", timing.ev_resync, events[e].flags[FLAG_RESYNC]);
    end
    expect_eq("marker", timing.marker, exp_marker.exists(now));
    expect_eq("marker_err", status.marker_err, exp_marker_err.exists(now));
    expect_eq("slot_drop", status.slot_drop, exp_slot_drop.exists(now));
    expect_eq("frame_start", timing.frame_start, exp_frame_start.exists(now));
    if (exp_frame_start.exists(now) && timing.frame_start) begin
      e = exp_frame_start[now];
      expect_eq("frame_tag", timing.frame_tag, events[e].tag);
      expect_eq("frame_bunch", timing.frame_bunch, events[e].bunch);
      expect_eq("frame_orbit", timing.frame_orbit, events[e].orbit);
      expect_eq("frame_flags", timing.frame_flags, events[e].flags);
    end
    expect_eq("frame_done", cfg.frame_done, exp_frame_done.exists(now));
    expect_eq("frame_sent", status.frame_sent, exp_frame_done.exists(now));
    if (exp_frame_done.exists(now) && cfg.frame_done) begin
      e = exp_frame_done[now];
      expect_eq("frame_done_bank", cfg.frame_done_bank, events[e].bank);
      events[e].live = 0;
      n_frames++;
    end
    expect_eq("bunch", status.bunch, m_bunch);
    expect_eq("orbit", status.orbit, m_orbit);
    expect_eq("synced", status.synced, m_synced);
  endtask

  // Apply the spec's rules to the inputs of this edge
  task automatic model_edge();
    bit advance;
    bit good;
    bit error;
    bit flag_bunch;
    bit match;
    bit swap;
    int p;
    int b;
    event_t ev;

    advance = 0;
    swap = 0;
    if (!in_rst_n) begin
      model_reset();
      drop_after(now, 1);
      if (checking) begin
        expect_eq("orbit_advance one edge later", status.orbit_advance, last_advance);
        expect_eq("swap", cfg.swap, last_swap);
      end
      last_swap = 0;
      last_advance = 0;
      return;
    end

    if (in_strobe) begin
      p = m_bunch;
      good = 0;
      error = 0;
      if (!m_seen) begin
        b = 0;
      end else if (in_marker) begin
        b = 0;
        good = (p == m_last_bunch_len - 1);
        advance = good || (p >= m_last_bunch_len / 2);
        error = m_synced && !good;
      end else if (p == m_last_bunch_len - 1) begin
        b = 0;
        advance = 1;
        error = m_synced;
      end else begin
        b = p + 1;
      end
      if (in_marker) m_synced = 1;
      m_seen = 1;
      flag_bunch = error || (m_error_run && !good);
      m_error_run = flag_bunch;
      m_bunch = b;
      if (advance) m_orbit = m_orbit + 1;
      if (error) begin
        exp_marker_err[now+1] = 1;
        n_marker_err++;
      end
      if (in_marker) exp_marker[now+1] = 1;

      // Swap at the armed orbit
      if (advance && m_arm_pending && m_orbit == m_arm_orbit) begin
        swap = 1;
        m_live_bank = !m_live_bank;
        m_arm_pending = 0;
        n_swaps++;
      end

      // Slot match and drain rule
      match = !in_resync && (m_rotation == m_slot);
      m_rotation = (m_rotation + 1) % N_ROT;
      if (match) begin
        if (m_draining && m_has_last && now < m_last_start + DrainGap) begin
          exp_slot_drop[now+1] = 1;
          n_drops++;
        end else begin
          ev.ek = now;
          ev.tag = m_tag;
          ev.bunch = m_bunch;
          ev.orbit = m_orbit;
          ev.bank = m_live_bank;
          ev.flags = '0;
          ev.flags[FLAG_BUNCH] = flag_bunch;
          ev.flags[FLAG_RESYNC] = m_resync_pending;
          ev.live = !in_soft;
          events.push_back(ev);
          m_tag = (m_tag + 1) % N_TAGS;
          m_has_last = 1;
          m_last_start = now;
          m_draining = 0;
          m_resync_pending = 0;
          if (!in_soft) begin
            exp_ev_start[now+1] = events.size() - 1;
            exp_frame_start[now+StartLag] = events.size() - 1;
            exp_frame_done[now+DoneLag] = events.size() - 1;
            n_events++;
          end
          if (swap) n_swap_with_start++;
        end
      end
    end

    expect_eq("orbit_advance one edge later", status.orbit_advance, last_advance);
    expect_eq("swap one edge later", cfg.swap, last_swap);
    last_swap = swap;
    last_advance = advance;

    if (in_resync) begin
      m_rotation = 0;
      m_slot = in_slot;
      m_last_bunch_len = in_orbit_length;
      m_draining = 1;
      m_resync_pending = 1;
    end

    if (in_soft) begin
      n_soft++;
      drop_after(now, 0);
      for (int i = scan_from; i < events.size(); i++) events[i].live = 0;
    end
  endtask

  // Stimulus generation
  int strobe_phase;
  longint strobe_count;
  longint marker_at[$];
  int gen_length;
  int post_rate;
  int shift_rate;
  int drop_rate;
  int extra_rate;

  // Plan the next nominal marker with an optional shift or drop
  longint nominal_marker;

  function automatic void plan_marker();
    int shift;
    nominal_marker += gen_length;
    if ($urandom_range(99) < drop_rate) return;
    shift = 0;
    if ($urandom_range(99) < shift_rate) begin
      shift = $urandom_range(1, gen_length / 2 + 2);
      if ($urandom_range(1)) shift = -shift;
    end
    marker_at.push_back(nominal_marker + shift);
  endfunction

  function automatic bit marker_now();
    bit hit;
    hit = 0;
    while (marker_at.size() > 0 && marker_at[0] < strobe_count) void'(marker_at.pop_front());
    if (marker_at.size() > 0 && marker_at[0] == strobe_count) begin
      hit = 1;
      void'(marker_at.pop_front());
    end
    if (strobe_count >= nominal_marker) plan_marker();
    if ($urandom_range(999) < extra_rate) hit = 1;
    return hit;
  endfunction

  // Post one random flag of an event on a flag port
  function automatic void post_flag(virtual tcj_flag_if port, input int pick);
    port.valid = 1;
    port.tag   = TAG_W'(events[pick].tag);
    port.flags = 16'(1 << $urandom_range(15));
    events[pick].flags |= port.flags;
  endfunction

  // Drive random flag posts into open records
  task automatic drive_posts();
    int open [$];
    int pick;
    int same;
    rx_flag.valid  = 0;
    cal_flag.valid = 0;
    jet_flag.valid = 0;
    while (scan_from < events.size() && events[scan_from].ek + DoneLag < now) scan_from++;
    for (int i = scan_from; i < events.size(); i++) begin
      if (events[i].live && now >= events[i].ek + 2 && now < events[i].ek + StartLag)
        open.push_back(i);
    end
    if (open.size() == 0 || $urandom_range(99) >= post_rate) return;
    pick = open[$urandom_range(open.size()-1)];
    same = 0;
    if ($urandom_range(1)) begin
      post_flag(rx_flag, pick);
      same++;
    end
    if ($urandom_range(1)) begin
      post_flag(cal_flag, pick);
      same++;
    end
    if ($urandom_range(1)) begin
      pick = open[$urandom_range(open.size()-1)];
      post_flag(jet_flag, pick);
      same++;
    end
    if (same >= 2) n_posts_same_cycle++;
  endtask

  // Requests from the scenario for the next edge
  bit want_resync = 0;
  bit want_soft = 0;
  bit want_rst = 0;

  // Drive, check and model every edge, half a cycle ahead of it
  initial begin
    forever begin
      @(negedge clk);
      now++;
      in_rst_n = !want_rst;
      in_strobe = pin_strobe;
      in_marker = pin_marker;
      in_resync = pin_resync;
      pin_strobe = ((now % 2) == strobe_phase);
      pin_marker = 0;
      if (pin_strobe) begin
        strobe_count++;
        pin_marker = marker_now();
      end
      pin_resync = want_resync;
      in_soft = want_soft;
      want_resync = 0;
      want_soft = 0;
      want_rst = 0;
      in_orbit_length = int'(cfg.orbit_length);
      in_slot = int'(cfg.slot);

      rst_n = in_rst_n;
      bx_strobe = pin_strobe;
      orbit_marker = pin_marker;
      resync = pin_resync;
      cfg.soft_rst = in_soft;
      cfg.live_bank = m_live_bank;
      cfg.arm_pending = m_arm_pending;
      cfg.arm_orbit = m_arm_orbit;
      drive_posts();
      #1;
      if (checking) check_outputs();
      model_edge();

      // Capture the pins for the next edge, cleared by rst_n
      if (!in_rst_n) begin
        pin_strobe = 0;
        pin_marker = 0;
        pin_resync = 0;
      end
      if (!in_rst_n) checking = 1;
    end
  end

  // Scenario helpers, each returning after the edge it asked for
  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic step(input bit resync_now = 0, input bit soft_now = 0, input bit rst_now = 0);
    want_resync = resync_now;
    want_soft = soft_now;
    want_rst = rst_now;
    @(posedge clk);
  endtask

  function automatic bit strobe_next();
    return ((now + 1) % 2) == strobe_phase;
  endfunction

  // Strobe edges until the next nominal marker, counted from the next strobe
  function automatic int strobes_to_marker();
    return int'(nominal_marker - strobe_count);
  endfunction

  task automatic retime(input int length, input int slot_value);
    cfg.orbit_length = BUNCH_W'(length);
    cfg.slot = ROT_BITS'(slot_value);
    step(1);
  endtask

  initial begin
    bit [31:0] orbit_before;
    int skip;

    $display("tcj_ctl_tb: N_ETA %0d, D_MIN %0d, FRAME_L %0d, FRAME_WORDS %0d", N_ETA, D_MIN,
             FRAME_L, FRAME_WORDS);
    void'($urandom(32'd20261220));
    strobe_phase = 1;
    strobe_count = 0;
    gen_length = 40;
    nominal_marker = 60;
    post_rate = 30;
    shift_rate = 0;
    drop_rate = 0;
    extra_rate = 0;
    m_live_bank = 0;
    m_arm_pending = 0;
    m_arm_orbit = 0;
    cfg.orbit_length = BUNCH_W'(ORBIT_LENGTH_DEFAULT);
    cfg.slot = '0;
    cfg.thr = '0;
    model_reset();
    run(1);

    // Reset, then sync on the default orbit length
    $display("phase reset: first marker on the default orbit length");
    repeat (4) step(0, 0, 1);
    run(300);
    expect_eq("synced after first marker", status.synced, 1);

    // Short orbits with good markers
    $display("phase good markers: orbit length 40, slot 5");
    cfg.orbit_length = 40;
    cfg.slot = 5;
    run(37);
    step(1);
    run(4000);

    // Timing registers only take effect at resync
    $display("phase settings: orbit length and slot wait for resync");
    cfg.orbit_length = 44;
    cfg.slot = ROT_BITS'(N_ROT - 1);
    run(1000);
    gen_length = 44;
    step(1);
    run(3000);

    // Late marker: the flywheel wraps first, the orbit advances once
    $display("phase late marker: orbit advances once");
    for (int round = 0; round < 6; round++) begin
      while (strobes_to_marker() != 3 || strobe_next()) run(1);
      skip = 1 + round % 4;
      marker_at.delete();
      marker_at.push_back(nominal_marker + skip);
      orbit_before = m_orbit;
      run(2 * (skip + 6));
      expect_eq("orbit after a late marker", m_orbit - orbit_before, 1);
      expect_eq("dut orbit after a late marker", status.orbit - orbit_before, 1);
      n_late_checks++;
      run(300);
    end

    // Early, missing and extra markers
    $display("phase marker errors: early, late, missing and extra markers");
    shift_rate = 25;
    drop_rate  = 10;
    extra_rate = 3;
    run(30000);
    shift_rate = 0;
    drop_rate  = 0;
    extra_rate = 0;
    run(2000);

    // Resyncs with drain, slot and length changes
    $display("phase resync: drain rule, dropped slots, FLAG_RESYNC");
    for (int round = 0; round < 40; round++) begin
      run($urandom_range(5, 3 * N_ETA));
      cfg.slot = ROT_BITS'($urandom_range(N_ROT - 1));
      if (round % 5 == 0) cfg.orbit_length = BUNCH_W'(gen_length);
      step(1);
      if (round % 7 == 3) begin
        run($urandom_range(1, N_ETA));
        step(1);
      end
    end
    run(2000);

    // Armed swaps, one with the marker and the event start on one edge
    $display("phase swap: banks swap at the armed orbit");
    gen_length = 3 * N_ROT;
    run(4 * 44 + 10);
    cfg.orbit_length = BUNCH_W'(gen_length);
    cfg.slot = ROT_BITS'(N_ROT - 1);
    while (strobe_next() || strobes_to_marker() != gen_length) run(1);
    step(1);
    for (int round = 0; round < 8; round++) begin
      run(2 * gen_length);
      m_arm_pending = 1;
      m_arm_orbit   = m_orbit + 1 + round % 3;
      run(8 * gen_length);
      expect_eq("arm consumed", m_arm_pending, 0);
    end

    // Soft resets in mid-traffic
    $display("phase soft reset: events in flight are dropped");
    post_rate = 60;
    for (int round = 0; round < 12; round++) begin
      run($urandom_range(20, 4 * N_ETA));
      step(0, 1);
    end
    run(3000);

    // Hard reset in mid-traffic, then traffic again
    $display("phase rst_n: reset in mid-traffic");
    for (int round = 0; round < 3; round++) begin
      run($urandom_range(50, 500));
      repeat ($urandom_range(1, 4)) step(0, 0, 1);
      n_hard++;
      run(400);
      cfg.orbit_length = BUNCH_W'(gen_length);
      step(1);
      run(3000);
    end

    // Everything at once
    $display("phase mixed: random markers, resyncs, posts and soft resets");
    shift_rate = 10;
    drop_rate  = 5;
    extra_rate = 1;
    for (int round = 0; round < 60; round++) begin
      run($urandom_range(100, 1500));
      case ($urandom_range(
          3
      ))
        0: step(1);
        1: step(0, 1);
        2: begin
          m_arm_pending = 1;
          m_arm_orbit   = m_orbit + 2;
        end
        default: run(1);
      endcase
    end
    run(DoneLag + 10);

    // Coverage of the cases the run must reach
    $display("summary: %0d events, %0d frames, %0d slot drops, %0d marker errors", n_events,
             n_frames, n_drops, n_marker_err);
    $display("summary: %0d swaps (%0d on an event start), %0d soft resets, %0d resets", n_swaps,
             n_swap_with_start, n_soft, n_hard);
    $display("summary: %0d edges with two or three posts, %0d late-marker checks",
             n_posts_same_cycle, n_late_checks);
    if (n_drops == 0) fail("no slot was dropped");
    if (n_marker_err == 0) fail("no marker error");
    if (n_swap_with_start == 0) fail("no swap on an event start");
    if (n_posts_same_cycle == 0) fail("no simultaneous posts");
    if (n_frames < 100) fail("too few frames");
    if (errors == 0) $display("tcj_ctl_tb: PASS, %0d checks over %0d edges", checks, now);
    else $display("tcj_ctl_tb: FAIL, %0d errors in %0d checks", errors, checks);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
