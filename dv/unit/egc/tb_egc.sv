// e/gamma and tau clusterer testbench

module tb_egc
  import tcj_pkg::*;
  import egc_model_pkg::*;
(
    input logic clk
);

  localparam int MaxEvents = 160;

  logic rst_n;

  tcj_cfg_if cfg ();
  tcj_cal_strip_if strip ();
  tcj_cand_if #(.N_SLOT(N_EG_SLOTS)) eg ();
  tcj_cand_if #(.N_SLOT(N_TAU_SLOTS)) tau ();

  tcj_egc dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .strip(strip.sink),
      .eg   (eg.source),
      .tau  (tau.source)
  );

  egc_gen gen = new;

`include "tb_strip_plan.svh"

  function automatic void plan(input string kind, input int gap);
    event_t ev;
    int bank;
    bank = gen.below(2);
    gen.fill(kind, thr_now[bank], ev);
    ev.bank = bank;
    place(kind, gap, ev);
  endfunction

  // Expected centres, due at the strip edge plus the latency, each with the
  // plateaus that close there
  typedef struct {
    int index;
    int centre;
    int due;
    cand_t seeds[$];
  } pending_t;

  pending_t queue[$];
  int centres_checked = 0;
  int eg_seen = 0;
  int tau_seen = 0;
  int iso_seen = 0;
  int plateau_seen[int];
  int plateau_expected[int];

  // Plateau shapes checked
  int wide_seen = 0;
  int tall_seen = 0;
  int split_seen = 0;
  int wrap_seen = 0;
  int ring_seen = 0;
  int first_seen = 0;
  int last_seen = 0;
  int busiest = 0;

  function automatic void expect_event(input int k);
    pending_t entry;
    cand_t found[$];
    egc_ref::plateaus(events[k], thr_now[events[k].bank], found);
    for (int c = 0; c < N_ETA; c++) begin
      entry.index = k;
      entry.centre = c;
      entry.due = start_cycle[k] + c + EGC_LAT;
      entry.seeds.delete();
      foreach (found[n]) if (found[n].centre == c) entry.seeds.push_back(found[n]);
      queue.push_back(entry);
    end
  endfunction

  function automatic string describe(input slot_t s);
    return $sformatf("v%0d et %0d eta %0d phi %0d q%b", s.valid, s.obj.et, s.obj.eta, s.obj.phi,
                     s.obj.quality);
  endfunction

  // Compare the slots of one centre with its plateaus as a set, matched by seed tower
  function automatic void check_centre(input pending_t entry);
    bit used[N_TAU_SLOTS];
    int match;
    string where;
    where = $sformatf("event %0d (%s) centre %0d", entry.index, kind_of[entry.index], entry.centre);
    for (int u = 0; u < N_TAU_SLOTS; u++) begin
      used[u] = 0;
      if (tau.slot[u].valid !== 1'b1 && (tau.slot[u] !== '0 || eg.slot[u] !== '0)) begin
        fail($sformatf("%s slot %0d: empty slot not zero, tau %s, e/gamma %s", where, u,
                       describe(tau.slot[u]), describe(eg.slot[u])));
      end
    end
    foreach (entry.seeds[n]) begin
      match = -1;
      for (int u = 0; u < N_TAU_SLOTS && match < 0; u++) begin
        if (!used[u] && tau.slot[u].valid === 1'b1
            && tau.slot[u].obj.eta === entry.seeds[n].tau.obj.eta
            && tau.slot[u].obj.phi === entry.seeds[n].tau.obj.phi) begin
          match = u;
        end
      end
      if (match < 0) begin
        fail($sformatf("%s: seed missing, expected tau %s", where, describe(entry.seeds[n].tau)));
        continue;
      end
      used[match] = 1;
      if (tau.slot[match] !== entry.seeds[n].tau) begin
        fail($sformatf("%s slot %0d: tau %s, expected %s", where, match, describe(tau.slot[match]),
                       describe(entry.seeds[n].tau)));
      end
      if (eg.slot[match] !== entry.seeds[n].eg) begin
        fail($sformatf("%s slot %0d: e/gamma %s, expected %s", where, match,
                       describe(eg.slot[match]), describe(entry.seeds[n].eg)));
      end
    end
    for (int u = 0; u < N_TAU_SLOTS; u++) begin
      if (tau.slot[u].valid === 1'b1 && !used[u]) begin
        fail($sformatf("%s slot %0d: unexpected seed, tau %s", where, u, describe(tau.slot[u])));
      end
    end
  endfunction

  // Count the plateau shapes that were checked
  function automatic void count_shapes(input pending_t entry);
    if (entry.seeds.size() > busiest) busiest = entry.seeds.size();
    foreach (entry.seeds[n]) begin
      wide_seen += int'(entry.seeds[n].peaks > 1);
      tall_seen += int'(entry.seeds[n].rows > 1);
      split_seen += int'(entry.seeds[n].split);
      wrap_seen += int'(entry.seeds[n].wraps);
      ring_seen += int'(entry.seeds[n].ring);
      first_seen += int'(entry.seeds[n].tau.obj.eta == 0 && entry.seeds[n].peaks > 1);
      last_seen += int'(entry.centre == N_ETA - 1 && entry.seeds[n].peaks > 1);
      eg_seen += int'(entry.seeds[n].eg.valid);
      tau_seen += int'(entry.seeds[n].tau.valid);
      iso_seen += int'(entry.seeds[n].tau.obj.quality[QUAL_EG_ISO]);
    end
  endfunction

  always @(posedge clk) begin
    int k;
    pending_t entry;

    // Check the centre due at this edge
    if (queue.size() != 0 && queue[0].due == cycle) begin
      entry = queue.pop_front();
      centres_checked++;
      if (eg.valid !== 1'b1 || tau.valid !== 1'b1) begin
        fail($sformatf("event %0d centre %0d missing", entry.index, entry.centre));
      end else begin
        if (eg.first !== (entry.centre == 0) || eg.last !== (entry.centre == N_ETA - 1)
            || eg.centre !== ETA_BITS'(entry.centre) || eg.tag !== TAG_W'(events[entry.index].tag)
            || eg.bank !== events[entry.index].bank[0] || tau.first !== eg.first
            || tau.last !== eg.last || tau.centre !== eg.centre || tau.tag !== eg.tag
            || tau.bank !== eg.bank) begin
          fail($sformatf("event %0d centre %0d markers", entry.index, entry.centre));
        end
        check_centre(entry);
        count_shapes(entry);

        // Count the seeds on each compact plateau, from the design and the reference
        for (int u = 0; u < N_TAU_SLOTS; u++) begin
          int e;
          int p;
          e = int'(tau.slot[u].obj.eta);
          p = int'(tau.slot[u].obj.phi);
          if (tau.slot[u].valid === 1'b1 && e < N_ETA && p < N_PHI) begin
            if (events[entry.index].plateau[e][p] != 0) begin
              plateau_seen[entry.index*1024+events[entry.index].plateau[e][p]]++;
            end
          end
        end
        foreach (entry.seeds[n]) begin
          int e;
          int p;
          int id;
          e = int'(entry.seeds[n].tau.obj.eta);
          p = int'(entry.seeds[n].tau.obj.phi);
          id = events[entry.index].plateau[e][p];
          if (id != 0) plateau_expected[entry.index*1024+id]++;
        end
      end
    end else if ((eg.valid !== 1'b0 || tau.valid !== 1'b0) && !in_reset) begin
      fail("centre off its edge");
    end

    // Centres in flight at a reset edge are lost
    if (last_reset == cycle) queue.delete();

    // Resets and strip for the next edge
    drive_resets();
    k = strip_event_at(cycle + 1);
    drive_strip(k, 1'bx);
    if (k >= 0 && start_cycle[k] == cycle + 1) expect_event(k);

    cycle++;
  end

  initial begin
    $display("tb_egc: N_ETA %0d N_PHI %0d, centres %0d edges after their strip", N_ETA, N_PHI,
             EGC_LAT);

    // Reset thresholds in bank 0, tighter cuts in bank 1. The bank 1 e/gamma
    // cluster threshold is above the seed threshold, so a seed below it must
    // still be counted in its own cluster.
    thr_now[0] = '{eg_seed_thr: 16'd128, eg_clus_thr: 16'd32, eg_hoe_max: 3'd2, eg_shape_en: 1'b0,
                   eg_iso_base: 16'd256, eg_iso_slope: 8'd26, tau_clus_thr: 16'd32,
                   tau_iso_base: 16'd512, tau_iso_slope: 8'd26, default: '0};
    thr_now[1] = '{eg_seed_thr: 16'd1500, eg_clus_thr: 16'd1700, eg_hoe_max: 3'd1, eg_shape_en: 1'b1,
                   eg_iso_base: 16'd40, eg_iso_slope: 8'd255, tau_clus_thr: 16'd250,
                   tau_iso_base: 16'd0, tau_iso_slope: 8'd77, default: '0};

    open_plan();

    // Back-to-back events, then gaps and resets in mid-traffic
    repeat (24) add_step("random", 0);
    repeat (12) add_step("plateau", 0);
    repeat (8) add_step("noisy", 0);
    repeat (8) add_step("compact", 0);
    repeat (24) add_step("isolation", 0);
    add_step("saturated", 0);
    add_step("zero", 0);
    repeat (8) add_step("random", 0);
    add_step("random", N_ETA + D_MIN);
    add_step("plateau", 1);
    add_step("random", 3);
    repeat (3) add_step("random", 0);
    add_step("soft_reset", 6);
    repeat (3) add_step("random", 1);
    repeat (2) add_step("plateau", 0);
    add_step("noisy", 0);
    add_step("reset", 9);
    repeat (3) add_step("random", 2);
    add_step("plateau", 0);

    plan_steps(2);
    runs = next_start + EGC_LAT + 20;
    $display("tb_egc: %0d events planned over %0d cycles", n_events, runs);
  end

  // Check that each compact plateau gives exactly one seed, in the reference and the design
  function automatic void check_plateaus();
    int checked;
    int key;
    int expected;
    int seen;
    checked = 0;
    for (int k = 0; k < n_events; k++) begin
      if (kind_of[k] != "compact") continue;
      for (int id = 1; id <= events[k].plateaus; id++) begin
        key = k * 1024 + id;
        expected = plateau_expected.exists(key) ? plateau_expected[key] : 0;
        seen = plateau_seen.exists(key) ? plateau_seen[key] : 0;
        if (expected != 1)
          fail($sformatf("event %0d plateau %0d: reference seeds %0d", k, id, expected));
        if (seen != 1) fail($sformatf("event %0d plateau %0d: design seeds %0d", k, id, seen));
        checked++;
      end
    end
    $display("tb_egc: %0d compact plateaus checked", checked);
    if (checked < 50) fail($sformatf("only %0d compact plateaus were checked", checked));
  endfunction

  // Progress and the end of the run
  always @(posedge clk) begin
    if (cycle % 500 == 499) begin
      $display(
          "tb_egc: cycle %0d, %0d centres checked, %0d e/gamma and %0d tau candidates, %0d errors",
          cycle, centres_checked, eg_seen, tau_seen, errors);
    end
    if (cycle == runs) begin
      if (queue.size() != 0) fail($sformatf("%0d centres never came", queue.size()));
      check_plateaus();
      if (eg_seen < 100 || tau_seen < 200 || iso_seen < 20) begin
        fail($sformatf(
             "too few candidates: %0d e/gamma, %0d tau, %0d isolated", eg_seen, tau_seen, iso_seen
             ));
      end
      $display("tb_egc: plateaus of several peaks %0d, of several strips %0d, split at first %0d",
               wide_seen, tall_seen, split_seen);
      $display("tb_egc: plateaus across phi zero %0d, rings %0d, in the first strip %0d",
               wrap_seen, ring_seen, first_seen);
      $display("tb_egc: plateaus closed at the last strip %0d, most in one centre %0d", last_seen,
               busiest);
      if (wide_seen < 200 || tall_seen < 100 || split_seen < 20 || wrap_seen < 20 || ring_seen < 10
          || first_seen < 10 || last_seen < 10 || busiest < N_PHI / 2) begin
        fail("too few plateaus of some shape");
      end
      if (errors == 0) begin
        $display("tb_egc: PASS, %0d centres, %0d e/gamma and %0d tau candidates, %0d isolated taus",
                 centres_checked, eg_seen, tau_seen, iso_seen);
        $finish;
      end else begin
        $fatal(1, "tb_egc: FAIL, %0d errors", errors);
      end
    end
  end

endmodule
