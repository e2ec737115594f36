// Top-N properties of the sorter

module tcj_sort_prop
  import tcj_pkg::*;
#(
    parameter int N_SLOT = 4,
    parameter int N_OUT  = 3
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cand_valid,
    input logic cand_first,
    input logic cand_last,
    input slot_t [N_SLOT-1:0] cand_slot,
    input logic list_valid,
    input slot_t [N_OUT-1:0] list_entry,
    input slot_t watch
);

  localparam int Latency = sort_lat(N_SLOT);

  // Key order: ET descending, then tower index ascending
  function automatic int tower_index(input slot_t entry);
    return int'(entry.obj.eta) * N_PHI + int'(entry.obj.phi);
  endfunction

  function automatic logic beats(input slot_t a, input slot_t b);
    if (a.obj.et != b.obj.et) return a.obj.et > b.obj.et;
    return tower_index(a) < tower_index(b);
  endfunction

  logic clear;

  assign clear = !rst_n || soft_rst;

  // Follow the events on the input
  logic open;
  logic accept;
  logic closing;

  assign accept  = !clear && cand_valid && (cand_first || open);
  assign closing = accept && cand_last;

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (cand_valid) begin
      open <= accept && !cand_last;
    end
  end

  // Note whether the watched candidate was part of the event
  logic hit;
  logic seen;
  logic seen_now;

  always_comb begin
    hit = 1'b0;
    for (int s = 0; s < N_SLOT; s++) begin
      if (watch.valid && cand_slot[s] == watch) hit = 1'b1;
    end
  end

  assign seen_now = (seen && !cand_first) || hit;

  always_ff @(posedge clk) begin
    if (accept) begin
      seen <= seen_now;
    end
  end

  // Delay both to the list edge
  logic [Latency-1:0] due;
  logic [Latency-1:0] due_seen;

  always_ff @(posedge clk) begin
    if (clear) begin
      due <= '0;
    end else begin
      due <= {due[Latency-2:0], closing};
    end
  end

  always_ff @(posedge clk) begin
    due_seen <= {due_seen[Latency-2:0], seen_now};
  end

  // Find the watched candidate in the list
  logic listed;

  always_comb begin
    listed = 1'b0;
    for (int p = 0; p < N_OUT; p++) begin
      if (watch.valid && list_entry[p] == watch) listed = 1'b1;
    end
  end

  logic below_last;

  assign below_last = list_entry[N_OUT-1].valid && beats(list_entry[N_OUT-1], watch);

  // One list per event, at the fixed latency
  p_one_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid == due[Latency-1]);

  // Every listed entry came from the event
  p_from_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_valid || !listed || due_seen[Latency-1]);

  // Every candidate left out ranks below the last entry
  p_top_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_valid || !due_seen[Latency-1] || listed || below_last);

  // Strictly sorted, valid entries first, empty entries zero
  logic [N_OUT-1:0] ordered;

  always_comb begin
    ordered[N_OUT-1] = 1'b1;
    for (int p = 0; p + 1 < N_OUT; p++) begin
      ordered[p] = !list_entry[p+1].valid ||
          (list_entry[p].valid && beats(list_entry[p], list_entry[p+1]));
    end
  end

  for (genvar p = 0; p < N_OUT; p++) begin : g_entry
    p_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !list_valid || list_entry[p].valid || list_entry[p] == '0);

    p_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) !list_valid || ordered[p]);
  end

`ifndef FORMAL
  // Sequence forms of the same properties
  logic closing_seen;

  assign closing_seen = closing && seen_now;

  s_one_list :
  assert property (@(posedge clk) disable iff (clear) closing |-> ##Latency list_valid);

  s_no_extra_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> $past(closing, Latency));

  s_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid && listed |-> $past(
      closing_seen, Latency
  ));

  s_top_n :
  assert property (@(posedge clk) disable iff (clear)
      closing_seen |-> ##Latency (listed || below_last));
`endif

endmodule
