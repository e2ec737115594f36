// Strip-fed unit harness

  // The including testbench declares rst_n, cfg, strip, gen, MaxEvents and plan()

  // Planned events and resets
  event_t events[MaxEvents];
  int start_cycle[MaxEvents];
  string kind_of[MaxEvents];
  int n_events = 0;
  int soft_reset_cycle[$];
  int hard_reset_from[$];
  int hard_reset_to[$];
  int next_start;
  thr_t [N_BANKS-1:0] thr_now;

  // Hold the configuration, thresholds from thr_now
  assign cfg.live_bank = 1'b0;
  assign cfg.orbit_length = '0;
  assign cfg.slot = '0;
  assign cfg.arm_pending = 1'b0;
  assign cfg.arm_orbit = '0;
  assign cfg.refill_req = 1'b0;
  assign cfg.parity_test = 1'b0;
  assign cfg.thr = thr_now;

  // Run state
  int cycle = 0;
  int last_reset = -1;
  bit in_reset = 1'b1;
  int errors = 0;
  int runs;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("  FAIL cycle %0d: %s", cycle, what);
  endfunction

  // Start the plan with a reset over the first five edges
  function automatic void open_plan();
    rst_n = 1'b0;
    cfg.soft_rst = 1'b0;
    strip.valid = 1'b0;
    hard_reset_from.push_back(0);
    hard_reset_to.push_back(4);
    next_start = 8;
  endfunction

  // Place an event after a gap, back to back with the previous one when the gap is 0
  function automatic void place(input string kind, input int gap, input event_t ev);
    ev.tag = n_events % N_TAGS;
    next_start += gap;
    events[n_events] = ev;
    start_cycle[n_events] = next_start;
    kind_of[n_events] = kind;
    n_events++;
    next_start += N_ETA;
  endfunction

  function automatic int strip_event_at(input int at);
    for (int k = 0; k < n_events; k++) begin
      if (start_cycle[k] > last_reset && at >= start_cycle[k] && at < start_cycle[k] + N_ETA)
        return k;
    end
    return -1;
  endfunction

  // Scenario steps: an event shape and the gap before it, or a reset
  string step_kind[$];
  int step_gap[$];

  function automatic void add_step(input string kind, input int gap);
    step_kind.push_back(kind);
    step_gap.push_back(gap);
  endfunction

  // Turn the steps into events and resets, each hard reset held low for reset_hold + 1 edges
  function automatic void plan_steps(input int reset_hold);
    foreach (step_kind[n]) begin
      if (step_kind[n] == "soft_reset") begin
        soft_reset_cycle.push_back(next_start - step_gap[n]);
      end else if (step_kind[n] == "reset") begin
        hard_reset_from.push_back(next_start - step_gap[n]);
        hard_reset_to.push_back(next_start - step_gap[n] + reset_hold);
      end else begin
        plan(step_kind[n], step_gap[n]);
      end
    end
  endfunction

  // Drive the resets planned for the next edge
  task automatic drive_resets();
    in_reset = 1'b0;
    rst_n <= 1'b1;
    cfg.soft_rst <= 1'b0;
    foreach (soft_reset_cycle[i]) begin
      if (soft_reset_cycle[i] == cycle + 1) begin
        cfg.soft_rst <= 1'b1;
        last_reset = cycle + 1;
      end
    end
    foreach (hard_reset_from[i]) begin
      if (cycle + 1 >= hard_reset_from[i] && cycle + 1 <= hard_reset_to[i]) begin
        rst_n <= 1'b0;
        last_reset = cycle + 1;
      end
      if (cycle >= hard_reset_from[i] && cycle <= hard_reset_to[i]) in_reset = 1'b1;
    end
  endtask

  // Drive the strip of event k for the next edge, or an idle strip with both markers at idle_marker
  task automatic drive_strip(input int k, input logic idle_marker);
    int c;
    strip.valid <= (k >= 0);
    strip.first <= idle_marker;
    strip.last  <= idle_marker;
    strip.tag   <= 'x;
    strip.bank  <= 1'bx;
    strip.eta   <= 'x;
    strip.tower <= 'x;
    if (k >= 0) begin
      c = cycle + 1 - start_cycle[k];
      strip.first <= (c == 0);
      strip.last  <= (c == N_ETA - 1);
      strip.tag   <= TAG_W'(events[k].tag);
      strip.bank  <= events[k].bank[0];
      strip.eta   <= ETA_BITS'(c);
      strip.tower <= gen.towers(events[k], c);
    end
  endtask
