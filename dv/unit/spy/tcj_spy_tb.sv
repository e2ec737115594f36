// Spy unit testbench

module tcj_spy_tb;
  import tcj_pkg::*;

  localparam int Period = 10;
  localparam int E = 256 / N_ETA;
  localparam int L = FRAME_L;
  localparam int F = FRAME_WORDS;
  localparam int First = 40;

  logic clk = 1'b0;
  always #(Period / 2) clk = !clk;

  logic rst_n;
  logic [OUT_W-1:0] tx_data;
  logic tx_valid;
  logic tx_first;
  logic tx_last;

  tcj_cfg_if cfg ();
  tcj_timing_if timing ();
  tcj_spy_lane_if lane ();
  tcj_spy_bus_if bus ();

  tcj_spy dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .timing(timing.sink),
      .lane(lane.spy),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last),
      .bus(bus.slave)
  );

  // Edge count: after edge t, now is t
  longint now = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) now <= now + 1;

  task automatic fail(input string what);
    errors++;
    $display("FAIL at edge %0d: %s", now, what);
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint want);
    checks++;
    if (seen != want) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, want));
  endtask

  // Event schedule: event k has E_k = base + k * N_ETA until the soft reset
  // edge drops the events in flight
  longint base = -1;
  longint soft_edge = -1;
  bit [FLAG_W-1:0] flag_of[int];

  int gap_k = 1 << 20;
  int gap = 0;

  function automatic longint ek(input int k);
    return base + longint'(k) * N_ETA + ((k >= gap_k) ? gap : 0);
  endfunction

  // Event whose span [ek(k), ek(k+1)) holds x
  function automatic int k_of(input longint x);
    int k;
    k = int'((x - base) / N_ETA);
    if (k < 0) k = 0;
    while (k > 0 && ek(k) > x) k--;
    return k;
  endfunction

  function automatic bit dropped(input int k, input longint edge_t);
    return soft_edge >= 0 && ek(k) <= soft_edge && edge_t > soft_edge;
  endfunction

  function automatic lane_word_t word_of(input int k, input int l, input int j);
    lane_word_t w;
    w = {16'(k), 8'(l), 8'(j), 32'(k * 1315423911 + l * 2654435761 + j * 97)};
    if (masked_of(k)[l]) w = '0;
    return w;
  endfunction

  function automatic logic [N_LANES-1:0] masked_of(input int k);
    return N_LANES'((k * 5 + 1) % 7 == 0 ? (1 << (k % N_LANES)) : 0);
  endfunction

  function automatic logic [N_LANES-1:0] crc_of(input int k);
    return N_LANES'((k % 3 == 0) ? (3 << (k % (N_LANES - 1))) : 0);
  endfunction

  function automatic int bunch_of(input int k);
    return (k * 7 + 3) % 3564;
  endfunction

  function automatic int orbit_of(input int k);
    return 1000 + k / 4;
  endfunction

  function automatic logic [OUT_W-1:0] frame_of(input int k, input int w);
    logic [OUT_W-1:0] d;
    for (int i = 0; i < OUT_W / 32; i++) d[32*i+:32] = 32'(k * 65536 + w * 256 + i);
    if (w == F - 1) begin
      d[2*LANE_W+10+:BUNCH_W] = BUNCH_W'(bunch_of(k));
      d[2*LANE_W+22+:FLAG_W] = flag_of.exists(k) ? flag_of[k] : '0;
      d[3*LANE_W+:ORBIT_W] = ORBIT_W'(orbit_of(k));
    end
    return d;
  endfunction

  // Played words seen by the datapath, by edge
  int play_seen_events;
  longint play_first_ek;

  // Drive the unit's inputs for the coming edge
  always @(negedge clk) begin
    longint t;
    int k;
    t = now + 1;
    timing.ev_start = 1'b0;
    timing.ev_tag = '0;
    timing.ev_bank = 1'b0;
    timing.ev_resync = 1'b0;
    timing.marker = 1'b0;
    timing.frame_start = 1'b0;
    timing.frame_tag = '0;
    timing.frame_bunch = '0;
    timing.frame_orbit = '0;
    timing.frame_flags = '0;
    lane.valid = 1'b0;
    lane.last = 1'b0;
    lane.index = '0;
    lane.word = '0;
    lane.masked = '0;
    lane.crc_error = '0;
    tx_valid = 1'b0;
    tx_first = 1'b0;
    tx_last = 1'b0;
    tx_data = '0;
    if (rst_n && base >= 0 && t > base) begin
      // Event starting now, the event being read and the frame being sent
      k = k_of(t - 1);
      if (t == ek(k) + 1 && !dropped(k, t) && !(soft_edge >= 0 && ek(k) == soft_edge)) begin
        timing.ev_start = 1'b1;
        timing.ev_tag = TAG_W'(k);
        timing.ev_bank = k[1];
      end
      k = k_of(t - 2);
      if (t >= base + 2 && t - ek(k) - 2 < N_ETA && !dropped(k, t) && !(soft_edge >= 0 && ek(k) == soft_edge)) begin
        lane.valid = 1'b1;
        lane.index = ETA_BITS'(t - ek(k) - 2);
        lane.last = (t - ek(k) - 2) == N_ETA - 1;
        for (int l = 0; l < N_LANES; l++) lane.word[l] = word_of(k, l, int'(t - ek(k) - 2));
        lane.masked = masked_of(k);
        if (lane.play) lane.word = lane.play_word;
      end

      // CRC result one edge after the last word, as rx registers it
      k = k_of(t - 3);
      if (t >= base + 3 && (t - ek(k) - 3) == N_ETA - 1 && !dropped(k, t)
          && !(soft_edge >= 0 && ek(k) == soft_edge)) begin
        lane.crc_error = crc_of(k);
      end
      for (int j = 0; j < (L + F) / N_ETA + 3; j++) begin
        k = k_of(t) - j;
        if (k >= 0 && !dropped(k, t) && !(soft_edge >= 0 && ek(k) == soft_edge)) begin
          if (t == ek(k) + L - 1) begin
            timing.frame_start = 1'b1;
            timing.frame_tag = TAG_W'(k);
          end
          if (t >= ek(k) + L && t < ek(k) + L + F) begin
            tx_valid = 1'b1;
            tx_first = t == ek(k) + L;
            tx_last = t == ek(k) + L + F - 1;
            tx_data = frame_of(k, int'(t - ek(k) - L));
          end
        end
      end
    end
  end

  // Soft reset pulse
  always @(negedge clk) cfg.soft_rst = rst_n && soft_edge >= 0 && now + 1 == soft_edge;

  // Bus master: one request, wait for the answer; a is the completing edge
  logic bus_err;
  logic [31:0] bus_rdata;
  longint bus_req;
  longint bus_a;

  // A served SPY_IN or SPY_FRAME read is answered two edges later than other accesses
  function automatic int answer_edges(input bit we, input int addr, input logic err);
    return (!we && !err && (addr >> 12 == 4 || addr >> 12 == 5)) ? 4 : 2;
  endfunction

  task automatic access(input bit we, input int addr, input logic [31:0] wdata,
                        input logic [3:0] strb = 4'hF);
    @(negedge clk);
    bus.req = 1'b1;
    bus.we = we;
    bus.addr = 16'(addr);
    bus.wdata = wdata;
    bus.strb = strb;
    bus_req = now + 1;
    @(negedge clk);
    bus.req = 1'b0;
    while (!bus.ack) begin
      if (bus.rdata != '0) fail($sformatf("read data 0x%0h before the answer to 0x%0h", bus.rdata, addr));
      @(negedge clk);
    end
    bus_a = now + 1;
    bus_err = bus.err;
    bus_rdata = bus.rdata;
    expect_eq("completing edge after the request", bus_a - bus_req, answer_edges(we, addr, bus_err));
  endtask

  task automatic write_ok(input int addr, input logic [31:0] wdata);
    access(1'b1, addr, wdata);
    if (bus_err) fail($sformatf("write of 0x%0h refused", addr));
  endtask

  task automatic write_refused(input int addr, input logic [31:0] wdata,
                               input logic [3:0] strb = 4'hF);
    access(1'b1, addr, wdata, strb);
    checks++;
    if (!bus_err) fail($sformatf("write of 0x%0h accepted, expected PSLVERR", addr));
  endtask

  task automatic read(input int addr, output logic [31:0] value);
    access(1'b0, addr, '0);
    if (bus_err) fail($sformatf("read of 0x%0h refused", addr));
    value = bus_rdata;
  endtask

  task automatic read_refused(input int addr);
    access(1'b0, addr, '0);
    checks++;
    if (!bus_err) fail($sformatf("read of 0x%0h accepted, expected PSLVERR", addr));
  endtask

  task automatic wait_edge(input longint t);
    while (now < t) @(posedge clk);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    base = -1;
    soft_edge = -1;
    flag_of.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Spy registers
  localparam int SpyCtrl = 'h3000;
  localparam int SpyStatus = 'h3004;
  localparam int SpyLane = 'h3008;
  localparam int SpyCond = 'h300C;
  localparam int SpyCondOrbit = 'h3010;
  localparam int SpyFlagMask = 'h3014;
  localparam int PlayCtrl = 'h3018;
  localparam int PlayCfg = 'h301C;

  function automatic int record_addr(input int s, input int w);
    return 'h3100 + 'h10 * s + 4 * w;
  endfunction

  function automatic int in_addr(input int r, input int w);
    return 'h4000 + 8 * r + 4 * w;
  endfunction

  function automatic int frame_addr(input int r, input int v);
    return 'h5000 + 'h20 * r + 4 * v;
  endfunction

  `include "tcj_spy_tb_tests.svh"

  initial begin
    bus.req = 1'b0;
    bus.we = 1'b0;
    bus.addr = '0;
    bus.wdata = '0;
    bus.strb = '0;
    cfg.soft_rst = 1'b0;
    rst_n = 1'b0;
    $display("tcj_spy_tb: N_ETA %0d, %0d lanes, E %0d, L %0d, F %0d", N_ETA, N_LANES, E, L, F);
    run_tests();
    $display("tcj_spy_tb: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tcj_spy_tb: FAIL");
    $display("tcj_spy_tb: PASS");
    $finish;
  end

endmodule
