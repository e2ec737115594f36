// Sorter checker

module tcj_sort_chk
  import tcj_pkg::*;
#(
    parameter int N_SLOT = 16,
    parameter int N_OUT  = 12
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic cand_valid,
    input logic cand_first,
    input logic cand_last,
    input logic [TAG_W-1:0] cand_tag,
    input logic [ETA_BITS-1:0] cand_centre,
    input slot_t [N_SLOT-1:0] cand_slot,
    input logic list_valid,
    input logic [TAG_W-1:0] list_tag,
    input slot_t [N_OUT-1:0] list_entry
);

  localparam int Latency = sort_lat(N_SLOT);

  logic clear;

  assign clear = !rst_n || soft_rst;

  // Follow the events on the input
  logic open;
  logic closing;

  assign closing = !clear && cand_valid && cand_last && (cand_first || open);

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (cand_valid) begin
      open <= (cand_first || open) && !cand_last;
    end
  end

  // Expect one list per closed event, Latency edges later
  logic [Latency-1:0] due;
  logic [Latency-1:0][TAG_W-1:0] due_tag;

  always_ff @(posedge clk) begin
    if (clear) begin
      due <= '0;
    end else begin
      due <= {due[Latency-2:0], closing};
    end
  end

  always_ff @(posedge clk) begin
    due_tag <= {due_tag[Latency-2:0], cand_tag};
  end

  a_list_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid == due[Latency-1]);

  a_list_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !list_valid || list_tag == due_tag[Latency-1]);

`ifndef FORMAL
  a_list_latency :
  assert property (@(posedge clk) disable iff (clear) closing |-> ##Latency list_valid);
`endif

  // A new event never starts inside an open one
  a_first_closed :
  assert property (@(posedge clk) disable iff (clear) !(cand_valid && cand_first) || !open);

  // No candidate lies above its centre. A plateau closes several strips
  // after its seed, so its object can come with any later centre.
  for (genvar s = 0; s < N_SLOT; s++) begin : g_slot
    a_slot_eta :
    assert property (@(posedge clk) disable iff (clear)
        !cand_valid || !cand_slot[s].valid || cand_slot[s].obj.eta <= OBJ_ETA_W'(cand_centre));
  end

  // Valid entries in key order, then empty ones
  logic [N_OUT-1:0] ordered;

  always_comb begin
    ordered[N_OUT-1] = 1'b1;
    for (int p = 0; p + 1 < N_OUT; p++) begin
      ordered[p] = !list_entry[p+1].valid ||
          (list_entry[p].valid && tcj_sort_pkg::ranks_above(list_entry[p], list_entry[p+1]));
    end
  end

  for (genvar p = 0; p < N_OUT; p++) begin : g_entry
    a_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !list_valid || list_entry[p].valid || list_entry[p].obj == '0);

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n) !list_valid || ordered[p]);
  end

endmodule

bind tcj_sort tcj_sort_chk #(
    .N_SLOT(N_SLOT),
    .N_OUT (N_OUT)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .cand_valid(cand.valid),
    .cand_first(cand.first),
    .cand_last(cand.last),
    .cand_tag(cand.tag),
    .cand_centre(cand.centre),
    .cand_slot(cand.slot),
    .list_valid(list.valid),
    .list_tag(list.tag),
    .list_entry(list.entry)
);
