// Energy sums testbench

module tb_sum
  import tcj_pkg::*;
  import sum_model_pkg::*;
(
    input logic clk
);

  localparam int MaxEvents = 160;

  logic rst_n;

  tcj_cfg_if cfg ();
  tcj_cal_strip_if strip ();
  tcj_cand_if #(.N_SLOT(N_JET_SLOTS)) jet ();
  tcj_sums_if sums ();

  tcj_sum dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .strip(strip.sink),
      .jet  (jet.sink),
      .sums (sums.source)
  );

  sum_gen gen = new;

`include "tb_strip_plan.svh"

  function automatic void plan(input string kind, input int gap);
    event_t ev;
    gen.fill(kind, ev);
    ev.bank = int'(gen.below(2));
    place(kind, gap, ev);
  endfunction

  function automatic int jet_event_at(input int at);
    for (int k = 0; k < n_events; k++) begin
      if (start_cycle[k] > last_reset && at >= start_cycle[k] + JET_LAT
          && at < start_cycle[k] + JET_LAT + N_ETA) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Expected results
  typedef struct {
    int index;
    result_t result;
    int due;
  } pending_t;

  pending_t met_queue[$];
  pending_t mht_queue[$];
  int met_checked = 0;
  int mht_checked = 0;
  bit met_seen[MaxEvents];

  // Slot and phi pairs of the jets that passed HT_THR
  bit slot_phi_seen[N_JET_SLOTS][N_PHI];
  int jets_off_group = 0;

  // Check what the unit presents at this edge and drive one edge ahead
  always @(posedge clk) begin
    int k;
    int c;
    pending_t entry;

    // Check the MET group
    if (sums.met_valid !== 1'b0 && !in_reset) begin
      if (met_queue.size() == 0) begin
        fail("unexpected MET group");
      end else begin
        entry = met_queue.pop_front();
        met_seen[entry.index] = 1'b1;
        met_checked++;
        if (sums.met_tag !== 3'(entry.result.tag) || sums.et_total !== 24'(entry.result.et_total)
            || sums.et_sat !== entry.result.et_sat || sums.met !== 16'(entry.result.met)
            || sums.met_phi !== 10'(entry.result.met_phi)) begin
          fail($sformatf(
               "event %0d (%s) MET tag %0d et %0d sat %0d met %0d phi %0d, expected tag %0d et %0d sat %0d met %0d phi %0d",
               entry.index,
               kind_of[entry.index],
               sums.met_tag,
               sums.et_total,
               sums.et_sat,
               sums.met,
               sums.met_phi,
               entry.result.tag,
               entry.result.et_total,
               entry.result.et_sat,
               entry.result.met,
               entry.result.met_phi
               ));
        end
      end
    end

    // Check the MHT group at its exact edge
    if (mht_queue.size() != 0 && mht_queue[0].due == cycle) begin
      entry = mht_queue.pop_front();
      mht_checked++;
      if (sums.mht_valid !== 1'b1) begin
        fail($sformatf("event %0d MHT group missing at its edge", entry.index));
      end else begin
        if (!met_seen[entry.index])
          fail($sformatf("event %0d MHT group before its MET group", entry.index));
        if (sums.mht_tag !== 3'(entry.result.tag) || sums.ht !== 24'(entry.result.ht)
            || sums.ht_sat !== entry.result.ht_sat || sums.mht !== 16'(entry.result.mht)
            || sums.mht_phi !== 10'(entry.result.mht_phi)) begin
          fail($sformatf(
               "event %0d (%s) MHT tag %0d ht %0d sat %0d mht %0d phi %0d, expected tag %0d ht %0d sat %0d mht %0d phi %0d",
               entry.index,
               kind_of[entry.index],
               sums.mht_tag,
               sums.ht,
               sums.ht_sat,
               sums.mht,
               sums.mht_phi,
               entry.result.tag,
               entry.result.ht,
               entry.result.ht_sat,
               entry.result.mht,
               entry.result.mht_phi
               ));
        end
      end
    end else if (sums.mht_valid !== 1'b0 && !in_reset) begin
      fail("MHT group off its edge");
    end

    // Results in flight at a reset edge are lost
    if (last_reset == cycle) begin
      met_queue.delete();
      mht_queue.delete();
    end

    // Resets and strip for the next edge. Idle cycles carry both markers, so a
    // unit that takes an idle cycle opens and closes an event of its own.
    drive_resets();
    k = strip_event_at(cycle + 1);
    drive_strip(k, 1'b1);
    if (k >= 0 && start_cycle[k] == cycle + 1) begin
      entry.index = k;
      entry.result = sum_ref::expect_sums(events[k], int'(thr_now[events[k].bank].ht_thr));
      entry.due = start_cycle[k] + N_ETA - 1 + JET_LAT + MHT_LAT;
      met_queue.push_back(entry);
      mht_queue.push_back(entry);
    end

    // Jet centre for the next edge, idle cycles again with both markers
    k = jet_event_at(cycle + 1);
    jet.valid <= (k >= 0);
    jet.first <= 1'b1;
    jet.last <= 1'b1;
    jet.tag <= 'x;
    jet.bank <= 1'bx;
    jet.centre <= 'x;
    jet.slot <= 'x;
    if (k >= 0) begin
      c = cycle + 1 - start_cycle[k] - JET_LAT;
      jet.first <= (c == 0);
      jet.last <= (c == N_ETA - 1);
      jet.tag <= TAG_W'(events[k].tag);
      jet.bank <= events[k].bank[0];
      jet.centre <= ETA_BITS'(c);
      jet.slot <= gen.slots(events[k], c);

      // Note where the passing jets came
      for (int s = 0; s < N_JET_SLOTS; s++) begin
        if (events[k].jet_valid[c][s]
            && int'(events[k].jet_et[c][s]) >= int'(thr_now[events[k].bank].ht_thr)) begin
          slot_phi_seen[s][events[k].jet_phi[c][s]] = 1'b1;
          if (events[k].jet_phi[c][s] / 4 != s) jets_off_group++;
        end
      end
    end

    cycle++;
  end

  // Scenario
  initial begin
    string kinds[6];
    kinds = '{"random", "saturated", "half", "sparse", "late_jets", "early_jets"};
    $display(
        "tb_sum: N_ETA %0d N_PHI %0d JET_WIN %0d, MHT group %0d edges after the last jet centre",
        N_ETA, N_PHI, JET_WIN, MHT_LAT);
    for (int b = 0; b < N_BANKS; b++) begin
      thr_now[b] = '0;
    end
    thr_now[0].ht_thr = 16'd120;
    thr_now[1].ht_thr = 16'd2500;
    open_plan();
    jet.valid = 1'b0;

    // Back-to-back random events from both banks, then directed shapes
    repeat (40) add_step("random", 0);
    repeat (2) add_step("saturated", 0);
    repeat (6) add_step("half", 0);
    repeat (24) add_step("sparse", 0);
    add_step("random", 0);
    repeat (6) begin
      add_step("late_jets", 0);
      add_step("early_jets", 0);
    end
    add_step("zero", 0);
    add_step("random", 0);

    // Every phi on every slot, then jets of one phi on any slot
    for (int n = 0; n * N_ETA < N_PHI; n++) add_step($sformatf("sweep%0d", n * N_ETA), 0);
    repeat (6) add_step("one_phi", 0);

    // Gaps as after a resync
    add_step("random", N_ETA + D_MIN);
    add_step("late_jets", 3);
    add_step("random", 1);

    // Soft reset in mid-traffic, new events after it
    repeat (4) add_step("random", 0);
    add_step("soft_reset", N_ETA + 5);
    repeat (4) add_step("random", 2);

    // Reset in mid-traffic
    repeat (3) add_step("late_jets", 0);
    add_step("reset", 7);
    foreach (kinds[n]) add_step(kinds[n], 1);
    add_step("random", 0);

    plan_steps(3);

    runs = next_start + JET_LAT + MHT_LAT + N_ETA + 40;
    $display("tb_sum: %0d events planned over %0d cycles", n_events, runs);
    foreach (soft_reset_cycle[i]) $display("tb_sum: soft reset at cycle %0d", soft_reset_cycle[i]);
    foreach (hard_reset_from[i])
    $display("tb_sum: reset from cycle %0d to %0d", hard_reset_from[i], hard_reset_to[i]);
  end

  // Fail unless every phi passed on every slot, and jets came off the slot's
  // own phi group
  function automatic void check_slot_phi();
    int missing;
    missing = 0;
    foreach (slot_phi_seen[s, p]) begin
      if (!slot_phi_seen[s][p]) missing++;
    end
    $display("tb_sum: %0d jets off their slot's phi group, %0d slot and phi pairs never used",
             jets_off_group, missing);
    if (missing != 0) fail($sformatf("%0d slot and phi pairs never used", missing));
    if (jets_off_group == 0) fail("no jet off its slot's phi group");
  endfunction

  // Progress and the end of the run
  always @(posedge clk) begin
    if (cycle % 1000 == 999) begin
      $display("tb_sum: cycle %0d, %0d MET and %0d MHT groups checked, %0d errors", cycle,
               met_checked, mht_checked, errors);
    end
    if (cycle == runs) begin
      if (met_queue.size() != 0 || mht_queue.size() != 0) begin
        fail($sformatf("%0d MET and %0d MHT groups never came", met_queue.size(), mht_queue.size()
             ));
      end
      if (met_checked < n_events - 12 || mht_checked < n_events - 12)
        fail("too few results checked");
      check_slot_phi();
      if (errors == 0) begin
        $display("tb_sum: PASS, %0d MET and %0d MHT groups checked", met_checked, mht_checked);
        $finish;
      end else begin
        $fatal(1, "tb_sum: FAIL, %0d errors", errors);
      end
    end
  end

endmodule
