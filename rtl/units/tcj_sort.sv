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

  // Input register, empty slots zeroed, one eta per centre
  logic in_valid;
  logic in_first;
  logic in_last;
  logic [TAG_W-1:0] in_tag;
  logic [ETA_BITS-1:0] in_eta;
  tcj_sort_pkg::strip_slot_t in_slot[N_SLOT];

  always_ff @(posedge clk) begin
    if (clear) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cand.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cand.valid) begin
      in_first <= cand.first;
      in_last  <= cand.last;
      in_tag   <= cand.tag;
      in_eta   <= cand.centre;
      for (int s = 0; s < N_SLOT; s++) begin
        in_slot[s] <= tcj_sort_pkg::to_strip(cand.slot[s]);
      end
    end
  end

  // Sort the centre
  tcj_sort_pkg::strip_slot_t net_out[NKeep];

  tcj_sort_net #(
      .N_IN  (N_SLOT),
      .N_KEEP(NKeep)
  ) u_net (
      .clk (clk),
      .din (in_slot),
      .dout(net_out)
  );

  // Carry the markers and the eta alongside the network
  logic pipe_valid[NetStages];
  logic pipe_first[NetStages];
  logic pipe_last[NetStages];
  logic [TAG_W-1:0] pipe_tag[NetStages];
  logic [ETA_BITS-1:0] pipe_eta[NetStages];

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int l = 0; l < NetStages; l++) pipe_valid[l] <= 1'b0;
    end else begin
      pipe_valid[0] <= in_valid;
      for (int l = 1; l < NetStages; l++) pipe_valid[l] <= pipe_valid[l-1];
    end
  end

  always_ff @(posedge clk) begin
    pipe_first[0] <= in_first;
    pipe_last[0]  <= in_last;
    pipe_tag[0]   <= in_tag;
    pipe_eta[0]   <= in_eta;
    for (int l = 1; l < NetStages; l++) begin
      pipe_first[l] <= pipe_first[l-1];
      pipe_last[l]  <= pipe_last[l-1];
      pipe_tag[l]   <= pipe_tag[l-1];
      pipe_eta[l]   <= pipe_eta[l-1];
    end
  end

  // Compare each centre one cycle ahead of its merge
  slot_t next[NKeep];

  for (genvar k = 0; k < NKeep; k++) begin : g_next
    assign next[k] = tcj_sort_pkg::with_eta(net_out[k], pipe_eta[NetStages-1]);
  end

  logic sorted_valid;
  logic sorted_last;
  logic [TAG_W-1:0] sorted_tag;
  logic [ETA_BITS-1:0] sorted_eta;
  tcj_sort_pkg::strip_slot_t sorted_q[NKeep];
  slot_t sorted[NKeep];

  always_ff @(posedge clk) begin
    if (clear) begin
      sorted_valid <= 1'b0;
    end else begin
      sorted_valid <= pipe_valid[NetStages-1];
    end
  end

  always_ff @(posedge clk) begin
    sorted_last <= pipe_last[NetStages-1];
    sorted_tag  <= pipe_tag[NetStages-1];
    sorted_eta  <= pipe_eta[NetStages-1];
    sorted_q    <= net_out;
  end

  for (genvar k = 0; k < NKeep; k++) begin : g_attach
    assign sorted[k] = tcj_sort_pkg::with_eta(sorted_q[k], sorted_eta);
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
  assign absorb_next = pipe_valid[NetStages-1] && (pipe_first[NetStages-1] || open_after);

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
      absorb <= 1'b0;
      restart <= 1'b0;
      close <= 1'b0;
    end else begin
      open <= open_after;
      absorb <= absorb_next;
      restart <= absorb_next && pipe_first[NetStages-1];
      close <= absorb_next && pipe_last[NetStages-1];
    end
  end

  // Fold the centre into the running list
  slot_t running[N_OUT];
  slot_t merged[N_OUT];
  slot_t fresh[N_OUT];
  logic keep_run;
  logic keep_add;

  assign keep_run = !restart;
  assign keep_add = absorb;

  tcj_sort_merge #(
      .N_RUN(N_OUT),
      .N_ADD(NKeep)
  ) u_merge (
      .clk(clk),
      .run(running),
      .add(sorted),
      .next(next),
      .keep_run(keep_run),
      .keep_add(keep_add),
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
