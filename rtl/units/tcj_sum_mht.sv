// HT and missing HT vector from the jet slots

module tcj_sum_mht
  import tcj_pkg::*;
#(
    parameter int VEC_W = 44
) (
    input logic clk,
    input logic clear,
    input thr_t [N_BANKS-1:0] thr,

    input logic jet_valid,
    input logic jet_first,
    input logic jet_last,
    input logic [TAG_W-1:0] jet_tag,
    input logic jet_bank,
    input slot_t [N_JET_SLOTS-1:0] jet_slot,

    output logic req_valid,
    output logic [TAG_W-1:0] req_tag,
    output logic [VEC_W-1:0] req_ax,
    output logic [VEC_W-1:0] req_ay,
    output logic req_xneg,
    output logic req_yneg,
    output logic [SUM_HT_W-1:0] ht,
    output logic ht_sat
);

  // Every build carries the tables of all three phi sizes but reads one
  /* verilator lint_off UNUSEDPARAM */
  `include "tcj_trig_tables.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Slots = N_JET_SLOTS;
  localparam int TableW = 16;
  localparam int HtFull = OBJ_ET_W + $clog2(Slots) + ETA_BITS;
  localparam int HtW = (HtFull > SUM_HT_W) ? HtFull : SUM_HT_W + 1;

  // Negated tables, so the sums come out as X and Y directly
  function automatic logic [N_PHI-1:0][TableW-1:0] neg_table(input bit use_sin);
    logic [N_PHI-1:0][TableW-1:0] table_out;
    for (int p = 0; p < N_PHI; p++) begin
      if (N_PHI == 32) table_out[p] = use_sin ? SIN_T_32[p%32] : COS_T_32[p%32];
      else if (N_PHI == 64) table_out[p] = use_sin ? SIN_T_64[p%64] : COS_T_64[p%64];
      else table_out[p] = use_sin ? SIN_T_128[p%128] : COS_T_128[p%128];
      table_out[p] = -table_out[p];
    end
    return table_out;
  endfunction

  localparam logic [N_PHI-1:0][TableW-1:0] NegCos = neg_table(1'b0);
  localparam logic [N_PHI-1:0][TableW-1:0] NegSin = neg_table(1'b1);

  function automatic logic [Slots-1:0] saturated(input slot_t [Slots-1:0] slots);
    for (int s = 0; s < Slots; s++) saturated[s] = slots[s].obj.quality[QUAL_JET_SAT];
  endfunction

  // Select jets above the HT threshold of the event's bank
  logic sel_valid;
  logic sel_first;
  logic sel_last;
  logic [TAG_W-1:0] sel_tag;
  logic [Slots-1:0][OBJ_ET_W-1:0] sel_et;
  logic [Slots-1:0][TableW-1:0] sel_cos;
  logic [Slots-1:0][TableW-1:0] sel_sin;
  logic sel_sat;
  logic [Slots-1:0] pass;
  logic [OBJ_ET_W-1:0] ht_thr;

  assign ht_thr = thr[jet_bank].ht_thr;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      pass[s] = jet_slot[s].valid && (jet_slot[s].obj.et >= ht_thr);
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= jet_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (jet_valid) begin
      sel_first <= jet_first;
      sel_last  <= jet_last;
      sel_tag   <= jet_tag;
      sel_sat   <= |(pass & saturated(jet_slot));
      for (int s = 0; s < Slots; s++) begin
        sel_et[s]  <= pass[s] ? jet_slot[s].obj.et : '0;
        sel_cos[s] <= NegCos[jet_slot[s].obj.phi[PHI_BITS-1:0]];
        sel_sin[s] <= NegSin[jet_slot[s].obj.phi[PHI_BITS-1:0]];
      end
    end
  end

  // Follow the event on the jet markers
  logic open;
  logic take;

  assign take = sel_valid && (sel_first || open);

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (sel_valid) begin
      open <= take && !sel_last;
    end
  end

  // Partial products of every slot, reduced per slot
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic prod_sat;
  logic [Slots-1:0][VEC_W-1:0] prod_sum_x;
  logic [Slots-1:0][VEC_W-1:0] prod_carry_x;
  logic [Slots-1:0][VEC_W-1:0] prod_sum_y;
  logic [Slots-1:0][VEC_W-1:0] prod_carry_y;
  logic [HtW-1:0] prod_ht_sum;
  logic [HtW-1:0] prod_ht_carry;
  logic [Slots-1:0][HtW-1:0] ht_rows;
  logic [HtW-1:0] ht_sum_next;
  logic [HtW-1:0] ht_carry_next;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic [OBJ_ET_W-1:0][VEC_W-1:0] rows_x;
    logic [OBJ_ET_W-1:0][VEC_W-1:0] rows_y;
    logic [VEC_W-1:0] sum_x;
    logic [VEC_W-1:0] carry_x;
    logic [VEC_W-1:0] sum_y;
    logic [VEC_W-1:0] carry_y;

    for (genvar k = 0; k < OBJ_ET_W; k++) begin : g_row
      assign rows_x[k] = sel_et[s][k] ? VEC_W'(signed'(sel_cos[s])) << k : '0;
      assign rows_y[k] = sel_et[s][k] ? VEC_W'(signed'(sel_sin[s])) << k : '0;
    end

    tcj_csa #(
        .N_IN (OBJ_ET_W),
        .WIDTH(VEC_W)
    ) u_tree_x (
        .rows(rows_x),
        .reduced({carry_x, sum_x})
    );

    tcj_csa #(
        .N_IN (OBJ_ET_W),
        .WIDTH(VEC_W)
    ) u_tree_y (
        .rows(rows_y),
        .reduced({carry_y, sum_y})
    );

    always_ff @(posedge clk) begin
      if (take) begin
        prod_sum_x[s]   <= sum_x;
        prod_carry_x[s] <= carry_x;
        prod_sum_y[s]   <= sum_y;
        prod_carry_y[s] <= carry_y;
      end
    end

    assign ht_rows[s] = HtW'(sel_et[s]);
  end

  tcj_csa #(
      .N_IN (Slots),
      .WIDTH(HtW)
  ) u_ht_tree (
      .rows(ht_rows),
      .reduced({ht_carry_next, ht_sum_next})
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      prod_first <= sel_first;
      prod_last <= sel_last;
      prod_sat <= sel_sat;
      prod_ht_sum <= ht_sum_next;
      prod_ht_carry <= ht_carry_next;
    end
  end

  // Slot tree
  logic tree_valid;
  logic tree_first;
  logic tree_last;
  logic tree_sat;
  logic [2*Slots-1:0][VEC_W-1:0] slot_rows_x;
  logic [2*Slots-1:0][VEC_W-1:0] slot_rows_y;
  logic [VEC_W-1:0] slot_sum_x;
  logic [VEC_W-1:0] slot_carry_x;
  logic [VEC_W-1:0] slot_sum_y;
  logic [VEC_W-1:0] slot_carry_y;
  logic [VEC_W-1:0] tree_sum_x;
  logic [VEC_W-1:0] tree_carry_x;
  logic [VEC_W-1:0] tree_sum_y;
  logic [VEC_W-1:0] tree_carry_y;
  logic [HtW-1:0] tree_ht_sum;
  logic [HtW-1:0] tree_ht_carry;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_rows_x[2*s]   = prod_sum_x[s];
      slot_rows_x[2*s+1] = prod_carry_x[s];
      slot_rows_y[2*s]   = prod_sum_y[s];
      slot_rows_y[2*s+1] = prod_carry_y[s];
    end
  end

  tcj_csa #(
      .N_IN (2 * Slots),
      .WIDTH(VEC_W)
  ) u_slot_tree_x (
      .rows(slot_rows_x),
      .reduced({slot_carry_x, slot_sum_x})
  );

  tcj_csa #(
      .N_IN (2 * Slots),
      .WIDTH(VEC_W)
  ) u_slot_tree_y (
      .rows(slot_rows_y),
      .reduced({slot_carry_y, slot_sum_y})
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      tree_valid <= 1'b0;
    end else begin
      tree_valid <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      tree_first <= prod_first;
      tree_last <= prod_last;
      tree_sat <= prod_sat;
      tree_sum_x <= slot_sum_x;
      tree_carry_x <= slot_carry_x;
      tree_sum_y <= slot_sum_y;
      tree_carry_y <= slot_carry_y;
      tree_ht_sum <= prod_ht_sum;
      tree_ht_carry <= prod_ht_carry;
    end
  end

  // Accumulate over the centres of the event in carry-save form
  logic [3:0][VEC_W-1:0] acc_rows_x;
  logic [3:0][VEC_W-1:0] acc_rows_y;
  logic [3:0][HtW-1:0] acc_rows_ht;
  logic [VEC_W-1:0] acc_sum_x;
  logic [VEC_W-1:0] acc_carry_x;
  logic [VEC_W-1:0] acc_sum_y;
  logic [VEC_W-1:0] acc_carry_y;
  logic [HtW-1:0] acc_ht_sum;
  logic [HtW-1:0] acc_ht_carry;
  logic [VEC_W-1:0] next_sum_x;
  logic [VEC_W-1:0] next_carry_x;
  logic [VEC_W-1:0] next_sum_y;
  logic [VEC_W-1:0] next_carry_y;
  logic [HtW-1:0] next_ht_sum;
  logic [HtW-1:0] next_ht_carry;
  logic acc_sat;
  logic total_valid;

  assign acc_rows_x[0]  = tree_sum_x;
  assign acc_rows_x[1]  = tree_carry_x;
  assign acc_rows_x[2]  = tree_first ? '0 : acc_sum_x;
  assign acc_rows_x[3]  = tree_first ? '0 : acc_carry_x;
  assign acc_rows_y[0]  = tree_sum_y;
  assign acc_rows_y[1]  = tree_carry_y;
  assign acc_rows_y[2]  = tree_first ? '0 : acc_sum_y;
  assign acc_rows_y[3]  = tree_first ? '0 : acc_carry_y;
  assign acc_rows_ht[0] = tree_ht_sum;
  assign acc_rows_ht[1] = tree_ht_carry;
  assign acc_rows_ht[2] = tree_first ? '0 : acc_ht_sum;
  assign acc_rows_ht[3] = tree_first ? '0 : acc_ht_carry;

  tcj_csa #(
      .N_IN (4),
      .WIDTH(VEC_W)
  ) u_acc_x (
      .rows(acc_rows_x),
      .reduced({next_carry_x, next_sum_x})
  );

  tcj_csa #(
      .N_IN (4),
      .WIDTH(VEC_W)
  ) u_acc_y (
      .rows(acc_rows_y),
      .reduced({next_carry_y, next_sum_y})
  );

  tcj_csa #(
      .N_IN (4),
      .WIDTH(HtW)
  ) u_acc_ht (
      .rows(acc_rows_ht),
      .reduced({next_ht_carry, next_ht_sum})
  );

  always_ff @(posedge clk) begin
    if (tree_valid) begin
      acc_sum_x <= next_sum_x;
      acc_carry_x <= next_carry_x;
      acc_sum_y <= next_sum_y;
      acc_carry_y <= next_carry_y;
      acc_ht_sum <= next_ht_sum;
      acc_ht_carry <= next_ht_carry;
      acc_sat <= (!tree_first && acc_sat) || tree_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= tree_valid && tree_last;
    end
  end

  // Resolve the event totals
  logic x_valid;
  logic y_valid;
  logic ht_valid;
  logic [VEC_W-1:0] x_value;
  logic [VEC_W-1:0] x_negated;
  logic [VEC_W-1:0] y_value;
  logic [VEC_W-1:0] y_negated;
  logic [HtW-1:0] ht_value;
  logic [HtW-1:0] ht_unused;

  tcj_sum_cpa #(
      .W(VEC_W)
  ) u_x_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (total_valid),
      .in_sum   (acc_sum_x),
      .in_carry (acc_carry_x),
      .out_valid(x_valid),
      .value    (x_value),
      .negated  (x_negated)
  );

  tcj_sum_cpa #(
      .W(VEC_W)
  ) u_y_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (total_valid),
      .in_sum   (acc_sum_y),
      .in_carry (acc_carry_y),
      .out_valid(y_valid),
      .value    (y_value),
      .negated  (y_negated)
  );

  tcj_sum_cpa #(
      .W(HtW)
  ) u_ht_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (total_valid),
      .in_sum   (acc_ht_sum),
      .in_carry (acc_ht_carry),
      .out_valid(ht_valid),
      .value    (ht_value),
      .negated  (ht_unused)
  );

  // Carry the tag of the closing centre to the accumulator stage
  logic [TAG_W-1:0] prod_tag;
  logic [TAG_W-1:0] tree_tag;
  logic [TAG_W-1:0] tag_pipe;

  always_ff @(posedge clk) begin
    if (take) prod_tag <= sel_tag;
    if (prod_valid) tree_tag <= prod_tag;
    if (tree_valid) tag_pipe <= tree_tag;
  end

  // Hold the tag and the saturated-jet flag of the closed event
  logic [TAG_W-1:0] close_tag;
  logic close_sat;

  always_ff @(posedge clk) begin
    if (total_valid) begin
      close_tag <= tag_pipe;
      close_sat <= acc_sat;
    end
  end

  // Only the x adder's valid and the HT sum are needed
  logic unused;
  assign unused = &{1'b0, y_valid, ht_valid, ht_unused};

  // Magnitudes and signs for the CORDIC
  always_ff @(posedge clk) begin
    if (clear) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= x_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (x_valid) begin
      req_tag  <= close_tag;
      req_ax   <= x_value[VEC_W-1] ? x_negated : x_value;
      req_ay   <= y_value[VEC_W-1] ? y_negated : y_value;
      req_xneg <= x_value[VEC_W-1];
      req_yneg <= y_value[VEC_W-1];
      ht       <= (ht_value[HtW-1:SUM_HT_W] != '0) ? '1 : ht_value[SUM_HT_W-1:0];
      ht_sat   <= close_sat || (ht_value[HtW-1:SUM_HT_W] != '0);
    end
  end

endmodule
