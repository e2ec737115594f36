// Candidate sorter with running top-N list

module tcj_sort
  import tcj_pkg::*;
#(
    parameter int N_SLOT = 16,
    parameter int N_OUT  = 12
) (
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_cand_if.sink cand,
    tcj_list_if.source list
);

  localparam int NKeep = (N_SLOT < N_OUT) ? N_SLOT : N_OUT;
  localparam int NetStages = tcj_sort_pkg::net_stages(N_SLOT);
  localparam int Latency = tcj_sort_pkg::sort_latency(N_SLOT);

  if (N_SLOT < 2 || N_OUT < 1) begin : g_check
    $error("tcj_sort needs N_SLOT >= 2 and N_OUT >= 1");
  end
  if (Latency != sort_lat(N_SLOT)) begin : g_latency_check
    $error("tcj_sort: pipeline of %0d edges, sort_lat gives %0d", Latency, sort_lat(N_SLOT));
  end

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Sort the centre, empty slots zeroed
  tcj_sort_pkg::centre_slot_t in_slot[N_SLOT];
  tcj_sort_pkg::centre_slot_t net_out[ NKeep];

  for (genvar s = 0; s < N_SLOT; s++) begin : g_in
    assign in_slot[s] = tcj_sort_pkg::to_centre(cand.slot[s]);
  end

  tcj_sort_net #(
      .N_IN  (N_SLOT),
      .N_KEEP(NKeep)
  ) u_net (
      .clk (clk),
      .din (in_slot),
      .dout(net_out)
  );

  // Carry the markers alongside the network
  logic pipe_valid[NetStages];
  logic pipe_first[NetStages];
  logic pipe_last[NetStages];
  logic [TAG_W-1:0] pipe_tag[NetStages];

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int l = 0; l < NetStages; l++) pipe_valid[l] <= 1'b0;
    end else begin
      pipe_valid[0] <= cand.valid;
      for (int l = 1; l < NetStages; l++) pipe_valid[l] <= pipe_valid[l-1];
    end
  end

  always_ff @(posedge clk) begin
    pipe_first[0] <= cand.first;
    pipe_last[0]  <= cand.last;
    pipe_tag[0]   <= cand.tag;
    for (int l = 1; l < NetStages; l++) begin
      pipe_first[l] <= pipe_first[l-1];
      pipe_last[l]  <= pipe_last[l-1];
      pipe_tag[l]   <= pipe_tag[l-1];
    end
  end

  // Hold each centre for two more stages. The merge compares it with the
  // running list two cycles ahead and counts its rank one cycle ahead.
  logic next_valid;
  logic next_first;
  logic next_last;
  logic [TAG_W-1:0] next_tag;
  tcj_sort_pkg::centre_slot_t next_q[NKeep];

  logic sorted_valid;
  logic sorted_last;
  logic [TAG_W-1:0] sorted_tag;
  tcj_sort_pkg::centre_slot_t sorted_q[NKeep];

  always_ff @(posedge clk) begin
    if (clear) begin
      next_valid   <= 1'b0;
      sorted_valid <= 1'b0;
    end else begin
      next_valid   <= pipe_valid[NetStages-1];
      sorted_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    next_first  <= pipe_first[NetStages-1];
    next_last   <= pipe_last[NetStages-1];
    next_tag    <= pipe_tag[NetStages-1];
    next_q      <= net_out;
    sorted_last <= next_last;
    sorted_tag  <= next_tag;
    sorted_q    <= next_q;
  end

  slot_t ahead [NKeep];
  slot_t next  [NKeep];
  slot_t sorted[NKeep];

  for (genvar k = 0; k < NKeep; k++) begin : g_attach
    assign ahead[k]  = tcj_sort_pkg::to_slot(net_out[k]);
    assign next[k]   = tcj_sort_pkg::to_slot(next_q[k]);
    assign sorted[k] = tcj_sort_pkg::to_slot(sorted_q[k]);
  end

  // Track the open event. A centre that arrives with no open event, as
  // after a reset in mid-event, is dropped together with its event. Each
  // centre's merge is decided one cycle ahead, so that the enables of the
  // running list come straight from flops.
  logic open;
  logic open_after;
  logic absorb_next;
  logic absorb;
  logic restart;
  logic close;

  assign open_after  = sorted_valid ? (absorb && !sorted_last) : open;
  assign absorb_next = next_valid && (next_first || open_after);

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
      absorb <= 1'b0;
      restart <= 1'b0;
      close <= 1'b0;
    end else begin
      open <= open_after;
      absorb <= absorb_next;
      restart <= absorb_next && next_first;
      close <= absorb_next && next_last;
    end
  end

  // Fold the centre into the running list
  slot_t running[N_OUT];
  slot_t merged[N_OUT];
  slot_t fresh[N_OUT];
  logic keep_run;
  logic keep_add;
  logic keep_run_previous;
  logic keep_add_previous;

  assign keep_run = !restart;
  assign keep_add = absorb;

  always_ff @(posedge clk) begin
    if (clear) begin
      keep_run_previous <= 1'b1;
      keep_add_previous <= 1'b0;
    end else begin
      keep_run_previous <= keep_run;
      keep_add_previous <= keep_add;
    end
  end

  tcj_sort_merge #(
      .N_RUN(N_OUT),
      .N_ADD(NKeep)
  ) u_merge (
      .clk(clk),
      .run(running),
      .add(sorted),
      .next(next),
      .ahead(ahead),
      .keep_run(keep_run),
      .keep_add(keep_add),
      .keep_run_previous(keep_run_previous),
      .keep_add_previous(keep_add_previous),
      .merged(merged)
  );

  for (genvar p = 0; p < N_OUT; p++) begin : g_fresh
    if (p < NKeep) begin : g_sorted
      assign fresh[p] = sorted[p];
    end else begin : g_empty
      assign fresh[p] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (absorb) begin
      for (int p = 0; p < N_OUT; p++) running[p] <= restart ? fresh[p] : merged[p];
    end
  end

  // Hand the list over on the last centre
  logic list_valid;
  logic [TAG_W-1:0] list_tag;

  always_ff @(posedge clk) begin
    if (clear) begin
      list_valid <= 1'b0;
    end else begin
      list_valid <= close;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      list_tag <= sorted_tag;
    end
  end

  assign list.valid = list_valid;
  assign list.tag   = list_tag;
  for (genvar p = 0; p < N_OUT; p++) begin : g_entry
    assign list.entry[p] = running[p];
  end

endmodule
