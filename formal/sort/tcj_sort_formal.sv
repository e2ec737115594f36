// Formal harness of the sorter at a small size

module tcj_sort_formal
  import tcj_pkg::*;
#(
    parameter int N_SLOT  = 4,
    parameter int N_OUT   = 3,
    parameter int ET_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cand_valid,
    input logic cand_first,
    input logic cand_last,
    input logic [TAG_W-1:0] cand_tag,
    input logic [ETA_BITS-1:0] cand_centre,
    input logic [N_SLOT-1:0] slot_valid,
    input logic [N_SLOT-1:0][ET_BITS-1:0] slot_et,
    input logic [N_SLOT-1:0][ETA_BITS-1:0] slot_eta,
    input logic [N_SLOT-1:0][PHI_BITS-1:0] slot_phi,
    input logic [N_SLOT-1:0] slot_quality,
    input logic [ET_BITS-1:0] watch_et_init,
    input logic [ETA_BITS-1:0] watch_eta_init,
    input logic [PHI_BITS-1:0] watch_phi_init,
    input logic watch_quality_init
);

  localparam int NTowers = N_ETA * N_PHI;
  localparam int NKeep = (N_SLOT < N_OUT) ? N_SLOT : N_OUT;

  // Start in reset. Only this harness has an initial value, to mark the
  // first step of every trace.
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb begin
    if (start) assume (!rst_n);
  end

  // Build slots from short fields, so that the upper bits are constant
  function automatic slot_t make_slot(input logic valid, input logic [ET_BITS-1:0] et,
                                      input logic [ETA_BITS-1:0] eta,
                                      input logic [PHI_BITS-1:0] phi, input logic quality);
    slot_t entry;
    entry = '0;
    entry.valid = valid;
    entry.obj.et = OBJ_ET_W'(et);
    entry.obj.eta = OBJ_ETA_W'(eta);
    entry.obj.phi = OBJ_PHI_W'(phi);
    entry.obj.quality = OBJ_QUAL_W'(quality);
    return entry;
  endfunction

  slot_t [N_SLOT-1:0] cand_slot;

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      cand_slot[s] =
          make_slot(slot_valid[s], slot_et[s], slot_eta[s], slot_phi[s], slot_quality[s]);
    end
  end

  // A candidate lies at or below its centre, in any slot
  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      if (cand_valid && slot_valid[s]) assume (slot_eta[s] <= cand_centre);
    end
  end

  // Keep one watched candidate over the whole trace
  logic [ET_BITS-1:0] watch_et;
  logic [ETA_BITS-1:0] watch_eta;
  logic [PHI_BITS-1:0] watch_phi;
  logic watch_quality;
  slot_t watch;

  always_ff @(posedge clk) begin
    if (start) begin
      watch_et <= watch_et_init;
      watch_eta <= watch_eta_init;
      watch_phi <= watch_phi_init;
      watch_quality <= watch_quality_init;
    end
  end

  assign watch = make_slot(1'b1, watch_et, watch_eta, watch_phi, watch_quality);

  // Events are closed before the next one starts
  logic clear;
  logic open;

  assign clear = !rst_n || soft_rst;

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (cand_valid) begin
      open <= (cand_first || open) && !cand_last;
    end
  end

  always_comb begin
    if (cand_valid && cand_first) assume (!open);
  end

  // Tower indices are distinct within an event
  logic accept;
  logic [NTowers-1:0] used;
  logic [NTowers-1:0] used_now;
  logic [NTowers-1:0] centre_mask;

  assign accept = !clear && cand_valid && (cand_first || open);

  always_comb begin
    centre_mask = '0;
    for (int s = 0; s < N_SLOT; s++) begin
      if (slot_valid[s]) centre_mask[{slot_eta[s], slot_phi[s]}] = 1'b1;
    end
  end

  always_comb begin
    used_now = cand_first ? '0 : used;
    for (int s = 0; s < N_SLOT; s++) begin
      if (accept && slot_valid[s]) begin
        assume (!used_now[{slot_eta[s], slot_phi[s]}]);
        used_now[{slot_eta[s], slot_phi[s]}] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) used <= used_now;
  end

  // Sorter under test
  tcj_cfg_if cfg ();
  tcj_cand_if #(.N_SLOT(N_SLOT)) cand ();
  tcj_list_if #(.N(N_OUT)) list ();

  assign cfg.thr = '0;
  assign cfg.live_bank = 1'b0;
  assign cfg.soft_rst = soft_rst;

  assign cand.valid = cand_valid;
  assign cand.first = cand_first;
  assign cand.last = cand_last;
  assign cand.centre = cand_centre;
  assign cand.tag = cand_tag;
  assign cand.bank = 1'b0;
  assign cand.slot = cand_slot;

  tcj_sort #(
      .N_SLOT(N_SLOT),
      .N_OUT (N_OUT)
  ) u_sort (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .cand (cand.sink),
      .list (list.source)
  );

  tcj_sort_prop #(
      .N_SLOT(N_SLOT),
      .N_OUT (N_OUT)
  ) u_prop (
      .clk(clk),
      .rst_n(rst_n),
      .soft_rst(soft_rst),
      .cand_valid(cand_valid),
      .cand_first(cand_first),
      .cand_last(cand_last),
      .cand_slot(cand_slot),
      .list_valid(list.valid),
      .list_entry(list.entry),
      .watch(watch)
  );

  // Induction lemmas. The event state at the merge is shadowed from a
  // delay line of the sampled centres, and the state at the input must be
  // that shadow with the centres still in flight folded in.
  localparam int NetStages = tcj_sort_pkg::net_stages(N_SLOT);
  localparam int Flight = NetStages + 2;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic hit;
    logic [NTowers-1:0] mask;
  } sample_t;

  typedef struct packed {
    logic open;
    logic seen;
    logic [NTowers-1:0] used;
  } event_t;

  function automatic event_t absorb(input event_t state, input sample_t sample);
    event_t next;
    next = state;
    if (sample.valid && sample.first) begin
      next.open = !sample.last;
      next.seen = sample.hit;
      next.used = sample.mask;
    end else if (sample.valid && state.open) begin
      next.open = !sample.last;
      next.seen = state.seen || sample.hit;
      next.used = state.used | sample.mask;
    end
    return next;
  endfunction

  sample_t line[Flight];
  event_t merge_state;
  event_t input_state;

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int k = 0; k < Flight; k++) line[k].valid <= 1'b0;
    end else begin
      line[0].valid <= cand_valid;
      for (int k = 1; k < Flight; k++) line[k].valid <= line[k-1].valid;
    end
    line[0].first <= cand_first;
    line[0].last  <= cand_last;
    line[0].hit   <= u_prop.hit;
    line[0].mask  <= centre_mask;
    for (int k = 1; k < Flight; k++) begin
      line[k].first <= line[k-1].first;
      line[k].last  <= line[k-1].last;
      line[k].hit   <= line[k-1].hit;
      line[k].mask  <= line[k-1].mask;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      merge_state.open <= 1'b0;
    end else begin
      merge_state <= absorb(merge_state, line[Flight-1]);
    end
  end

  always_comb begin
    input_state = merge_state;
    for (int k = Flight - 1; k >= 0; k--) input_state = absorb(input_state, line[k]);
  end

  // Find the watched candidate in the running list
  logic in_running;
  logic below_running;

  always_comb begin
    in_running = 1'b0;
    for (int p = 0; p < N_OUT; p++) begin
      if (u_sort.running[p] == watch) in_running = 1'b1;
    end
  end

  assign below_running = u_sort.running[N_OUT-1].valid && u_prop.beats(
      u_sort.running[N_OUT-1], watch
  );

  always_comb begin
    if (!start) begin
      // Input trackers agree
      assert (open == input_state.open);
      assert (u_prop.open == open);
      assert (u_sort.u_chk.open == open);
      if (open) begin
        assert (used == input_state.used);
        assert (u_prop.seen == input_state.seen);
      end

      // The pipeline markers follow the delay line
      for (int k = 0; k < NetStages; k++) begin
        assert (u_sort.pipe_valid[k] == line[k].valid);
        if (line[k].valid) begin
          assert (u_sort.pipe_first[k] == line[k].first && u_sort.pipe_last[k] == line[k].last);
        end
      end
      assert (u_sort.next_valid == line[NetStages].valid);
      if (line[NetStages].valid) begin
        assert (u_sort.next_first == line[NetStages].first &&
                u_sort.next_last == line[NetStages].last);
      end
      assert (u_sort.sorted_valid == line[Flight-1].valid);
      if (line[Flight-1].valid) assert (u_sort.sorted_last == line[Flight-1].last);

      // The merge decisions registered a cycle ahead match the event state
      assert (u_sort.absorb == (line[Flight-1].valid && (line[Flight-1].first || merge_state.open)));
      assert (u_sort.restart == (u_sort.absorb && line[Flight-1].first));
      assert (u_sort.close == (u_sort.absorb && line[Flight-1].last));

      // The running list holds the top entries of the event so far
      assert (u_sort.open == merge_state.open);
      if (merge_state.open) begin
        for (int p = 0; p < N_OUT; p++) begin
          assert (u_sort.running[p] == make_slot(
              u_sort.running[p].valid,
              ET_BITS'(u_sort.running[p].obj.et),
              ETA_BITS'(u_sort.running[p].obj.eta),
              PHI_BITS'(u_sort.running[p].obj.phi),
              u_sort.running[p].obj.quality[0]
          ));
          if (u_sort.running[p].valid) begin
            assert (merge_state.used[{
              u_sort.running[p].obj.eta[ETA_BITS-1:0], u_sort.running[p].obj.phi[PHI_BITS-1:0]
            }]);
          end else begin
            assert (u_sort.running[p] == '0);
          end
          if (p + 1 < N_OUT && u_sort.running[p+1].valid) begin
            assert (u_sort.running[p].valid &&
                    u_prop.beats(u_sort.running[p], u_sort.running[p+1]));
          end
        end
        // The ranks precomputed for a valid centre at the merge match a
        // direct compare. A gap repeats stale slots, whose ranks go unused.
        if (u_sort.sorted_valid) begin
          for (int i = 0; i < N_OUT; i++) begin
            for (int j = 0; j < NKeep; j++) begin
              assert (u_sort.u_merge.add_above_q[i][j] ==
                      tcj_sort_pkg::ranks_above(u_sort.sorted[j], u_sort.running[i]));
            end
          end
        end
        if (merge_state.seen) assert (in_running || below_running);
        if (in_running) assert (merge_state.seen);
      end
    end
  end

  // Reachability of the cases the proof is about
  localparam int Latency = sort_lat(N_SLOT);

  always_comb begin
    if (!start) begin
      cover (list.valid && u_prop.listed);
      cover (list.valid && u_prop.due_seen[Latency-1] && !u_prop.listed);
      cover (list.valid && list.entry[N_OUT-1].valid
             && list.entry[0].obj.et == list.entry[N_OUT-1].obj.et);
      cover (list.valid && list.entry[0].valid && !list.entry[N_OUT-1].valid);
      cover (list.valid && list.entry[1].valid && list.entry[0].obj.et == list.entry[1].obj.et
             && list.entry[0].obj.eta != list.entry[1].obj.eta);
      cover (cand_valid && slot_valid[0] && slot_valid[1] && slot_et[0] == slot_et[1]
             && slot_eta[0] < slot_eta[1] && slot_phi[0] > slot_phi[1] && slot_eta[1] < cand_centre);
      cover (list.valid && !list.entry[0].valid);
      cover (list.valid && u_sort.restart);
      cover (soft_rst && merge_state.open);
    end
  end

endmodule
