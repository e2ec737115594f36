// Sorter bench for one parameter pair

module sort_bench
  import tcj_pkg::*;
  import sort_tb_pkg::*;
#(
    parameter int N_SLOT = 16,
    parameter int N_OUT = 12,
    parameter longint unsigned SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int Latency = sort_lat(N_SLOT);

  // Sorter under test
  logic  rst_n;
  slot_t watch;

  tcj_cfg_if cfg ();
  tcj_cand_if #(.N_SLOT(N_SLOT)) cand ();
  tcj_list_if #(.N(N_OUT)) list ();

  assign cfg.thr = '0;
  assign cfg.live_bank = 1'b0;

  tcj_sort #(
      .N_SLOT(N_SLOT),
      .N_OUT (N_OUT)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .cand (cand.sink),
      .list (list.source)
  );

  // Top-N properties on a watched candidate
  tcj_sort_prop #(
      .N_SLOT(N_SLOT),
      .N_OUT (N_OUT)
  ) u_prop (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(cfg.soft_rst),
      .cand_valid(cand.valid),
      .cand_first(cand.first),
      .cand_last(cand.last),
      .cand_slot(cand.slot),
      .list_valid(list.valid),
      .list_entry(list.entry),
      .watch(watch)
  );

  string name;
  stimulus_t stim;
  model_t model;

  initial begin
    name  = $sformatf("sort(%0d,%0d)", N_SLOT, N_OUT);
    stim  = new(N_SLOT, SEED);
    model = new(name, N_OUT, Latency);
  end

  // Drive a plan on falling edges, then idle until every list is out
  task automatic play(input string label);
    stim.add_idle(Latency + 2);
    foreach (stim.plan[b]) begin
      @(negedge clk);
      cand.valid = stim.plan[b].valid;
      cand.first = stim.plan[b].first;
      cand.last = stim.plan[b].last;
      cand.tag = stim.plan[b].tag;
      cand.centre = stim.plan[b].centre;
      cand.bank = stim.rng.chance(1, 2);
      for (int s = 0; s < N_SLOT; s++) cand.slot[s] = stim.plan[b].slots[s];
      cfg.soft_rst = stim.plan[b].soft_rst;
      rst_n = !stim.plan[b].hard_rst;
    end
    stim.plan.delete();
    if (label != "") begin
      $display("[%0t] %s: %s done, %0d lists checked", $time, name, label, model.lists_checked);
    end
  endtask

  // Change the watched candidate between plans only
  task automatic new_watch();
    stim.new_watch();
    watch = stim.watch;
  endtask

  initial begin
    done = 1'b0;
    cfg.soft_rst = 1'b0;
    rst_n = 1'b0;
    cand.valid = 1'b0;
    #1;
    watch = stim.watch;

    // Leave reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < 120; i++) stim.add_random_event(0);
    play("back-to-back random events");

    new_watch();
    for (int i = 0; i < 80; i++) begin
      stim.add_random_event(3);
      if (stim.rng.chance(1, 3)) stim.add_idle(stim.rng.range(1, Latency + 3));
    end
    play("events with gaps");

    new_watch();
    for (int i = 0; i < 40; i++) begin
      stim.add_event(stim.rng.range(1, N_ETA), 8, stim.rng.chance(1, 2) ? EtPlateau : EtCentreEqual,
                     stim.rng.chance(1, 2), stim.rng.chance(1, 3) ? 2 : 0);
    end
    play("plateaus and equal centres");

    new_watch();
    for (int i = 0; i < 40; i++) stim.add_tie_event(stim.rng.range(1, N_ETA));
    play("equal pairs across strips and phis");

    new_watch();
    for (int i = 0; i < 40; i++) begin
      if (stim.rng.chance(1, 2)) stim.add_event(stim.rng.range(1, N_ETA), 0, EtWide, 1'b0, 0);
      else stim.add_random_event(0);
    end
    play("empty events");

    new_watch();
    for (int i = 0; i < 60; i++) begin
      stim.add_event(stim.rng.range(1, 2), stim.rng.range(0, 8), et_mode_e'(stim.rng.range(0, 5)),
                     stim.rng.chance(1, 2), 0);
    end
    play("one- and two-centre events");

    // Reset on a random cycle of the second event or after it: in a centre,
    // in a gap, or while its list is in flight
    for (int round = 0; round < 40; round++) begin
      int start;
      new_watch();
      stim.add_random_event(0);
      start = stim.plan.size();
      stim.add_random_event(stim.rng.chance(1, 2) ? 2 : 0);
      stim.add_idle(stim.rng.range(0, Latency + 1));
      stim.add_random_event(0);
      stim.add_reset(start, round % 4 == 3, stim.rng.chance(1, 2));
      stim.add_random_event(0);
      play("");
    end
    $display("[%0t] %s: resets in traffic done, %0d lists checked", $time, name,
             model.lists_checked);

    new_watch();
    for (int i = 0; i < 150; i++) stim.add_random_event(stim.rng.chance(1, 4) ? 2 : 0);
    play("long random run");

    model.finish();
    errors = model.errors;
    done   = 1'b1;
  end

  // Check the outputs, then follow the inputs, at every edge
  slot_t list_entries[];
  slot_t cand_slots  [];

  initial begin
    list_entries = new[N_OUT];
    cand_slots   = new[N_SLOT];
  end

  always @(posedge clk) begin
    for (int p = 0; p < N_OUT; p++) list_entries[p] = list.entry[p];
    for (int s = 0; s < N_SLOT; s++) cand_slots[s] = cand.slot[s];
    model.check_output(list.valid, list.tag, list_entries, watch);
    model.follow_input(!rst_n || cfg.soft_rst, cand.valid, cand.first, cand.last, cand.tag,
                       cand_slots, watch);
  end

endmodule
