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
    output logic [1:0] req_pick,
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
  localparam int Digits = TableW / 2;
  localparam int HtFull = OBJ_ET_W + $clog2(Slots) + ETA_BITS;
  localparam int HtW = (HtFull > SUM_HT_W) ? HtFull : SUM_HT_W + 1;

  // Negated table entry of phi p, so the sums come out as X and Y directly
  function automatic int neg_entry(input bit use_sin, input int p);
    logic [TableW-1:0] entry;
    if (N_PHI == 32) entry = use_sin ? SIN_T_32[p%32] : COS_T_32[p%32];
    else if (N_PHI == 64) entry = use_sin ? SIN_T_64[p%64] : COS_T_64[p%64];
    else entry = use_sin ? SIN_T_128[p%128] : COS_T_128[p%128];
    return -int'(signed'(entry));
  endfunction

  // Radix-4 digit d of a signed table entry, from -2 to 2
  function automatic int booth_digit(input logic [TableW-1:0] value, input int d);
    logic [TableW:0] bits;
    bits = {value, 1'b0};
    return -2 * int'(bits[2*d+2]) + int'(bits[2*d+1]) + int'(bits[2*d]);
  endfunction

  // Digit selects of the table entries of every phi, by kind (magnitude one,
  // magnitude two, negative). One table serves every slot, because a jet can
  // come on any slot with any phi.
  function automatic logic [N_PHI-1:0][1:0][Digits-1:0] digit_table(input int kind);
    int digit;
    for (int p = 0; p < N_PHI; p++) begin
      for (int a = 0; a < 2; a++) begin
        for (int d = 0; d < Digits; d++) begin
          digit = booth_digit(TableW'(neg_entry(a == 1, p)), d);
          case (kind)
            0: digit_table[p][a][d] = (digit == 1) || (digit == -1);
            1: digit_table[p][a][d] = (digit == 2) || (digit == -2);
            default: digit_table[p][a][d] = digit < 0;
          endcase
        end
      end
    end
  endfunction

  localparam logic [N_PHI-1:0][1:0][Digits-1:0] OneTable = digit_table(0);
  localparam logic [N_PHI-1:0][1:0][Digits-1:0] TwoTable = digit_table(1);
  localparam logic [N_PHI-1:0][1:0][Digits-1:0] NegTable = digit_table(2);

  function automatic logic [Slots-1:0] saturated(input slot_t [Slots-1:0] slots);
    for (int s = 0; s < Slots; s++) saturated[s] = slots[s].obj.quality[QUAL_JET_SAT];
  endfunction

  // Select jets above the HT threshold of the event's bank, and register the
  // digit selects of each slot's table entry. The slot registers load on
  // every edge and the valid bit travels beside them.
  logic sel_valid;
  logic sel_first;
  logic sel_last;
  logic [TAG_W-1:0] sel_tag;
  logic [Slots-1:0][OBJ_ET_W-1:0] sel_et;
  logic [Slots-1:0][1:0][Digits-1:0] sel_one;
  logic [Slots-1:0][1:0][Digits-1:0] sel_two;
  logic [Slots-1:0][1:0][Digits-1:0] sel_negative;
  logic sel_sat;
  logic [Slots-1:0] pass;
  logic [Slots-1:0][N_BANKS-1:0] above;
  logic [Slots-1:0][PHI_BITS-1:0] phi;
  logic [Slots-1:0][1:0][Digits-1:0] look_one;
  logic [Slots-1:0][1:0][Digits-1:0] look_two;
  logic [Slots-1:0][1:0][Digits-1:0] look_negative;

  // Compare with the thresholds of both banks, so that the bank bit of the
  // centre selects one result per slot rather than every threshold bit
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      for (int b = 0; b < N_BANKS; b++) above[s][b] = jet_slot[s].obj.et >= thr[b].ht_thr;
      pass[s] = jet_slot[s].valid && above[s][jet_bank];
    end
  end

  // Look up the digit selects of each slot's phi
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      phi[s] = jet_slot[s].obj.phi[PHI_BITS-1:0];
      look_one[s] = pass[s] ? OneTable[phi[s]] : '0;
      look_two[s] = pass[s] ? TwoTable[phi[s]] : '0;
      look_negative[s] = pass[s] ? NegTable[phi[s]] : '0;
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
    sel_first <= jet_first;
    sel_last  <= jet_last;
    sel_tag   <= jet_tag;
    sel_sat   <= |(pass & saturated(jet_slot));
    for (int s = 0; s < Slots; s++) sel_et[s] <= pass[s] ? jet_slot[s].obj.et : '0;
    sel_one <= look_one;
    sel_two <= look_two;
    sel_negative <= look_negative;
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

  // Reduce the partial products of every slot over a pipelined tree of
  // SUM_TREE_LAT stages, down to three rows. Each slot gives one row per
  // radix-4 digit of its table entry and a row of the digit signs. The first
  // stage also forms the rows, so it takes the fewest levels.
  localparam int Rows = Slots * (Digits + 1);
  localparam int TreeLat = SUM_TREE_LAT;
  localparam int TreeLevels = csa_levels(Rows) - 1;
  localparam int TreeStage = (TreeLevels + TreeLat - 1) / TreeLat;
  localparam int TreeFirst = TreeLevels - (TreeLat - 1) * TreeStage;
  localparam int TreeOut = csa_rows_after(Rows, TreeLevels);

  if (TreeStage > SUM_CSA_MAX || TreeFirst < 1 || TreeOut != 3 || TreeLat < 2) begin : g_check_tree
    $error("tcj_sum_mht product tree needs %0d levels per stage", TreeStage);
  end

  logic [Rows-1:0][VEC_W-1:0] rows_x;
  logic [Rows-1:0][VEC_W-1:0] rows_y;
  logic [Slots-1:0][HtW-1:0] rows_ht;
  logic [TreeOut-1:0][VEC_W-1:0] tree_x;
  logic [TreeOut-1:0][VEC_W-1:0] tree_y;
  logic [1:0][HtW-1:0] tree_ht;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    for (genvar a = 0; a < 2; a++) begin : g_axis
      logic [VEC_W-1:0] signs;

      for (genvar d = 0; d < Digits; d++) begin : g_digit
        logic one;
        logic two;
        logic negative;
        logic [OBJ_ET_W:0] magnitude;
        logic [OBJ_ET_W+1:0] term;

        // Form ET times the digit, inverted for a negative digit
        assign one = sel_one[s][a][d];
        assign two = sel_two[s][a][d];
        assign negative = sel_negative[s][a][d];
        assign magnitude = (one ? {1'b0, sel_et[s]} : '0) | (two ? {sel_et[s], 1'b0} : '0);
        assign term = {1'b0, magnitude} ^ {(OBJ_ET_W + 2) {negative}};
        assign signs[2*d] = negative;
        assign signs[2*d+1] = 1'b0;

        if (a == 0) begin : g_x
          assign rows_x[s*(Digits+1)+d] = VEC_W'(signed'(term)) << (2 * d);
        end else begin : g_y
          assign rows_y[s*(Digits+1)+d] = VEC_W'(signed'(term)) << (2 * d);
        end
      end

      // Add one at the foot of every inverted row
      assign signs[VEC_W-1:2*Digits] = '0;

      if (a == 0) begin : g_x
        assign rows_x[s*(Digits+1)+Digits] = signs;
      end else begin : g_y
        assign rows_y[s*(Digits+1)+Digits] = signs;
      end
    end

    assign rows_ht[s] = HtW'(sel_et[s]);
  end

  tcj_csa #(
      .N_IN        (Rows),
      .WIDTH       (VEC_W),
      .LEVELS      (TreeLevels),
      .STAGE_LEVELS(TreeStage),
      .FIRST_LEVELS(TreeFirst)
  ) u_tree_x (
      .clk    (clk),
      .rows   (rows_x),
      .reduced(tree_x)
  );

  tcj_csa #(
      .N_IN        (Rows),
      .WIDTH       (VEC_W),
      .LEVELS      (TreeLevels),
      .STAGE_LEVELS(TreeStage),
      .FIRST_LEVELS(TreeFirst)
  ) u_tree_y (
      .clk    (clk),
      .rows   (rows_y),
      .reduced(tree_y)
  );

  tcj_csa #(
      .N_IN        (Slots),
      .WIDTH       (HtW),
      .LEVELS      (TreeLevels),
      .STAGE_LEVELS(TreeStage),
      .FIRST_LEVELS(TreeFirst)
  ) u_tree_ht (
      .clk    (clk),
      .rows   (rows_ht),
      .reduced(tree_ht)
  );

  // Carry the centre markers along the tree, with one take copy for each
  // accumulator register
  logic [4:0] tree_take;
  logic [4:0] tree_first;
  logic tree_last;
  logic tree_sat;
  logic [TAG_W-1:0] tree_tag;

  tcj_sum_marks #(
      .DEPTH (TreeLat),
      .COPIES(5)
  ) u_tree_marks (
      .clk      (clk),
      .clear    (clear),
      .take     (take),
      .first    (sel_first),
      .last     (sel_last),
      .sat      (sel_sat),
      .tag      (sel_tag),
      .take_out (tree_take),
      .first_out(tree_first),
      .last_out (tree_last),
      .sat_out  (tree_sat),
      .tag_out  (tree_tag)
  );

  // Accumulate over the centres of the event in carry-save form
  logic [TreeOut+1:0][VEC_W-1:0] acc_rows_x;
  logic [TreeOut+1:0][VEC_W-1:0] acc_rows_y;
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

  assign acc_rows_x[TreeOut-1:0] = tree_x;
  assign acc_rows_x[TreeOut] = tree_first[0] ? '0 : acc_sum_x;
  assign acc_rows_x[TreeOut+1] = tree_first[1] ? '0 : acc_carry_x;
  assign acc_rows_y[TreeOut-1:0] = tree_y;
  assign acc_rows_y[TreeOut] = tree_first[2] ? '0 : acc_sum_y;
  assign acc_rows_y[TreeOut+1] = tree_first[3] ? '0 : acc_carry_y;
  assign acc_rows_ht[1:0] = tree_ht;
  assign acc_rows_ht[2] = tree_first[4] ? '0 : acc_ht_sum;
  assign acc_rows_ht[3] = tree_first[4] ? '0 : acc_ht_carry;

  tcj_csa #(
      .N_IN (TreeOut + 2),
      .WIDTH(VEC_W)
  ) u_acc_x (
      .rows(acc_rows_x),
      .reduced({next_carry_x, next_sum_x})
  );

  tcj_csa #(
      .N_IN (TreeOut + 2),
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
    if (tree_take[0]) acc_sum_x <= next_sum_x;
    if (tree_take[1]) acc_carry_x <= next_carry_x;
    if (tree_take[2]) acc_sum_y <= next_sum_y;
    if (tree_take[3]) acc_carry_y <= next_carry_y;
    if (tree_take[4]) begin
      acc_ht_sum <= next_ht_sum;
      acc_ht_carry <= next_ht_carry;
      acc_sat <= (!tree_first[4] && acc_sat) || tree_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      total_valid <= 1'b0;
    end else begin
      total_valid <= tree_take[0] && tree_last;
    end
  end

  // Hold the tag and the saturated-jet flag of the closed event
  logic [TAG_W-1:0] close_tag;
  logic close_sat;
  logic hold_sat;

  always_ff @(posedge clk) begin
    if (tree_take[0] && tree_last) close_tag <= tree_tag;
    if (total_valid) close_sat <= acc_sat;
  end

  // Copy the request valid for the CORDIC input selects of x and y
  logic resolve_valid;

  always_ff @(posedge clk) begin
    if (clear) begin
      resolve_valid <= 1'b0;
    end else begin
      resolve_valid <= total_valid;
    end
  end

  tcj_copies #(
      .COPIES(2),
      .CLEAR (1'b1)
  ) u_req_pick (
      .clk  (clk),
      .clear(clear),
      .d    (resolve_valid),
      .q    (req_pick)
  );

  // Resolve the event totals into the CORDIC request
  logic y_valid;
  logic ht_valid;
  logic x_zero;
  logic y_zero;
  logic ht_negative;
  logic ht_zero;
  logic [HtW-1:0] ht_value;

  tcj_sum_cpa #(
      .W(VEC_W)
  ) u_x_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (total_valid),
      .in_sum   (acc_sum_x),
      .in_carry (acc_carry_x),
      .out_valid(req_valid),
      .magnitude(req_ax),
      .negative (req_xneg),
      .zero     (x_zero)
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
      .magnitude(req_ay),
      .negative (req_yneg),
      .zero     (y_zero)
  );

  tcj_sum_cpa #(
      .W     (HtW),
      .SIGNED(1'b0)
  ) u_ht_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (total_valid),
      .in_sum   (acc_ht_sum),
      .in_carry (acc_ht_carry),
      .out_valid(ht_valid),
      .magnitude(ht_value),
      .negative (ht_negative),
      .zero     (ht_zero)
  );

  // Keep the saturation flag with the held sums, clear of the next event
  always_ff @(posedge clk) begin
    if (ht_valid) hold_sat <= close_sat;
  end

  // Only the x adder's valid and the positive HT sum are needed
  logic unused;
  assign unused = &{1'b0, y_valid, x_zero, y_zero, ht_negative, ht_zero};

  assign req_tag = close_tag;
  assign ht = (ht_value[HtW-1:SUM_HT_W] != '0) ? '1 : ht_value[SUM_HT_W-1:0];
  assign ht_sat = hold_sat || (ht_value[HtW-1:SUM_HT_W] != '0);

endmodule
