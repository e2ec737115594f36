// Reorderer testbench

module tb_perm;
  import tcj_pkg::*;

  `include "perm_maps.svh"

  localparam int Towers = N_ETA * N_PHI;
  localparam int TowerValues = 1 << $bits(raw_tower_t);
  localparam int RandomMaps = (N_ETA == 16 && N_PHI == 32) ? MAP_COUNT_16_32 :
      (N_ETA == 32 && N_PHI == 32) ? MAP_COUNT_32_32 : 0;
  localparam int Maps = 1 + RandomMaps;
  localparam int HistoryDepth = 256;
  localparam int EventSlots = 16;
  localparam int IdleSlot = EventSlots - 1;
  localparam int Seed = 20261;

  typedef struct packed {
    logic accepted;
    logic first;
    logic last;
    logic [ETA_BITS-1:0] index;
    logic [TAG_W-1:0] tag;
    logic bank;
    logic [3:0] slot;
  } record_t;

  // Map n of this build, map 0 being the default one
  function automatic link_map_t test_map(input int n);
    logic [127:0] entry;
    link_map_t map;
    if (n == 0) return default_link_map();
    entry = (N_ETA == 16) ? MAP_TABLE_16_32[n-1] : MAP_TABLE_32_32[n-1];
    for (int p = 0; p < IDX_BITS; p++) map[p] = entry[8*p+:8];
    return map;
  endfunction

  // Tower index carried at an arrival position
  function automatic int tower_index(input link_map_t map, input int position);
    int index;
    index = 0;
    for (int p = 0; p < IDX_BITS; p++) begin
      if (position[p]) index |= 1 << int'(map[p]);
    end
    return index;
  endfunction

  // Largest lead of an arrival over its processing cycle
  function automatic int largest_lead(input link_map_t map);
    int lead;
    int index;
    lead = 0;
    for (int position = 0; position < Towers; position++) begin
      index = tower_index(map, position);
      if ((position >> PHI_BITS) - (index >> PHI_BITS) > lead) begin
        lead = (position >> PHI_BITS) - (index >> PHI_BITS);
      end
    end
    return lead;
  endfunction

  function automatic int largest_delay();
    int delay;
    delay = 0;
    for (int n = 0; n < Maps; n++) begin
      if (largest_lead(test_map(n)) > delay) delay = largest_lead(test_map(n));
    end
    return delay;
  endfunction

  localparam int MaxDelay = largest_delay();

  logic clk;
  logic rst_n;
  logic drive_valid;
  logic drive_first;
  logic drive_last;
  logic [ETA_BITS-1:0] drive_index;
  logic [TAG_W-1:0] drive_tag;
  logic drive_bank;
  logic [3:0] drive_slot;
  raw_tower_t event_data[EventSlots][Towers];
  int value_index[EventSlots][TowerValues];

  logic model_open;
  logic in_reset;
  record_t current;
  record_t history[HistoryDepth];
  int edge_count;
  int last_reset_edge;

  int checked[Maps];
  int errors[Maps];
  int measured[Maps];
  int events_out[Maps];
  int map_delay[Maps];
  int first_in_edge[Maps];
  int seen_count[Maps];
  bit seen[Maps][Towers];
  int map_count;
  int eta_count;
  link_map_t maps[Maps];
  int index_table[Maps][N_ETA][N_PHI];
  logic [N_PHI*$bits(raw_tower_t)-1:0] arrival_word[Maps];
  int phi_count;

  logic out_valid[Maps];
  logic out_first[Maps];
  logic out_last[Maps];
  logic [ETA_BITS-1:0] out_eta[Maps];
  logic [TAG_W-1:0] out_tag[Maps];
  logic out_bank[Maps];
  logic [N_PHI*$bits(raw_tower_t)-1:0] out_word[Maps];

  tcj_cfg_if cfg ();

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  assign cfg.thr = '0;
  assign cfg.live_bank = 1'b0;
  assign cfg.orbit_length = '0;
  assign cfg.slot = '0;
  assign cfg.arm_pending = 1'b0;
  assign cfg.arm_orbit = '0;
  assign cfg.refill_req = 1'b0;

  // Model what the reorderer takes at this edge
  assign in_reset = !rst_n || cfg.soft_rst;

  always_comb begin
    current.accepted = !in_reset && drive_valid && (drive_first || model_open);
    current.first = drive_first;
    current.last = drive_last;
    current.index = drive_index;
    current.tag = drive_tag;
    current.bank = drive_bank;
    current.slot = drive_slot;
  end

  always @(posedge clk) begin
    history[edge_count%HistoryDepth] <= current;
    edge_count <= edge_count + 1;
    if (in_reset) begin
      last_reset_edge <= edge_count;
      model_open <= 1'b0;
    end else if (current.accepted) begin
      model_open <= !drive_last;
    end
  end

  // One reorderer per map, each fed the same events
  for (genvar n = 0; n < Maps; n++) begin : g_map
    localparam link_map_t Map = test_map(n);

    tcj_arrival_if arrival ();
    tcj_raw_strip_if strip ();

    assign arrival.valid = drive_valid;
    assign arrival.first = drive_first;
    assign arrival.last  = drive_last;
    assign arrival.index = drive_index;
    assign arrival.tag   = drive_tag;
    assign arrival.bank  = drive_bank;

    assign arrival.tower = arrival_word[n];

    tcj_perm #(
        .LINK_MAP(Map)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg.unit),
        .arrival(arrival.sink),
        .strip(strip.source)
    );

    assign out_valid[n] = strip.valid;
    assign out_first[n] = strip.first;
    assign out_last[n]  = strip.last;
    assign out_eta[n]   = strip.eta;
    assign out_tag[n]   = strip.tag;
    assign out_bank[n]  = strip.bank;
    assign out_word[n]  = strip.tower;
  end

  // Compare every reorderer with the item taken D_MIN edges earlier
  always @(posedge clk) begin
    for (int n = 0; n < map_count; n++) begin
      record_t item;
      bit expect_valid;
      raw_tower_t expected;
      raw_tower_t tower;
      int delay;
      int index;
      bit wrong;

      delay = map_delay[n];
      if (delay == 0) item = current;
      else item = history[(edge_count-delay+HistoryDepth)%HistoryDepth];
      // A reset clears the strips in flight at its first edge, so the strip
      // of its first cycle still leaves
      expect_valid = edge_count >= delay && item.accepted &&
          (delay == 0 || last_reset_edge < edge_count - delay);

      if (current.accepted && current.first && first_in_edge[n] < 0) first_in_edge[n] = edge_count;

      wrong = 1'b0;
      if (edge_count > 0 && out_valid[n] !== expect_valid) begin
        wrong = 1'b1;
        if (errors[n] < 5) begin
          $display("ERROR map %0d edge %0d: strip valid %b, expected %b", n, edge_count,
                   out_valid[n], expect_valid);
        end
      end else if (expect_valid) begin
        checked[n]++;
        if (out_first[n] && measured[n] < 0) measured[n] = edge_count - first_in_edge[n];
        if (out_eta[n] !== item.index || out_first[n] !== (item.index == '0) ||
            out_last[n] !== (item.index == ETA_BITS'(N_ETA - 1)) || out_tag[n] !== item.tag ||
            out_bank[n] !== item.bank) begin
          wrong = 1'b1;
          if (errors[n] < 5) begin
            $display(
                "ERROR map %0d edge %0d: strip eta %0d first %b last %b tag %0d, expected eta %0d tag %0d",
                n, edge_count, out_eta[n], out_first[n], out_last[n], out_tag[n], item.index,
                item.tag);
          end
        end

        // Every tower value of an event is distinct, so count each once
        if (out_first[n]) begin
          for (int i = 0; i < Towers; i++) seen[n][i] = 1'b0;
          seen_count[n] = 0;
        end
        for (int phi = 0; phi < phi_count; phi++) begin
          expected = event_data[item.slot][int'(item.index)*N_PHI+phi];
          tower = out_word[n][phi*$bits(raw_tower_t)+:$bits(raw_tower_t)];
          if (tower !== expected) begin
            wrong = 1'b1;
            if (errors[n] < 5) begin
              $display("ERROR map %0d edge %0d: eta %0d phi %0d tower %h, expected %h", n,
                       edge_count, item.index, phi, tower, expected);
            end
          end
          index = value_index[item.slot][int'(tower)];
          if (index >= 0) begin
            if (seen[n][index]) begin
              wrong = 1'b1;
              $display("ERROR map %0d edge %0d: tower %0d left twice", n, edge_count, index);
            end
            seen[n][index] = 1'b1;
            seen_count[n]++;
          end
        end
        if (out_last[n]) begin
          events_out[n]++;
          if (seen_count[n] != Towers) begin
            wrong = 1'b1;
            $display("ERROR map %0d edge %0d: %0d of %0d towers left in the event", n, edge_count,
                     seen_count[n], Towers);
          end
        end
      end
      if (wrong) errors[n]++;
    end
  end

  // Stimulus steps
  typedef enum int {
    StepIdle,
    StepEvents,
    StepCutSoft,
    StepCutHard,
    StepSoftReset,
    StepHardReset,
    StepReport
  } step_kind_t;

  typedef struct {
    step_kind_t kind;
    int count;
    string note;
  } step_t;

  step_t steps[28];
  int event_count;
  int sure_events;
  int possible_events;
  int since_event_end;

  // A reset within D_MIN edges of an event's last item can cut its last strips
  task automatic note_reset();
    if (since_event_end <= MaxDelay) sure_events--;
    since_event_end = MaxDelay + 1;
  endtask

  // Drive one item, placing each tower where each map sends it
  task automatic present(input logic valid, input logic first, input logic last, input int index,
                         input int tag, input logic bank, input int slot);
    logic [N_PHI*$bits(raw_tower_t)-1:0] word;
    drive_valid <= valid;
    drive_first <= first;
    drive_last  <= last;
    drive_index <= ETA_BITS'(index);
    drive_tag   <= TAG_W'(tag);
    drive_bank  <= bank;
    drive_slot  <= 4'(slot);
    for (int n = 0; n < map_count; n++) begin
      for (int position = 0; position < phi_count; position++) begin
        word[position*$bits(raw_tower_t)+:$bits(raw_tower_t)] =
            event_data[slot][index_table[n][index][position]];
      end
      arrival_word[n] <= word;
    end
  endtask

  task automatic idle(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      present(1'b0, 1'($urandom_range(1)), 1'($urandom_range(1)), $urandom_range(N_ETA - 1),
              $urandom, 1'($urandom_range(1)), IdleSlot);
      @(posedge clk);
      since_event_end++;
    end
  endtask

  // Fill a slot with distinct random tower values
  task automatic fill_slot(input int slot);
    int values[TowerValues];
    int pick;
    int swap;
    for (int v = 0; v < TowerValues; v++) begin
      values[v] = v;
      value_index[slot][v] = -1;
    end
    for (int v = 0; v < Towers; v++) begin
      pick = v + $urandom_range(TowerValues - 1 - v);
      swap = values[v];
      values[v] = values[pick];
      values[pick] = swap;
      event_data[slot][v] = raw_tower_t'(values[v]);
      value_index[slot][values[v]] = v;
    end
  endtask

  // Drive one event, with a reset at item cut if cut is in range
  task automatic drive_event(input int cut = -1, input bit hard = 1'b0);
    int slot;
    slot = event_count % (EventSlots - 1);
    fill_slot(slot);
    for (int index = 0; index < N_ETA; index++) begin
      present(1'b1, index == 0, index == N_ETA - 1, index, event_count, 1'(event_count / 3), slot);
      if (index == cut) begin
        if (hard) rst_n <= 1'b0;
        else cfg.soft_rst <= 1'b1;
        note_reset();
      end else begin
        rst_n <= 1'b1;
        cfg.soft_rst <= 1'b0;
      end
      @(posedge clk);
      since_event_end++;
    end
    rst_n <= 1'b1;
    cfg.soft_rst <= 1'b0;
    if (cut < 0 || cut >= N_ETA) begin
      sure_events++;
      possible_events++;
      since_event_end = 0;
    end
    event_count++;
  endtask

  task automatic report(input string phase);
    int total;
    total = 0;
    for (int n = 0; n < map_count; n++) total += errors[n];
    $display("tb_perm %0dx%0d: %-40s edge %6d, %0d errors so far", N_ETA, N_PHI, phase, edge_count,
             total);
  endtask

  initial begin
    int total_errors;
    int total_checked;
    int serial_parallel;
    int serial_serial;
    tcj_perm_pkg::plan_t plan;

    // Loop bounds kept in variables stop Verilator from unrolling the checks
    // once per map, which would make the build far slower.
    void'($urandom(Seed));
    map_count = Maps;
    phi_count = N_PHI;
    eta_count = N_ETA;
    for (int n = 0; n < map_count; n++) maps[n] = test_map(n);
    for (int n = 0; n < map_count; n++) begin
      checked[n] = 0;
      errors[n] = 0;
      measured[n] = -1;
      events_out[n] = 0;
      first_in_edge[n] = -1;
      seen_count[n] = 0;
      map_delay[n] = largest_lead(maps[n]);
      for (int cycle = 0; cycle < eta_count; cycle++) begin
        for (int position = 0; position < phi_count; position++) begin
          index_table[n][cycle][position] = tower_index(maps[n], (cycle << PHI_BITS) | position);
        end
      end
    end
    edge_count = 0;
    last_reset_edge = 0;
    event_count = 0;
    sure_events = 0;
    possible_events = 0;
    since_event_end = MaxDelay + 1;
    fill_slot(IdleSlot);

    // A soft reset first cuts an event whose tail keeps coming, then lands
    // right after an event. The drain gap is the shortest a resync allows,
    // and the last events start in the first cycle after each reset.
    steps = '{
        '{StepIdle, 5, ""},
        '{StepReport, 0, "reset done"},
        '{StepEvents, 4, ""},
        '{StepReport, 0, "four events back to back"},
        '{StepIdle, 2 * N_ETA, ""},
        '{StepEvents, 3, ""},
        '{StepReport, 0, "gap of two events, three events"},
        '{StepCutSoft, N_ETA / 2 + 1, ""},
        '{StepEvents, 2, ""},
        '{StepReport, 0, "soft reset mid-event, two events"},
        '{StepSoftReset, 0, ""},
        '{StepIdle, 3, ""},
        '{StepEvents, 2, ""},
        '{StepReport, 0, "soft reset, two events out of phase"},
        '{StepIdle, MaxDelay, ""},
        '{StepEvents, 3, ""},
        '{StepReport, 0, "drain gap, three events"},
        '{StepCutHard, 3, ""},
        '{StepIdle, N_ETA / 2 + 5, ""},
        '{StepEvents, 2, ""},
        '{StepReport, 0, "reset mid-event, two events"},
        '{StepSoftReset, 0, ""},
        '{StepEvents, 1, ""},
        '{StepHardReset, 0, ""},
        '{StepEvents, 2, ""},
        '{StepReport, 0, "events right after each reset"},
        '{StepIdle, 2 * N_ETA + MaxDelay + 2, ""},
        '{StepReport, 0, "flushed"}
    };
    $display("tb_perm %0dx%0d: %0d maps, largest D_MIN %0d", N_ETA, N_PHI, Maps, MaxDelay);

    // Reset
    rst_n <= 1'b0;
    cfg.soft_rst <= 1'b0;
    idle(3);
    rst_n <= 1'b1;

    // Run the steps in order
    for (int step = 0; step < $size(steps); step++) begin
      case (steps[step].kind)
        StepIdle: idle(steps[step].count);
        StepEvents: for (int e = 0; e < steps[step].count; e++) drive_event(-1, 1'b0);
        StepCutSoft: drive_event(steps[step].count, 1'b0);
        StepCutHard: drive_event(steps[step].count, 1'b1);
        StepSoftReset: begin
          cfg.soft_rst <= 1'b1;
          note_reset();
          idle(1);
          cfg.soft_rst <= 1'b0;
        end
        StepHardReset: begin
          rst_n <= 1'b0;
          note_reset();
          idle(1);
          rst_n <= 1'b1;
        end
        default: report(steps[step].note);
      endcase
    end

    // Summary
    total_errors  = 0;
    total_checked = 0;
    for (int n = 0; n < map_count; n++) begin
      plan = tcj_perm_pkg::decompose(maps[n]);
      serial_parallel = 0;
      serial_serial = 0;
      for (int s = 0; s < int'(plan.count); s++) begin
        if (plan.exchange[s].serial_serial) serial_serial++;
        else serial_parallel++;
      end
      if (map_delay[n] != d_min(maps[n])) begin
        errors[n]++;
        $display("ERROR map %0d: largest lead %0d, package D_MIN %0d", n, map_delay[n], d_min(
                 maps[n]));
      end
      if (measured[n] != map_delay[n]) begin
        errors[n]++;
        $display("ERROR map %0d: measured delay %0d, D_MIN %0d", n, measured[n], map_delay[n]);
      end
      if (events_out[n] < sure_events || events_out[n] > possible_events ||
          checked[n] < sure_events * N_ETA) begin
        errors[n]++;
        $display("ERROR map %0d: %0d events and %0d strips out, expected %0d to %0d events", n,
                 events_out[n], checked[n], sure_events, possible_events);
      end
      $display(
          "tb_perm %0dx%0d map %2d: D_MIN %2d measured %2d, %0d serial-parallel %0d serial-serial, %0d strips, %0d errors",
          N_ETA, N_PHI, n, map_delay[n], measured[n], serial_parallel, serial_serial, checked[n],
          errors[n]);
      total_errors += errors[n];
      total_checked += checked[n];
    end

    if (total_errors == 0) begin
      $display("PASS tb_perm %0dx%0d: %0d maps, %0d events, %0d strips checked", N_ETA, N_PHI,
               Maps, possible_events, total_checked);
      $finish;
    end else begin
      $display("FAIL tb_perm %0dx%0d: %0d errors", N_ETA, N_PHI, total_errors);
      $fatal(1);
    end
  end

endmodule
