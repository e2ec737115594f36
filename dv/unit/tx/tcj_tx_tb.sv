// Output framer testbench

module tcj_tx_tb;
  import tcj_pkg::*;
  import tb_map_pkg::*;

  localparam int Period = 10;
  localparam int F = FRAME_WORDS;

  // Result edges of the neighbours, relative to E_k
  localparam int MetFeed = SUM_MET_FEED;
  localparam int MhtEntry = JET_LAT + SUM_MHT_FEED;
  localparam int MetPadNeed = MhtEntry - MetFeed - N_ETA + 1;
  localparam int MetEntry = MetFeed + ((MetPadNeed > 0) ? MetPadNeed : 0);
  localparam int T_MET = T_LAST_STRIP + MetEntry + CORDIC_LAT + 1;

  // Latest edges a list may be written, one edge before the frame reads it
  localparam int EgLast = frame_read_edge(0) - 1;
  localparam int TauLast = frame_read_edge(N_EG) - 1;
  localparam int JetLast = frame_read_edge(N_EG + N_TAU) - 1;

  typedef logic [F-1:0][OUT_W-1:0] frame_t;

  typedef enum int {
    RES_EG,
    RES_TAU,
    RES_JET,
    RES_MET,
    RES_MHT,
    N_RES
  } result_e;

  typedef struct {
    int e_ref;
    logic [TAG_W-1:0] tag;
    logic bank;
    string kind;
    slot_t [N_EG-1:0] eg;
    slot_t [N_TAU-1:0] tau;
    slot_t [N_JET-1:0] jet;
    logic [SUM_ET_W-1:0] et_total;
    logic et_sat;
    logic [MISS_W-1:0] met;
    logic [ANGLE_W-1:0] met_phi;
    logic [SUM_HT_W-1:0] ht;
    logic ht_sat;
    logic [MISS_W-1:0] mht;
    logic [ANGLE_W-1:0] mht_phi;
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    flags_t flags;
  } event_t;

  logic clk = 1'b0;
  always #(Period / 2) clk = !clk;

  logic rst_n;
  logic [OUT_W-1:0] tx_data;
  logic tx_valid;
  logic tx_first;
  logic tx_last;

  tcj_cfg_if cfg ();
  tcj_timing_if timing ();
  tcj_list_if #(.N(N_EG)) eg ();
  tcj_list_if #(.N(N_TAU)) tau ();
  tcj_list_if #(.N(N_JET)) jet ();
  tcj_sums_if sums ();

  tcj_tx dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .timing(timing.sink),
      .eg(eg.sink),
      .tau(tau.sink),
      .jet(jet.sink),
      .sums(sums.sink),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last)
  );

  // Random numbers from the test seed
  longint unsigned seed;
  longint unsigned rng_state;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic int below(int n);
    return (n <= 1) ? 0 : int'(rand32() % 32'(n));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Serial CRC-16, polynomial 0x1021, most significant bit first
  function automatic logic [15:0] crc_bits(logic [15:0] crc, logic [63:0] data, int n);
    logic feedback;
    for (int b = n - 1; b >= 0; b--) begin
      feedback = crc[15] ^ data[b];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  // Build the frame of an event as the specification lays it out
  function automatic frame_t frame_of(event_t ev);
    frame_t words;
    logic [N_OBJ-1:0][OBJ_W-1:0] objects;
    logic [OUT_W-1:0] last;
    logic [15:0] crc;
    flags_t flags;

    for (int o = 0; o < N_EG; o++) objects[o] = ev.eg[o].valid ? ev.eg[o].obj : '0;
    for (int o = 0; o < N_TAU; o++) objects[N_EG+o] = ev.tau[o].valid ? ev.tau[o].obj : '0;
    for (int o = 0; o < N_JET; o++) objects[N_EG+N_TAU+o] = ev.jet[o].valid ? ev.jet[o].obj : '0;

    words = '0;
    for (int o = 0; o < N_OBJ; o++) words[o/8][32*(o%8)+:32] = objects[o];

    flags = ev.flags;
    flags[FLAG_ET_SAT] = flags[FLAG_ET_SAT] | ev.et_sat;
    flags[FLAG_HT_SAT] = flags[FLAG_HT_SAT] | ev.ht_sat;

    last = '0;
    last[0+:24] = ev.et_total;
    last[24+:24] = ev.ht;
    last[64+:16] = ev.met;
    last[64+16+:10] = ev.met_phi;
    last[64+26+:16] = ev.mht;
    last[128+:10] = ev.mht_phi;
    last[128+10+:12] = ev.bunch;
    last[128+22+:16] = flags;
    last[192+:32] = ev.orbit;

    for (int lane = 0; lane < OUT_LANES; lane++) begin
      crc = 16'hFFFF;
      for (int w = 0; w < F - 1; w++) crc = crc_bits(crc, words[w][64*lane+:64], 64);
      crc = crc_bits(crc, {16'h0, last[64*lane+:48]}, 48);
      last[64*lane+48+:16] = crc;
    end
    words[F-1] = last;
    return words;
  endfunction

  // Make random list entries, valid ones first in key order
  function automatic slot_t random_slot(int kind, bit full_scale);
    slot_t slot;
    slot.valid = 1'b1;
    slot.obj.et = full_scale ? OBJ_ET_MAX : (chance(20) ? OBJ_ET_W'(below(8)) : OBJ_ET_W'(rand32()));
    slot.obj.eta = OBJ_ETA_W'(full_scale ? N_ETA - 1 : below(N_ETA));
    slot.obj.phi = OBJ_PHI_W'(full_scale ? N_PHI - 1 : below(N_PHI));
    slot.obj.quality = full_scale ? 3'b111 : 3'(rand32());
    if (kind == RES_TAU) slot.obj.quality[1] = 1'b0;
    if (kind == RES_JET) slot.obj.quality[2] = 1'b0;
    return slot;
  endfunction

  function automatic bit key_before(slot_t a, slot_t b);
    int index_a;
    int index_b;
    index_a = int'(a.obj.eta) * N_PHI + int'(a.obj.phi);
    index_b = int'(b.obj.eta) * N_PHI + int'(b.obj.phi);
    if (a.obj.et != b.obj.et) return a.obj.et > b.obj.et;
    return index_a < index_b;
  endfunction

  function automatic void fill_list(ref slot_t entries[$], input int size, input int kind,
                                    input string mode);
    int used;
    slot_t entry;
    bit junk;
    entries.delete();
    case (mode)
      "saturated": used = size;
      "empty": used = 0;
      default: used = chance(15) ? 0 : (chance(25) ? size : below(size + 1));
    endcase
    for (int i = 0; i < used; i++) begin
      entry = random_slot(kind, mode == "saturated");
      entries.push_back(entry);
    end
    for (int i = 1; i < entries.size(); i++) begin
      for (int j = i; j > 0 && key_before(entries[j], entries[j-1]); j--) begin
        entry = entries[j];
        entries[j] = entries[j-1];
        entries[j-1] = entry;
      end
    end

    // Leave stale fields in some empty entries, as a running list can
    junk = mode != "empty" && chance(50);
    for (int i = used; i < size; i++) begin
      entry.valid = 1'b0;
      entry.obj = junk ? obj_t'(rand32()) : '0;
      entries.push_back(entry);
    end
  endfunction

  function automatic flags_t random_flags();
    flags_t flags;
    flags = '0;
    for (int b = 0; b <= FLAG_PLAYBACK; b++) begin
      if (b != FLAG_ET_SAT && b != FLAG_HT_SAT) flags[b] = chance(15);
    end
    return flags;
  endfunction

  function automatic event_t make_event(int e_ref, logic [TAG_W-1:0] tag, string mode);
    event_t ev;
    slot_t entries[$];
    bit full;
    ev.e_ref = e_ref;
    ev.tag = tag;
    ev.bank = rand32() % 2 == 1;
    ev.kind = mode;

    fill_list(entries, N_EG, RES_EG, mode);
    for (int i = 0; i < N_EG; i++) ev.eg[i] = entries[i];
    fill_list(entries, N_TAU, RES_TAU, mode);
    for (int i = 0; i < N_TAU; i++) ev.tau[i] = entries[i];
    fill_list(entries, N_JET, RES_JET, mode);
    for (int i = 0; i < N_JET; i++) ev.jet[i] = entries[i];

    case (mode)
      "saturated", "empty": begin
        full = mode == "saturated";
        ev.et_total = {SUM_ET_W{full}};
        ev.et_sat = full;
        ev.met = {MISS_W{full}};
        ev.met_phi = {ANGLE_W{full}};
        ev.ht = {SUM_HT_W{full}};
        ev.ht_sat = full;
        ev.mht = {MISS_W{full}};
        ev.mht_phi = {ANGLE_W{full}};
        ev.bunch = {BUNCH_W{full}};
        ev.orbit = {ORBIT_W{full}};
        ev.flags = '0;
        for (int b = 0; b <= FLAG_PLAYBACK; b++) begin
          if (b != FLAG_ET_SAT && b != FLAG_HT_SAT) ev.flags[b] = full;
        end
      end
      default: begin
        ev.et_total = SUM_ET_W'(rand32());
        ev.et_sat = chance(20);
        ev.met = MISS_W'(rand32());
        ev.met_phi = ANGLE_W'(rand32());
        ev.ht = SUM_HT_W'(rand32());
        ev.ht_sat = chance(20);
        ev.mht = MISS_W'(rand32());
        ev.mht_phi = ANGLE_W'(rand32());
        ev.bunch = BUNCH_W'(rand32());
        ev.orbit = rand32();
        ev.flags = random_flags();
      end
    endcase
    return ev;
  endfunction

  // Plan of the run, by edge
  event_t events[$];
  int ev_start_at[int];
  int frame_at[int];
  int result_at[N_RES][int];
  int expect_event[int];
  int expect_word[int];
  bit soft_at[int];
  bit reset_at[int];
  string phase_at[int];
  int cursor;
  int last_e_ref;
  int tag_count;
  int plan_end;

  function automatic int result_last(int kind);
    case (kind)
      RES_EG: return EgLast;
      RES_TAU: return TauLast;
      RES_JET: return JetLast;
      RES_MET: return T_MET;
      default: return T_MHT;
    endcase
  endfunction

  function automatic int result_natural(int kind);
    case (kind)
      RES_EG: return T_EG_LIST;
      RES_TAU: return T_TAU_LIST;
      RES_JET: return T_JET_LIST;
      RES_MET: return T_MET;
      default: return T_MHT;
    endcase
  endfunction

  // Schedule one event, its results and its frame
  function automatic void plan_event(int e_ref, string mode, bit random_arrival);
    event_t ev;
    int index;
    int latest;
    int earliest;
    int arrival;
    ev = make_event(e_ref, TAG_W'(tag_count), mode);
    tag_count++;
    index = events.size();
    events.push_back(ev);
    ev_start_at[e_ref+1] = index;
    frame_at[e_ref+FRAME_L-TX_LAT] = index;

    // Place each result on the neighbour's edge, or at random from the end
    // of the previous frame to the latest edge, so tags interleave. A
    // result never comes earlier than both its neighbour's edge and the end
    // of the previous frame, because the holding rings are only as deep as
    // the neighbours' timing needs.
    for (int kind = 0; kind < N_RES; kind++) begin
      latest = result_last(kind);
      earliest = FRAME_L + F - N_ETA;
      if (earliest < T_LAST_STRIP + 1) earliest = T_LAST_STRIP + 1;
      if (earliest > result_natural(kind)) earliest = result_natural(kind);
      arrival = random_arrival ? earliest + below(latest - earliest + 1) : result_natural(kind);
      result_at[kind][e_ref+arrival] = index;
    end

    for (int w = 0; w < F; w++) begin
      expect_event[e_ref+FRAME_L+w] = index;
      expect_word[e_ref+FRAME_L+w] = w;
    end
    last_e_ref = e_ref;
    if (e_ref + FRAME_L + F > plan_end) plan_end = e_ref + FRAME_L + F;
  endfunction

  // Drop everything planned after a reset edge
  function automatic void purge_after(int limit);
    tb_map#(int, int)::drop_after(ev_start_at, limit);
    tb_map#(int, int)::drop_after(frame_at, limit);
    for (int kind = 0; kind < N_RES; kind++) tb_map#(int, int)::drop_after(result_at[kind], limit);
    tb_map#(int, int)::drop_after(expect_event, limit);
    tb_map#(int, int)::drop_after(expect_word, limit);
  endfunction

  function automatic string pick_mode(int saturated_percent, int empty_percent);
    int roll;
    roll = below(100);
    if (roll < saturated_percent) return "saturated";
    if (roll < saturated_percent + empty_percent) return "empty";
    return "random";
  endfunction

  // Back-to-back events at the minimum spacing, or with gaps
  function automatic void plan_run(string name, int count, bit random_arrival, int gap_percent,
                                   int saturated_percent, int empty_percent);
    phase_at[cursor] = name;
    for (int i = 0; i < count; i++) begin
      plan_event(cursor, pick_mode(saturated_percent, empty_percent), random_arrival);
      cursor += N_ETA;
      if (chance(gap_percent)) cursor += 1 + below(2 * N_ETA);
    end
  endfunction

  // Events, then a reset at an edge inside the frame of the last one
  function automatic void plan_reset_round(bit hard, bit anywhere);
    int reset_edge;
    int low_edges;
    int count;
    count = 1 + below(5);
    for (int i = 0; i < count; i++) begin
      plan_event(cursor, pick_mode(10, 10), 1'b1);
      cursor += N_ETA;
    end
    reset_edge = anywhere ? last_e_ref + 1 + below(FRAME_L + F + 4) :
        last_e_ref + FRAME_L + below(F - 1);

    // Start the events that come before the reset edge, to be dropped
    while (cursor <= reset_edge) begin
      plan_event(cursor, "random", 1'b1);
      cursor += N_ETA;
    end
    purge_after(reset_edge);

    if (hard) begin
      low_edges = 1 + below(3);
      for (int t = reset_edge; t < reset_edge + low_edges; t++) reset_at[t] = 1'b1;
      tag_count = 0;
      cursor = reset_edge + low_edges + 1 + below(4);
    end else begin
      soft_at[reset_edge] = 1'b1;
      cursor = last_e_ref;
      while (cursor <= reset_edge) cursor += N_ETA;
    end
    if (reset_edge + 8 > plan_end) plan_end = reset_edge + 8;
  endfunction

  function automatic void plan_all();
    cursor = 6;
    tag_count = 0;
    plan_end = 0;
    for (int t = 0; t < 4; t++) reset_at[t] = 1'b1;
    plan_run("back-to-back on the neighbour edges", 60, 1'b0, 0, 5, 5);
    plan_run("back-to-back with random arrival", 300, 1'b1, 0, 5, 5);
    plan_run("random gaps and arrival", 100, 1'b1, 40, 5, 5);
    plan_run("saturated and empty events", 40, 1'b1, 0, 45, 45);
    phase_at[cursor] = "soft reset inside frames";
    for (int i = 0; i < 16; i++) plan_reset_round(1'b0, 1'b0);
    phase_at[cursor] = "rst_n inside frames";
    for (int i = 0; i < 16; i++) plan_reset_round(1'b1, 1'b0);
    phase_at[cursor] = "resets at any edge of an event";
    for (int i = 0; i < 24; i++) plan_reset_round(chance(50), 1'b1);
    plan_run("back-to-back after the resets", 40, 1'b1, 0, 10, 10);
    if (cursor > plan_end) plan_end = cursor;
    plan_end += 8;
  endfunction

  // Drive one list for an edge, with random fields between its valid edges
`define TCJ_TX_DRIVE_LIST(list, kind, words) \
    list.valid = result_at[kind].exists(t); \
    if (list.valid) begin \
      ev = events[result_at[kind][t]]; \
      list.tag = ev.tag; \
      list.entry = ev.list; \
    end else begin \
      list.tag = TAG_W'(rand32()); \
      list.entry = ($bits(list.entry))'({words{rand32()}}); \
    end

  // Drive the inputs for one edge as the neighbours would
  function automatic void drive(int t);
    event_t ev;
    rst_n = !reset_at.exists(t);
    cfg.soft_rst = soft_at.exists(t);

    // Configuration changes now and then
    if (chance(2)) cfg.live_bank = !cfg.live_bank;
    if (chance(1)) cfg.thr = (N_BANKS * $bits(thr_t))'({8{rand32()}});

    // Event starts and markers
    timing.marker = chance(2);
    timing.ev_start = ev_start_at.exists(t);
    if (timing.ev_start) begin
      ev = events[ev_start_at[t]];
      timing.ev_tag = ev.tag;
      timing.ev_bank = ev.bank;
      timing.ev_resync = ev.flags[FLAG_RESYNC];
    end

    // Frame start, with fields held until the next one
    timing.frame_start = frame_at.exists(t);
    if (timing.frame_start) begin
      ev = events[frame_at[t]];
      timing.frame_tag = ev.tag;
      timing.frame_bunch = ev.bunch;
      timing.frame_orbit = ev.orbit;
      timing.frame_flags = ev.flags;
    end

    // Lists change between their valid edges, as the running lists do
    `TCJ_TX_DRIVE_LIST(eg, RES_EG, 12)
    `TCJ_TX_DRIVE_LIST(tau, RES_TAU, 12)
    `TCJ_TX_DRIVE_LIST(jet, RES_JET, 18)

    // Sums hold between their valid edges
    sums.met_valid = result_at[RES_MET].exists(t);
    if (sums.met_valid) begin
      ev = events[result_at[RES_MET][t]];
      sums.met_tag = ev.tag;
      sums.et_total = ev.et_total;
      sums.et_sat = ev.et_sat;
      sums.met = ev.met;
      sums.met_phi = ev.met_phi;
    end
    sums.mht_valid = result_at[RES_MHT].exists(t);
    if (sums.mht_valid) begin
      ev = events[result_at[RES_MHT][t]];
      sums.mht_tag = ev.tag;
      sums.ht = ev.ht;
      sums.ht_sat = ev.ht_sat;
      sums.mht = ev.mht;
      sums.mht_phi = ev.mht_phi;
    end
  endfunction

`undef TCJ_TX_DRIVE_LIST

  // Compare the outputs at one edge with the plan
  int frames_checked;
  int words_checked;
  int failures;

  function automatic void report(int t, int index, int word, string lane, logic [63:0] expected,
                                 logic [63:0] seen);
    string event_name;
    event_name = (index < 0) ? "none (idle)" :
        $sformatf("%0d (tag %0d, %s)", index, events[index].tag, events[index].kind);
    $display("tcj_tx_tb: FAIL seed %0d edge %0d event %s lane %s word %0d expected %h seen %h",
             seed, t, event_name, lane, word, expected, seen);
    failures++;
  endfunction

  function automatic void check(int t);
    logic [OUT_W-1:0] data;
    logic [2:0] control;
    logic [2:0] seen_control;
    int index;
    int word;
    frame_t frame;
    index = -1;
    word = -1;
    data = '0;
    control = 3'b000;
    if (expect_event.exists(t)) begin
      index = expect_event[t];
      word = expect_word[t];
      frame = frame_of(events[index]);
      data = frame[word];
      control = {1'b1, word == 0, word == F - 1};
    end
    seen_control = {tx_valid, tx_first, tx_last};
    if (seen_control !== control) begin
      report(t, index, word, "valid/first/last", 64'(control), 64'(seen_control));
      return;
    end
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      if (tx_data[64*lane+:64] !== data[64*lane+:64]) begin
        report(t, index, word, $sformatf("%0d", lane), data[64*lane+:64], tx_data[64*lane+:64]);
        return;
      end
    end
    if (index >= 0) begin
      words_checked++;
      if (word == F - 1) frames_checked++;
    end
  endfunction

  // Check the CRC routine on the usual test string
  function automatic bit crc_self_test();
    logic [71:0] text;
    logic [15:0] crc;
    text = "123456789";
    crc  = crc_bits(16'hFFFF, text[71:8], 64);
    crc  = crc_bits(crc, {56'h0, text[7:0]}, 8);
    return crc == 16'h29B1;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 64'h9E3779B97F4A7C15 + 64'd1;
    $display("tcj_tx_tb: seed %0d, N_ETA %0d, N_PHI %0d, JET_WIN %0d, N_JET %0d, F %0d, L %0d",
             seed, N_ETA, N_PHI, JET_WIN, N_JET, F, FRAME_L);
    $display("tcj_tx_tb: result edges after E_k: e/g %0d..%0d, tau %0d..%0d, jets %0d..%0d, MET %0d, MHT %0d",
             T_EG_LIST, EgLast, T_TAU_LIST, TauLast, T_JET_LIST, JetLast, T_MET, T_MHT);
    if (!crc_self_test()) begin
      $display("tcj_tx_tb: FAIL the CRC routine misses its check value 0x29B1");
      $fatal(1);
    end

    cfg.thr = '0;
    cfg.live_bank = 1'b0;
    timing.frame_tag = '0;
    timing.frame_bunch = '0;
    timing.frame_orbit = '0;
    timing.frame_flags = '0;
    timing.ev_tag = '0;
    timing.ev_bank = 1'b0;
    timing.ev_resync = 1'b0;
    sums.met_tag = '0;
    sums.et_total = '0;
    sums.et_sat = 1'b0;
    sums.met = '0;
    sums.met_phi = '0;
    sums.mht_tag = '0;
    sums.ht = '0;
    sums.ht_sat = 1'b0;
    sums.mht = '0;
    sums.mht_phi = '0;

    plan_all();
    $display("tcj_tx_tb: %0d events planned over %0d edges", events.size(), plan_end);

    // Drive each edge, then check the outputs that the edge leaves
    for (int t = 0; t <= plan_end; t++) begin
      if (phase_at.exists(t)) begin
        $display("tcj_tx_tb: edge %0d, %0d frames checked, phase %s", t, frames_checked,
                 phase_at[t]);
      end
      drive(t);
      @(posedge clk);
      #1;
      check(t + 1);
      if (failures > 0) break;
    end

    if (failures == 0 && frames_checked > 0) begin
      $display("tcj_tx_tb: PASS seed %0d, %0d frames and %0d words checked", seed, frames_checked,
               words_checked);
      $finish;
    end else begin
      $display("tcj_tx_tb: FAIL seed %0d after %0d frames", seed, frames_checked);
      $fatal(1);
    end
  end

endmodule
