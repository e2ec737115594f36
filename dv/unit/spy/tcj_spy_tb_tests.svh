// Spy unit tests, included in the testbench module

  // Capture model: the events started at or after the arm edge, up to the freeze edge
  longint arm_a;
  longint freeze_edge;
  bit frame_only;

  // Rows written through SPY_IN, and which events played
  lane_word_t rows[N_LANES][256];
  bit played[int];

  function automatic bit started(input int k);
    return k >= 0 && !(soft_edge >= 0 && (ek(k) == soft_edge || ek(k) + 1 == soft_edge));
  endfunction

  function automatic bit allocated(input int k);
    return started(k) && ek(k) >= arm_a - 1 && ek(k) + 1 <= freeze_edge;
  endfunction

  function automatic int first_allocated();
    int k;
    k = 0;
    while (!allocated(k) && k < 4096) k++;
    return k;
  endfunction

  function automatic int slot_of(input int k);
    int s;
    s = 0;
    for (int j = first_allocated(); j < k; j++) if (allocated(j)) s++;
    return s % E;
  endfunction

  function automatic bit completed(input int k);
    longint t;
    t = ek(k) + L + F - 1;
    return allocated(k) && !dropped(k, t) && t + 1 <= freeze_edge;
  endfunction

  function automatic bit expected_valid(input int k);
    if (!completed(k)) return 1'b0;
    for (int j = k + 1; allocated(j) || ek(j) + 1 <= freeze_edge; j++) begin
      if (allocated(j) && slot_of(j) == slot_of(k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int last_completed();
    int last;
    last = -1;
    if (freeze_edge > now) return -1;
    for (int k = first_allocated(); ek(k) + 1 <= freeze_edge; k++) if (completed(k)) last = k;
    return last;
  endfunction

  // Read every slot back and compare it with the capture model
  function automatic bit was_played(input int k);
    return played.exists(k) && played[k];
  endfunction

  task automatic check_held(input int k_selected, input int want_held);
    logic [31:0] value;
    int k_of_slot[int];
    int held;
    held = 0;
    if (freeze_edge > now) begin
      fail("the buffers did not freeze");
      return;
    end
    for (int k = first_allocated(); ek(k) + 1 <= freeze_edge; k++) begin
      if (expected_valid(k)) begin
        k_of_slot[slot_of(k)] = k;
        held++;
      end
    end
    if (want_held >= 0) expect_eq("events held", held, want_held);
    read(SpyStatus, value);
    expect_eq("SPY_STATUS after the freeze", value,
              (frame_only ? 32'h10 : 32'h0) | ((k_selected < 0) ? 32'h2 : (32'h6
                  | (slot_of(k_selected) * N_ETA) << 8 | slot_of(k_selected) << 16)));
    for (int s = 0; s < E; s++) begin
      read(record_addr(s, 0), value);
      expect_eq($sformatf("slot %0d VALID", s), value[16], k_of_slot.exists(s));
      if (k_of_slot.exists(s)) begin
        int k;
        k = k_of_slot[s];
        expect_eq("record bunch, tag and bank", value,
                  (1 << 16) | ((k >> 1) & 1) << 15 | (k % 8) << 12 | bunch_of(k));
        read(record_addr(s, 1), value);
        expect_eq("record orbit", value, orbit_of(k));
        read(record_addr(s, 2), value);
        expect_eq("record lane mask", value, was_played(k) ? 0 : masked_of(k));
        read(record_addr(s, 3), value);
        expect_eq("record CRC bits", value, was_played(k) ? 0 : crc_of(k));
        for (int l = 0; l < N_LANES; l += (l == 0) ? N_LANES - 1 : 1) begin
          write_ok(SpyLane, l);
          for (int j = 0; j < N_ETA; j++) begin
            lane_word_t w;
            w = frame_only ? rows[l][s*N_ETA+j] : word_of(k, l, j);
            read(in_addr(s * N_ETA + j, 0), value);
            expect_eq($sformatf("event %0d lane %0d word %0d low", k, l, j), value, w[31:0]);
            read(in_addr(s * N_ETA + j, 1), value);
            expect_eq($sformatf("event %0d lane %0d word %0d high", k, l, j), value, w[63:32]);
          end
        end
        for (int w = 0; w < F; w++) begin
          logic [OUT_W-1:0] d;
          d = frame_of(k, w);
          for (int v = 0; v < OUT_W / 32; v++) begin
            read(frame_addr(8 * s + w, v), value);
            expect_eq($sformatf("event %0d frame word %0d.%0d", k, w, v), value, d[32*v+:32]);
          end
        end
      end
    end
  endtask

  // Freeze edge from the interrupt pulse, high in the cycle after it
  always @(negedge clk) begin
    if (rst_n && bus.frozen_event) freeze_edge = now;
  end

  task automatic arm_capture(input int lead);
    write_ok(SpyCtrl, 1);
    arm_a = bus_a;
    frame_only = 1'b0;
    played.delete();
    freeze_edge = 64'h7fffffffffffffff;
    base = arm_a - 1 + lead;
  endtask

  // Arm the frame spy alone, keeping the event schedule if one runs
  task automatic arm_frame_capture(input int lead);
    write_ok(SpyCtrl, 4);
    arm_a = bus_a;
    frame_only = 1'b1;
    freeze_edge = 64'h7fffffffffffffff;
    if (base < 0) base = arm_a - 1 + lead;
  endtask

  task automatic test_registers();
    logic [31:0] value;
    $display("test registers: reset values, fields and refusals");
    restart();
    read(SpyStatus, value);
    expect_eq("SPY_STATUS reset", value, 0);
    read(PlayCfg, value);
    expect_eq("PLAY_CFG reset", value, 32'h0001_0100);
    read(SpyCtrl, value);
    expect_eq("SPY_CTRL reads 0", value, 0);
    write_ok(SpyLane, N_LANES - 1);
    read(SpyLane, value);
    expect_eq("SPY_LANE", value, N_LANES - 1);
    write_refused(SpyLane, N_LANES);
    write_ok(SpyCond, 32'hFFFF_FFFF);
    read(SpyCond, value);
    expect_eq("SPY_COND fields", value, 32'h0003_0FFF);
    write_ok(SpyFlagMask, 32'hFFFF_FFFF);
    read(SpyFlagMask, value);
    expect_eq("SPY_FLAG_MASK fields", value, 32'h0000_FFFF);
    access(1'b1, SpyCondOrbit, 32'h1234_5678, 4'b0101);
    read(SpyCondOrbit, value);
    expect_eq("SPY_COND_ORBIT byte strobes", value, 32'h0034_0078);
    write_refused(PlayCfg, 32'h0001_0000);
    write_refused(PlayCfg, 32'h0001_0000 | (E + 1) << 8);
    write_ok(PlayCfg, 32'h0003_0000 | E << 8 | 7);
    read(PlayCfg, value);
    expect_eq("PLAY_CFG", value, 32'h0003_0000 | E << 8 | 7);
    write_refused(SpyStatus, 0);
    write_refused(record_addr(0, 0), 0);
    read_refused(record_addr(E, 0));
    read_refused('h3020);
    read_refused('h3002);
    read_refused('h6000);
    read_refused('h4800);
    read_refused(frame_addr(F, 0));
    read_refused(frame_addr(8 * E, 0));
    write_refused(SpyCtrl, 2);
    write_refused(SpyCtrl, 3);
    write_refused(PlayCtrl, 3);
    write_ok(SpyCtrl, 0);
    write_ok(PlayCtrl, 2);
    write_ok(SpyLane, 1);
    write_ok(in_addr(5, 0), 32'hCAFE_0001);
    write_ok(in_addr(5, 1), 32'hCAFE_0002);
    write_refused(in_addr(5, 1), 32'h0, 4'h3);
    read(in_addr(5, 1), value);
    expect_eq("SPY_IN word 1", value, 32'hCAFE_0002);
    read(in_addr(5, 0), value);
    expect_eq("SPY_IN word 0", value, 32'hCAFE_0001);
    write_ok(frame_addr(8 + F - 1, 7), 32'hF00D_0007);
    write_ok(frame_addr(8 + F - 1, 0), 32'hF00D_0000);
    read(frame_addr(8 + F - 1, 7), value);
    expect_eq("SPY_FRAME word 7", value, 32'hF00D_0007);
    read(frame_addr(8 + F - 1, 0), value);
    expect_eq("SPY_FRAME word 0", value, 32'hF00D_0000);
    read(record_addr(0, 0), value);
    expect_eq("record invalid after rst_n", value[16], 0);
  endtask

  task automatic test_software_freeze();
    logic [31:0] value;
    $display("test software_freeze: capture, refusals while armed, freeze at once");
    restart();
    write_ok(SpyFlagMask, 0);
    arm_capture(3);
    read(SpyStatus, value);
    expect_eq("SPY_STATUS armed", value, 1);
    write_refused(SpyCtrl, 1);
    write_refused(PlayCtrl, 1);
    read_refused(in_addr(0, 0));
    read_refused(frame_addr(0, 0));
    read_refused(record_addr(0, 0));
    wait_edge(base + 13 * N_ETA + 7);
    write_ok(SpyCtrl, 2);
    @(negedge clk);
    expect_eq("software freeze edge", freeze_edge, bus_a - 1);
    check_held(last_completed(), -1);
  endtask

  task automatic test_flag_freeze(input int kf, input int late_bit);
    $display("test flag_freeze: event %0d selected by flag bit %0d set at frame time", kf, late_bit);
    restart();
    write_ok(SpyFlagMask, 1 << late_bit);
    arm_capture(5);
    flag_of[kf - 1] = FLAG_W'(1 << (late_bit + 1));
    flag_of[kf] = FLAG_W'(1 << late_bit);
    flag_of[kf + 1] = FLAG_W'(1 << late_bit);
    wait_edge(ek(kf) + L + F + 3);
    expect_eq("flag freeze edge", freeze_edge, ek(kf) + L + F);
    check_held(kf, (kf + 1 < E - (L + F - 1) / N_ETA) ? kf + 1 : E - (L + F - 1) / N_ETA);
  endtask

  // Request a window read in the cycle that ends at the flag freeze edge, when
  // the capture and the frame store still use the RAM ports
  task automatic test_read_at_freeze(input int kind);
    logic [OUT_W-1:0] d;
    lane_word_t w;
    longint target;
    int kf;
    kf = 12;
    case (kind)
      0: $display("test read_at_freeze: read of the frame row stored at the freeze edge");
      1: $display("test read_at_freeze: read of another frame row at the freeze edge");
      default: $display("test read_at_freeze: read of an input row at the freeze edge");
    endcase
    restart();
    write_ok(SpyFlagMask, 1 << 2);
    arm_capture(5);
    flag_of[kf] = FLAG_W'(1 << 2);
    target = ek(kf) + L + F;
    do @(negedge clk); while (now + 2 < target);
    case (kind)
      0: begin
        access(1'b0, frame_addr(8 * slot_of(kf) + F - 1, 1), '0);
        d = frame_of(kf, F - 1);
        expect_eq("frame word stored at the freeze edge", bus_rdata, d[63:32]);
      end
      1: begin
        access(1'b0, frame_addr(8 * slot_of(kf), 0), '0);
        d = frame_of(kf, 0);
        expect_eq("frame word 0 read at the freeze edge", bus_rdata, d[31:0]);
      end
      default: begin
        access(1'b0, in_addr(slot_of(kf) * N_ETA + 3, 1), '0);
        w = word_of(kf, 0, 3);
        expect_eq("input word read at the freeze edge", bus_rdata, w[63:32]);
      end
    endcase
    expect_eq("read requested at the freeze edge", bus_req, target);
    expect_eq("read served", bus_err, 0);
    expect_eq("flag freeze edge", freeze_edge, target);
    check_held(kf, (kf + 1 < E - (L + F - 1) / N_ETA) ? kf + 1 : E - (L + F - 1) / N_ETA);
  endtask

  task automatic test_bunch_freeze(input int kb);
    $display("test bunch_freeze: bunch %0d with orbit", bunch_of(kb));
    restart();
    write_ok(SpyCond, (3 << 16) | bunch_of(kb - 2));
    write_ok(SpyCondOrbit, orbit_of(kb - 2) + 1);
    arm_capture(2);
    wait_edge(ek(kb - 2) + L + F + 2);
    write_ok(SpyCond, (3 << 16) | bunch_of(kb));
    write_ok(SpyCondOrbit, orbit_of(kb));
    wait_edge(ek(kb) + L + F + 3);
    expect_eq("bunch freeze edge", freeze_edge, ek(kb) + L + F);
    check_held(kb, -1);
  endtask

  task automatic test_soft_reset_capture(input int offset);
    $display("test soft_reset_capture: soft reset %0d edges after E_k, dropped events stay invalid",
             offset);
    restart();
    write_ok(SpyFlagMask, 1 << 6);
    arm_capture(4);
    soft_edge = ek(6) + offset;
    flag_of[9] = FLAG_W'(1 << 6);
    wait_edge(ek(9) + L + F + 3);
    expect_eq("freeze after the soft reset", freeze_edge, ek(9) + L + F);
    check_held(9, -1);
  endtask

  // Playback monitor: played flag per event, checked word by word against the rows written
  int play_order[int];
  int played_count;
  int play_first_row;
  int play_events;
  longint done_edge;

  always @(negedge clk) begin
    if (rst_n && bus.play_done_event) done_edge = now;
  end

  // Each played word is given one cycle before the cycle that delivers it
  lane_word_t [N_LANES-1:0] given_word;

  always @(posedge clk) begin
    longint t;
    int k;
    int j;
    t = now + 1;
    if (rst_n && lane.valid && base >= 0) begin
      k = k_of(t - 2);
      j = int'(t - ek(k) - 2);
      if (j >= N_ETA) begin
      end else if (j == 0) begin
        played[k] = lane.play;
        if (lane.play) begin
          play_order[k] = played_count;
          played_count++;
        end
      end else if (played.exists(k) && played[k] != lane.play) begin
        fail($sformatf("play changed inside event %0d", k));
      end
      if (lane.play && play_order.exists(k)) begin
        int row;
        row = (play_first_row + (play_order[k] % play_events) * N_ETA + j) % 256;
        for (int l = 0; l < N_LANES; l++) begin
          checks++;
          if (given_word[l] !== rows[l][row]) begin
            fail($sformatf("event %0d lane %0d word %0d: played 0x%0h, row %0d holds 0x%0h",
                           k, l, j, given_word[l], row, rows[l][row]));
          end
        end
      end
    end
    given_word = lane.play_word;
  end

  task automatic load_rows();
    for (int l = 0; l < N_LANES; l++) begin
      write_ok(SpyLane, l);
      for (int r = 0; r < 256; r++) begin
        rows[l][r] = {16'hB000 + 16'(l), 16'(r), 32'(l * 7919 + r * 104729)};
        write_ok(in_addr(r, 0), rows[l][r][31:0]);
        write_ok(in_addr(r, 1), rows[l][r][63:32]);
      end
    end
  endtask

  task automatic start_play(input int first_row, input int events, input int passes);
    play_first_row = first_row;
    play_events = events;
    played.delete();
    play_order.delete();
    played_count = 0;
    done_edge = -1;
    write_ok(PlayCfg, passes << 16 | events << 8 | first_row);
    write_ok(PlayCtrl, 1);
  endtask

  task automatic check_played(input int k_from, input int k_to, input int k_first,
                              input int count);
    for (int k = k_from; k <= k_to; k++) begin
      bit want;
      want = k >= k_first && k < k_first + count;
      checks++;
      if (!played.exists(k)) fail($sformatf("event %0d not seen", k));
      else if (played[k] != want) fail($sformatf("event %0d played %0d, expected %0d", k, played[k], want));
    end
  endtask

  task automatic test_playback(input int lead);
    int k_first;
    logic [31:0] value;
    $display("test playback: 2 events, 2 passes from row 250, START %0d edges before an event", lead);
    restart();
    load_rows();
    base = -1;
    start_play(250, 2, 2);
    base = bus_a + lead;
    read(SpyStatus, value);
    expect_eq("SPY_STATUS playing", value, 8);
    read_refused(in_addr(0, 0));
    write_refused(SpyCtrl, 1);
    write_refused(PlayCtrl, 1);
    write_refused(PlayCfg, 32'h0001_0100);
    read(frame_addr(0, 0), value);
    k_first = (lead >= 0) ? 0 : 1;
    wait_edge(ek(k_first + 6));
    check_played(0, k_first + 5, k_first, 4);
    expect_eq("playback end edge", done_edge, ek(k_first + 3) + N_ETA + 1);
    read(SpyStatus, value);
    expect_eq("SPY_STATUS after playback", value, 0);
  endtask

  task automatic test_stop(input int stop_lead);
    int k_stop;
    longint end_want;
    $display("test stop: endless playback stopped %0d edges into an event", stop_lead);
    restart();
    load_rows();
    start_play(3, E, 0);
    base = bus_a + 4;
    wait_edge(ek(3) + stop_lead - 3);
    write_ok(PlayCtrl, 2);
    k_stop = 0;
    while (ek(k_stop) < bus_a) k_stop++;
    end_want = ek(k_stop - 1) + N_ETA + 1;
    if (end_want < bus_a) end_want = bus_a;
    wait_edge(ek(k_stop + 3));
    check_played(0, k_stop + 2, 0, k_stop);
    expect_eq("stop end edge", done_edge, end_want);
  endtask

  task automatic test_soft_reset_play();
    $display("test soft_reset_play: a soft reset ends playback and the next event is live");
    restart();
    load_rows();
    start_play(0, 1, 0);
    base = bus_a + 2;
    soft_edge = ek(2) + 9;
    wait_edge(ek(6));
    check_played(0, 1, 0, 2);
    check_played(3, 5, 0, 0);
    expect_eq("soft reset end edge", done_edge, soft_edge);
  endtask

  // Frame-only arming
  task automatic expect_status(input string what, input logic [4:0] want);
    logic [31:0] value;
    read(SpyStatus, value);
    expect_eq(what, value[4:0], want);
  endtask

  // Wait for PLAY_DONE, failing after the longest playback of these tests
  task automatic wait_play_end();
    longint limit;
    limit = now + 40 * N_ETA;
    while (done_edge < 0 && now < limit) @(posedge clk);
    if (done_edge < 0) fail("playback did not end");
    @(negedge clk);
  endtask

  task automatic test_arm_frame_registers();
    logic [31:0] value;
    $display("test arm_frame_registers: ARM_FRAME refusals, START while frame-armed, FRAME_ONLY");
    restart();
    write_refused(SpyCtrl, 5);
    write_refused(SpyCtrl, 6);
    write_refused(SpyCtrl, 7);
    expect_status("SPY_STATUS after refused arms", 5'h00);
    write_ok(SpyCtrl, 4);
    expect_status("SPY_STATUS frame-armed", 5'h11);
    write_refused(SpyCtrl, 4);
    write_refused(SpyCtrl, 1);
    read_refused(record_addr(0, 0));
    read_refused(frame_addr(0, 0));
    read_refused(in_addr(0, 0));

    // Start and freeze while the frame spy alone is armed
    done_edge = -1;
    write_ok(PlayCtrl, 1);
    expect_status("SPY_STATUS frame-armed and playing", 5'h19);
    write_refused(PlayCtrl, 1);
    write_refused(SpyCtrl, 1);
    write_refused(SpyCtrl, 4);
    write_ok(SpyCtrl, 2);
    expect_status("SPY_STATUS frozen while playing", 5'h1A);
    write_refused(SpyCtrl, 1);
    read_refused(in_addr(0, 0));
    read(frame_addr(0, 0), value);
    read(record_addr(0, 0), value);
    expect_eq("record invalid after the freeze", value[16], 0);
    write_ok(SpyCtrl, 4);
    expect_status("SPY_STATUS frame-armed again while playing", 5'h19);
    write_ok(SpyCtrl, 2);
    write_ok(PlayCtrl, 2);
    wait_play_end();
    expect_status("SPY_STATUS frozen after STOP", 5'h12);

    // ARM clears FRAME_ONLY and refuses START again
    write_ok(SpyCtrl, 1);
    expect_status("SPY_STATUS armed by ARM", 5'h01);
    write_refused(SpyCtrl, 4);
    write_refused(PlayCtrl, 1);
    write_ok(SpyCtrl, 2);
    expect_status("SPY_STATUS frozen after ARM", 5'h02);
    write_ok(SpyCtrl, 4);
    write_ok(SpyCtrl, 2);
    expect_status("SPY_STATUS frozen after ARM_FRAME", 5'h12);
  endtask

  task automatic test_frame_only_play();
    int k_first;
    logic [31:0] value;
    $display("test frame_only_play: START while frame-armed, played and live frames captured");
    restart();
    load_rows();
    write_ok(SpyFlagMask, 0);
    arm_frame_capture(6);
    start_play(40, 3, 2);
    k_first = 0;
    while (ek(k_first) < bus_a) k_first++;
    expect_status("SPY_STATUS frame-armed and playing", 5'h19);
    write_refused(SpyCtrl, 4);
    write_refused(PlayCtrl, 1);
    wait_play_end();
    expect_eq("playback end edge", done_edge, ek(k_first + 5) + N_ETA + 1);
    read(SpyStatus, value);
    expect_eq("ARMED and FRAME_ONLY after playback", value[4:0] & 5'h1B, 5'h11);

    // Capture goes on with live events
    wait_edge(ek(k_first + 7) + L + F + 2);
    write_ok(SpyCtrl, 2);
    @(negedge clk);
    check_played(0, k_first + 7, k_first, 6);
    check_held(last_completed(), -1);
  endtask

  task automatic test_frame_only_freeze_in_play();
    logic [31:0] value;
    $display("test frame_only_freeze_in_play: ARM_FRAME while playing, flag freeze on a played frame");
    restart();
    load_rows();
    write_ok(SpyFlagMask, 1 << 5);
    start_play(100, 2, 8);
    base = bus_a + 2;
    wait_edge(ek(1) + 3);
    arm_frame_capture(0);
    expect_status("SPY_STATUS frame-armed while playing", 5'h19);
    flag_of[3] = FLAG_W'(1 << 5);
    flag_of[4] = FLAG_W'(1 << 5);
    wait_edge(ek(3) + L + F + 3);
    expect_eq("flag freeze edge", freeze_edge, ek(3) + L + F);
    read(SpyStatus, value);
    expect_eq("SPY_STATUS frozen while playing", value[4:0], 5'h1E);
    read(record_addr(slot_of(3), 3), value);
    expect_eq("played record CRC bits while playing", value, 0);
    read_refused(in_addr(0, 0));
    write_refused(SpyCtrl, 1);
    wait_play_end();
    expect_eq("playback end edge after the freeze", done_edge, ek(15) + N_ETA + 1);
    wait_edge(ek(18));
    check_played(0, 17, 0, 16);
    check_held(3, -1);
  endtask

  task automatic test_frame_only_soft_reset();
    logic [31:0] value;
    $display("test frame_only_soft_reset: soft reset in playback under a frame-only capture");
    restart();
    load_rows();
    write_ok(SpyFlagMask, 1 << 4);
    arm_frame_capture(6);
    start_play(7, 1, 0);
    soft_edge = ek(3) + 5;
    flag_of[7] = FLAG_W'(1 << 4);
    wait_edge(soft_edge + 3);
    expect_eq("soft reset end edge", done_edge, soft_edge);
    read(SpyStatus, value);
    expect_eq("ARMED and FRAME_ONLY after the soft reset", value[4:0] & 5'h1B, 5'h11);
    wait_edge(ek(7) + L + F + 3);
    expect_eq("freeze after the soft reset", freeze_edge, ek(7) + L + F);
    check_played(0, 2, 1, 2);
    check_played(4, 7, 1, 0);
    check_held(7, -1);
  endtask

  task automatic test_frame_only_hard_reset();
    logic [31:0] value;
    $display("test frame_only_hard_reset: rst_n in playback under a frame-only capture");
    restart();
    load_rows();
    arm_frame_capture(6);
    start_play(7, 1, 0);
    wait_edge(ek(2) + 9);
    restart();
    expect_status("SPY_STATUS at the first access after rst_n", 5'h00);
    for (int s = 0; s < E; s++) begin
      read(record_addr(s, 0), value);
      expect_eq($sformatf("slot %0d VALID after rst_n", s), value[16], 0);
    end
    expect_eq("no PLAY_DONE from rst_n", done_edge, -1);
    write_ok(PlayCtrl, 1);
    write_ok(PlayCtrl, 2);
    wait_play_end();
    write_ok(SpyCtrl, 1);
    expect_status("SPY_STATUS armed by ARM after rst_n", 5'h01);
  endtask

  task automatic test_rearm_mid_frame(input int shift);
    logic [31:0] value;
    $display("test rearm_mid_frame: FREEZE and ARM_FRAME inside a captured frame, shifted %0d edges",
             shift);
    restart();
    flag_of[3] = FLAG_W'(1 << 2);
    write_ok(SpyFlagMask, 1 << 2);
    arm_capture(3);
    wait_edge(ek(3) + L - 2 + shift);
    write_ok(SpyCtrl, 2);
    arm_frame_capture(0);
    repeat (2) @(negedge clk);
    read(SpyStatus, value);
    expect_eq("SPY_STATUS after a re-arm inside a frame", value, 32'h11);
  endtask

  // Change the voted SPY_LANE without a write by forcing two copies across one edge
  task automatic upset_lane(input int bit_index);
    logic [LANE_BITS-1:0] flipped;
    flipped = dut.lane_select ^ LANE_BITS'(1 << bit_index);
    force dut.u_lane_select.g_copy[0].u_copy.q = flipped;
    force dut.u_lane_select.g_copy[2].u_copy.q = flipped;
    @(posedge clk);
    #1;
    release dut.u_lane_select.g_copy[0].u_copy.q;
    release dut.u_lane_select.g_copy[2].u_copy.q;
  endtask

  // Window access with SPY_LANE upset in the cycle that ends offset edges from its acting edge
  task automatic access_upset(input bit we, input int addr, input logic [31:0] wdata,
                              input int offset, input int bit_index, input int want_edges);
    @(negedge clk);
    if (offset == -2) fork upset_lane(bit_index); join_none
    @(negedge clk);
    if (offset == -1) fork upset_lane(bit_index); join_none
    bus.req = 1'b1;
    bus.we = we;
    bus.addr = 16'(addr);
    bus.wdata = wdata;
    bus.strb = 4'hF;
    bus_req = now + 1;
    @(negedge clk);
    if (offset == 0) fork upset_lane(bit_index); join_none
    bus.req = 1'b0;
    @(negedge clk);
    if (offset == 1) fork upset_lane(bit_index); join_none
    while (!bus.ack) @(negedge clk);
    bus_a = now + 1;
    bus_err = bus.err;
    bus_rdata = bus.rdata;
    expect_eq($sformatf("completing edge with the upset at offset %0d", offset), bus_a - bus_req,
              want_edges + answer_edges(we, addr, bus_err) - 2);
    if (bus_err) fail($sformatf("access to 0x%0h refused under the SPY_LANE upset", addr));
    @(negedge clk);
  endtask

  // Write and read one row of two lanes while SPY_LANE moves between them
  task automatic test_lane_upset();
    logic [31:0] value;
    int from_lane;
    int to_lane;
    int bit_index;
    int lane;
    int wait_edges;
    $display("test lane upset: SPY_IN writes and reads around a two-copy SPY_LANE upset");
    restart();
    for (int offset = -2; offset <= 1; offset++) begin
      for (int we = 0; we < 2; we++) begin
        bit_index = (offset + 2) % LANE_BITS;
        from_lane = (3 * offset + 8 + we) % N_LANES;
        to_lane = from_lane ^ (1 << bit_index);
        lane = offset <= 0 ? to_lane : from_lane;
        wait_edges = (offset == -1 || offset == 0) ? 4 : 2;

        // Load the row of both lanes
        write_ok(SpyLane, to_lane);
        write_ok(in_addr(9, 1), 32'h7000_0000 | to_lane);
        write_ok(SpyLane, from_lane);
        write_ok(in_addr(9, 1), 32'h7000_0000 | from_lane);

        // Access the row while the copies move
        access_upset(we[0], in_addr(9, 1), 32'h5A00_0000 | offset & 'hFF, offset, bit_index, wait_edges);
        if (!we[0]) expect_eq($sformatf("read at offset %0d from lane %0d", offset, lane), bus_rdata,
                              32'h7000_0000 | lane);
        read(SpyLane, value);
        expect_eq("SPY_LANE takes the upset", value, to_lane);

        // Check that a write reached the voted lane alone
        if (we[0]) begin
          read(in_addr(9, 1), value);
          expect_eq($sformatf("lane %0d after the write at offset %0d", to_lane, offset), value,
                    to_lane == lane ? 32'h5A00_0000 | offset & 'hFF : 32'h7000_0000 | to_lane);
          write_ok(SpyLane, from_lane);
          read(in_addr(9, 1), value);
          expect_eq($sformatf("lane %0d after the write at offset %0d", from_lane, offset), value,
                    from_lane == lane ? 32'h5A00_0000 | offset & 'hFF : 32'h7000_0000 | from_lane);
        end
      end
    end
  endtask

  // Window write with rst_n low at the edges t + first_low to t + first_low + low_edges - 1,
  // where t is the edge at which the spy unit acts on the write (its request
  // is registered at edge t - 1). The answer is sampled at every edge from
  // t - 1 to t + 9. The transfer is abandoned: the master stops waiting, as
  // the csr does when rst_n clears it.
  task automatic write_reset(input int addr, input logic [31:0] wdata, input int first_low,
                             input int low_edges, output longint t, output int ack_count,
                             output longint ack_edge, output int err_count);
    ack_count = 0;
    ack_edge = -1;
    err_count = 0;
    @(negedge clk);
    t = now + 2;

    // Sample the answer of edge t - 1 and present the request for it
    if (bus.ack) ack_count++;
    if (bus.err) err_count++;
    bus.req = 1'b1;
    bus.we = 1'b1;
    bus.addr = 16'(addr);
    bus.wdata = wdata;
    bus.strb = 4'hF;
    rst_n = !(first_low <= -1 && -1 < first_low + low_edges);

    // Sample the answer of each later edge e and drive rst_n for it
    for (longint e = t; e <= t + 9; e++) begin
      @(negedge clk);
      bus.req = 1'b0;
      if (bus.ack) begin
        ack_count++;
        ack_edge = e;
      end
      if (bus.err) err_count++;
      rst_n = !(e >= t + first_low && e < t + first_low + low_edges);
    end
  endtask

  function automatic string edge_name(input int offset);
    if (offset == 0) return "edge t";
    return $sformatf("edge t %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  // rst_n low at each edge of a SPY_IN and a SPY_FRAME window write. A write is
  // dropped when the spy unit would act on it at an edge that samples rst_n
  // low (or its request is registered at one), and written when it has acted
  // on it at an edge that samples rst_n high, whatever rst_n does afterwards.
  task automatic test_window_write_reset();
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] other;
    int ack_count;
    int err_count;
    longint ack_edge;
    longint t;
    bit written;
    int lane;
    int row;
    int frow;
    int n;
    $display("test window_write_reset: rst_n low at each edge of a SPY_IN and a SPY_FRAME write");
    n = 0;
    for (int frame = 0; frame < 2; frame++) begin
      for (int first_low = -1; first_low <= 3; first_low++) begin
        for (int low_edges = 1; low_edges <= 3; low_edges += 2) begin
          n++;
          lane = (n % (N_LANES - 1)) + 1;
          row = 16 + n;
          frow = 8 * (n % E) + (n % F);
          old_value = 32'hA000_0000 | n << 8;
          new_value = 32'h5000_0000 | n << 8 | (first_low & 'hF) << 4 | low_edges;
          other = 32'hC000_0000 | n << 8;
          written = first_low >= 1;
          restart();

          // Load the row and its neighbouring word, and the same row of lane 0
          if (frame == 0) begin
            write_ok(SpyLane, 0);
            write_ok(in_addr(row, 1), other ^ 32'h1);
            write_ok(SpyLane, lane);
            write_ok(in_addr(row, 0), other);
            write_ok(in_addr(row, 1), old_value);
          end else begin
            write_ok(frame_addr(frow, 4), other);
            write_ok(frame_addr(frow, 5), old_value);
          end

          // Write it with rst_n low around its acting edge t
          write_reset(frame == 0 ? in_addr(row, 1) : frame_addr(frow, 5), new_value, first_low,
                      low_edges, t, ack_count, ack_edge, err_count);
          expect_eq($sformatf("%s write, rst_n low from %s: edges with err", frame ? "SPY_FRAME" : "SPY_IN",
                              edge_name(first_low)), err_count, 0);
          if (written) begin
            expect_eq($sformatf("%s write, rst_n low from %s: answers", frame ? "SPY_FRAME" : "SPY_IN",
                                edge_name(first_low)), ack_count, 1);
            expect_eq($sformatf("%s write, rst_n low from %s: answer sampled at t + 1",
                                frame ? "SPY_FRAME" : "SPY_IN", edge_name(first_low)), ack_edge - t, 1);
          end else begin
            expect_eq($sformatf("%s write, rst_n low from %s: no answer", frame ? "SPY_FRAME" : "SPY_IN",
                                edge_name(first_low)), ack_count, 0);
          end

          // Read the row back
          if (frame == 0) begin
            write_ok(SpyLane, lane);
            read(in_addr(row, 1), value);
            expect_eq($sformatf("SPY_IN row %0d lane %0d, rst_n low from %s for %0d edges", row,
                                lane, edge_name(first_low), low_edges), value, written ? new_value : old_value);
            read(in_addr(row, 0), value);
            expect_eq($sformatf("SPY_IN row %0d lane %0d other half", row, lane), value, other);
            write_ok(SpyLane, 0);
            read(in_addr(row, 1), value);
            expect_eq($sformatf("SPY_IN row %0d lane 0 untouched", row), value, other ^ 32'h1);
          end else begin
            read(frame_addr(frow, 5), value);
            expect_eq($sformatf("SPY_FRAME row %0d, rst_n low from %s for %0d edges", frow,
                                edge_name(first_low), low_edges), value, written ? new_value : old_value);
            read(frame_addr(frow, 4), value);
            expect_eq($sformatf("SPY_FRAME row %0d other word", frow), value, other);
          end
        end
      end
    end
  endtask

  // Play across a gap in the event schedule
  task automatic test_play_gap(input int at_k, input int g);
    $display("play_gap: gap of %0d edges before event %0d, 3 events, 2 passes", g, at_k);
    restart();
    load_rows();
    base = -1;
    gap_k = 1 << 20;
    gap = 0;
    start_play(255, 3, 2);
    gap_k = at_k;
    gap = g;
    base = bus_a + 1;
    wait_edge(ek(9));
    check_played(0, 8, 0, 6);
    expect_eq("gap playback end edge", done_edge, ek(5) + N_ETA + 1);
    gap_k = 1 << 20;
    gap = 0;
  endtask

  // Reset at each edge of the read ahead, then play again
  task automatic test_soft_reset_ahead(input int offset);
    $display("soft_reset_ahead: soft reset at ek(2) + %0d, then START again", offset);
    restart();
    load_rows();
    base = -1;
    start_play(17, 2, 0);
    base = bus_a + 1;
    soft_edge = ek(2) + offset;
    wait_edge(ek(4));
    expect_eq("soft reset end edge", done_edge, soft_edge);
    // Play again from another row on the running schedule
    start_play(200, 2, 1);
    begin
      int k0;
      k0 = 0;
      while (ek(k0) < bus_a) k0++;
      wait_edge(ek(k0 + 4));
      check_played(k0, k0 + 3, k0, 2);
      expect_eq("second playback end edge", done_edge, ek(k0 + 1) + N_ETA + 1);
    end
    soft_edge = -1;
  endtask

  task automatic test_rst_ahead(input int offset);
    $display("rst_ahead: rst_n at ek(2) + %0d in playback, then START again", offset);
    restart();
    load_rows();
    base = -1;
    start_play(17, 2, 0);
    base = bus_a + 1;
    wait_edge(ek(2) + offset - 1);
    restart();
    base = -1;
    start_play(200, 3, 1);
    base = bus_a;
    wait_edge(ek(5));
    check_played(0, 4, 0, 3);
    expect_eq("playback end edge after rst_n", done_edge, ek(2) + N_ETA + 1);
  endtask

  task automatic run_tests();
    for (int o = N_ETA - 5; o <= N_ETA + 3; o++) test_rst_ahead(o);
    for (int g = 1; g <= 4; g++) test_play_gap(1, g);
    test_play_gap(2, 7);
    test_play_gap(3, 1);
    for (int o = N_ETA - 5; o <= N_ETA + 3; o++) test_soft_reset_ahead(o);
    for (int o = 0; o <= 3; o++) test_soft_reset_ahead(o);
    test_registers();
    test_software_freeze();
    test_flag_freeze(12, 2);
    test_flag_freeze(4, 3);
    test_bunch_freeze(10);
    for (int kind = 0; kind < 3; kind++) test_read_at_freeze(kind);
    test_soft_reset_capture(11);
    test_soft_reset_capture(1);
    test_soft_reset_capture(0);
    test_playback(0);
    test_playback(1);
    test_playback(-1);
    test_stop(0);
    test_stop(5);
    test_stop(N_ETA);
    test_stop(N_ETA + 1);
    test_soft_reset_play();
    test_arm_frame_registers();
    test_frame_only_play();
    test_frame_only_freeze_in_play();
    test_frame_only_soft_reset();
    test_frame_only_hard_reset();
    for (int shift = 0; shift < F; shift++) test_rearm_mid_frame(shift);
    test_lane_upset();
    test_window_write_reset();
  endtask
