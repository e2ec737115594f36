// Total ET and missing ET vector from the strip stream

module tcj_sum_met
  import tcj_pkg::*;
#(
    parameter int VEC_W = 44
) (
    input logic clk,
    input logic clear,

    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [TAG_W-1:0] strip_tag,
    input cal_tower_t [N_PHI-1:0] strip_tower,

    output logic req_valid,
    output logic [TAG_W-1:0] req_tag,
    output logic [VEC_W-1:0] req_ax,
    output logic [VEC_W-1:0] req_ay,
    output logic req_xneg,
    output logic req_yneg,
    output logic [SUM_ET_W-1:0] et_total,
    output logic et_sat
);

  // Every build carries the tables of all three phi sizes but reads one
  /* verilator lint_off UNUSEDPARAM */
  `include "tcj_trig_tables.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Quarter = N_PHI / 4;
  localparam int Half = N_PHI / 2;
  localparam int FoldW = CET_W + 2;
  localparam int AccW = FoldW + ETA_BITS;
  localparam int HiW = AccW - 16;
  localparam int EtFull = CET_W + PHI_BITS + ETA_BITS;
  localparam int EtW = (EtFull > SUM_ET_W) ? EtFull : SUM_ET_W + 1;
  localparam int TableW = 16;
  localparam int StepBits = SUM_STEP_BITS;
  localparam int Steps = SUM_MET_STEPS;
  localparam int StepW = $clog2(Steps);

  // First-quadrant table entries by phi
  function automatic logic [TableW-1:0] cos_entry(input int p);
    if (N_PHI == 32) return COS_T_32[p%32];
    if (N_PHI == 64) return COS_T_64[p%64];
    return COS_T_128[p%128];
  endfunction

  function automatic logic [TableW-1:0] sin_entry(input int p);
    if (N_PHI == 32) return SIN_T_32[p%32];
    if (N_PHI == 64) return SIN_T_64[p%64];
    return SIN_T_128[p%128];
  endfunction

  // The column fold is exact only where the tables are mirror images
  function automatic bit tables_fold();
    for (int p = 0; p < Quarter; p++) begin
      if (cos_entry(Half - 1 - p) != -cos_entry(p)) return 1'b0;
      if (cos_entry(Half + p) != -cos_entry(p)) return 1'b0;
      if (cos_entry(N_PHI - 1 - p) != cos_entry(p)) return 1'b0;
      if (sin_entry(Half - 1 - p) != sin_entry(p)) return 1'b0;
      if (sin_entry(Half + p) != -sin_entry(p)) return 1'b0;
      if (sin_entry(N_PHI - 1 - p) != -sin_entry(p)) return 1'b0;
      if ((cos_entry(p) >> SUM_TABLE_BITS) != '0 || (sin_entry(p) >> SUM_TABLE_BITS) != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (N_PHI != 32 && N_PHI != 64 && N_PHI != 128) begin : g_check_phi
    $error("tcj_sum_met has phi tables for N_PHI 32, 64 and 128 only");
  end
  if (!tables_fold()) begin : g_check_fold
    $error("phi tables are not quadrant symmetric");
  end

  // Input strip
  logic in_valid;
  logic in_first;
  logic in_last;
  logic [TAG_W-1:0] in_tag;
  logic [N_PHI-1:0][CET_W-1:0] in_et;
  logic [N_PHI-1:0] in_sat;

  always_ff @(posedge clk) begin
    if (clear) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= strip_valid;
    end
  end

  // The strip registers load on every edge, qualified by the valid bit
  always_ff @(posedge clk) begin
    in_first <= strip_first;
    in_last  <= strip_last;
    in_tag   <= strip_tag;
    for (int p = 0; p < N_PHI; p++) begin
      in_et[p]  <= strip_tower[p].et;
      in_sat[p] <= strip_tower[p].sat;
    end
  end

  // Follow the event on the strip markers
  logic open;
  logic take;

  assign take = in_valid && (in_first || open);

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (in_valid) begin
      open <= take && !in_last;
    end
  end

  // Reduce the towers of a strip over a pipelined tree to two or three rows
  localparam int TreeLat = SUM_TREE_LAT;
  localparam int EtStage = (csa_levels(N_PHI) + TreeLat - 2) / TreeLat;
  localparam int EtLevels = EtStage * TreeLat;
  localparam int EtOut = csa_rows_after(N_PHI, EtLevels);

  if (EtStage > SUM_CSA_MAX || EtOut > 3 || TreeLat < 2) begin : g_check_et_tree
    $error("tcj_sum_met ET tree needs %0d levels per stage", EtStage);
  end

  logic [N_PHI-1:0][EtW-1:0] et_rows;
  logic [EtOut-1:0][EtW-1:0] et_tree;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) et_rows[p] = EtW'(in_et[p]);
  end

  tcj_csa #(
      .N_IN        (N_PHI),
      .WIDTH       (EtW),
      .LEVELS      (EtLevels),
      .STAGE_LEVELS(EtStage)
  ) u_et_tree (
      .clk    (clk),
      .rows   (et_rows),
      .reduced(et_tree)
  );

  // Carry the strip markers along the tree
  logic [1:0] et_take;
  logic [1:0] et_first;
  logic et_last;
  logic tree_sat;
  logic [TAG_W-1:0] tree_tag;

  tcj_sum_marks #(
      .DEPTH (TreeLat),
      .COPIES(2)
  ) u_et_marks (
      .clk      (clk),
      .clear    (clear),
      .take     (take),
      .first    (in_first),
      .last     (in_last),
      .sat      (|in_sat),
      .tag      (in_tag),
      .take_out (et_take),
      .first_out(et_first),
      .last_out (et_last),
      .sat_out  (tree_sat),
      .tag_out  (tree_tag)
  );

  // Accumulate the total ET in carry-save form
  logic [EtOut+1:0][EtW-1:0] et_acc_rows;
  logic [EtW-1:0] et_sum_next;
  logic [EtW-1:0] et_carry_next;
  logic [EtW-1:0] et_sum;
  logic [EtW-1:0] et_carry;
  logic sat_seen;
  logic et_closed;

  assign et_acc_rows[EtOut-1:0] = et_tree;
  assign et_acc_rows[EtOut] = et_first[0] ? '0 : et_sum;
  assign et_acc_rows[EtOut+1] = et_first[1] ? '0 : et_carry;

  tcj_csa #(
      .N_IN (EtOut + 2),
      .WIDTH(EtW)
  ) u_et_acc (
      .rows(et_acc_rows),
      .reduced({et_carry_next, et_sum_next})
  );

  always_ff @(posedge clk) begin
    if (et_take[0]) et_sum <= et_sum_next;
    if (et_take[1]) begin
      et_carry <= et_carry_next;
      sat_seen <= (!et_first[1] && sat_seen) || tree_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      et_closed <= 1'b0;
    end else begin
      et_closed <= et_take[0] && et_last;
    end
  end

  // Hold the event tag and saturation until the vectors resolve
  logic [TAG_W-1:0] close_tag;
  logic close_sat;

  always_ff @(posedge clk) begin
    if (et_take[0] && et_last) close_tag <= tree_tag;
    if (et_closed) close_sat <= sat_seen;
  end

  // Fold the four mirrored columns of each first-quadrant phi
  logic fold_valid;
  logic fold_first;
  logic fold_last;
  logic [Quarter-1:0][CET_W:0] fold_ad;
  logic [Quarter-1:0][CET_W:0] fold_bc;
  logic [Quarter-1:0][CET_W:0] fold_amd;
  logic [Quarter-1:0][CET_W:0] fold_bmc;

  always_ff @(posedge clk) begin
    if (clear) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    fold_first <= in_first;
    fold_last  <= in_last;
    for (int p = 0; p < Quarter; p++) begin
      fold_ad[p]  <= {1'b0, in_et[p]} + {1'b0, in_et[N_PHI-1-p]};
      fold_bc[p]  <= {1'b0, in_et[Half-1-p]} + {1'b0, in_et[Half+p]};
      fold_amd[p] <= {1'b0, in_et[p]} - {1'b0, in_et[N_PHI-1-p]};
      fold_bmc[p] <= {1'b0, in_et[Half-1-p]} - {1'b0, in_et[Half+p]};
    end
  end

  // Folded columns for x and y
  logic col_valid;
  logic col_first;
  logic col_last;
  logic [Quarter-1:0][FoldW-1:0] col_x;
  logic [Quarter-1:0][FoldW-1:0] col_y;

  always_ff @(posedge clk) begin
    if (clear) begin
      col_valid <= 1'b0;
    end else begin
      col_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    col_first <= fold_first;
    col_last  <= fold_last;
    for (int p = 0; p < Quarter; p++) begin
      col_x[p] <= {1'b0, fold_ad[p]} - {1'b0, fold_bc[p]};
      col_y[p] <= {fold_amd[p][CET_W], fold_amd[p]} + {fold_bmc[p][CET_W], fold_bmc[p]};
    end
  end

  // Accumulate over the event, low slice first and high slice a cycle later.
  // Each group of columns takes its own copy of the enables.
  localparam int LoLoads = 2 * (16 + 2);
  localparam int LoGroup = (SUM_FANOUT / LoLoads > 0) ? SUM_FANOUT / LoLoads : 1;
  localparam int HiGroup = (SUM_FANOUT / (2 * HiW) > 0) ? SUM_FANOUT / (2 * HiW) : 1;
  localparam int HoldGroup = (SUM_FANOUT / (2 * AccW) > 0) ? SUM_FANOUT / (2 * AccW) : 1;
  localparam int LoCopies = (Quarter + LoGroup - 1) / LoGroup;
  localparam int HiCopies = (Quarter + HiGroup - 1) / HiGroup;
  localparam int HoldCopies = (Quarter + HoldGroup - 1) / HoldGroup;

  logic [  LoCopies-1:0] lo_enable;
  logic [  LoCopies-1:0] lo_start;
  logic [  HiCopies-1:0] hi_enable;
  logic [  HiCopies-1:0] hi_start;
  logic [HoldCopies-1:0] hold_enable;

  tcj_copies #(
      .COPIES(LoCopies),
      .CLEAR (1'b1)
  ) u_lo_enable (
      .clk  (clk),
      .clear(clear),
      .d    (fold_valid),
      .q    (lo_enable)
  );

  tcj_copies #(
      .COPIES(LoCopies),
      .CLEAR (1'b1)
  ) u_lo_start (
      .clk  (clk),
      .clear(clear),
      .d    (fold_first),
      .q    (lo_start)
  );

  tcj_copies #(
      .COPIES(HiCopies),
      .CLEAR (1'b1)
  ) u_hi_start (
      .clk  (clk),
      .clear(clear),
      .d    (col_first),
      .q    (hi_start)
  );

  tcj_copies #(
      .COPIES(HiCopies),
      .CLEAR (1'b1)
  ) u_hi_enable (
      .clk  (clk),
      .clear(clear),
      .d    (col_valid),
      .q    (hi_enable)
  );

  tcj_copies #(
      .COPIES(HoldCopies),
      .CLEAR (1'b1)
  ) u_hold_enable (
      .clk  (clk),
      .clear(clear),
      .d    (col_valid && col_last),
      .q    (hold_enable)
  );

  logic lo_valid;
  logic lo_last;
  logic [Quarter-1:0][15:0] lo_x;
  logic [Quarter-1:0][15:0] lo_y;
  logic [Quarter-1:0] lo_x_carry;
  logic [Quarter-1:0] lo_y_carry;
  logic [Quarter-1:0] lo_x_sign;
  logic [Quarter-1:0] lo_y_sign;
  logic [Quarter-1:0][HiW-1:0] hi_x;
  logic [Quarter-1:0][HiW-1:0] hi_y;
  logic [Quarter-1:0][HiW-1:0] hi_x_next;
  logic [Quarter-1:0][HiW-1:0] hi_y_next;

  always_ff @(posedge clk) begin
    if (clear) begin
      lo_valid <= 1'b0;
    end else begin
      lo_valid <= col_valid;
    end
  end

  always_ff @(posedge clk) begin
    lo_last <= col_last;
  end

  for (genvar p = 0; p < Quarter; p++) begin : g_column
    always_ff @(posedge clk) begin
      if (lo_enable[p/LoGroup]) begin
        {lo_x_carry[p], lo_x[p]} <= 17'(lo_start[p/LoGroup] ? 16'b0 : lo_x[p]) + 17'(col_x[p][15:0]);
        {lo_y_carry[p], lo_y[p]} <= 17'(lo_start[p/LoGroup] ? 16'b0 : lo_y[p]) + 17'(col_y[p][15:0]);
        lo_x_sign[p] <= col_x[p][FoldW-1];
        lo_y_sign[p] <= col_y[p][FoldW-1];
      end
    end

    assign hi_x_next[p] = (hi_start[p/HiGroup] ? '0 : hi_x[p]) + {HiW{lo_x_sign[p]}}
        + HiW'(lo_x_carry[p]);
    assign hi_y_next[p] = (hi_start[p/HiGroup] ? '0 : hi_y[p]) + {HiW{lo_y_sign[p]}}
        + HiW'(lo_y_carry[p]);

    always_ff @(posedge clk) begin
      if (hi_enable[p/HiGroup]) begin
        hi_x[p] <= hi_x_next[p];
        hi_y[p] <= hi_y_next[p];
      end
    end
  end

  // Hold the column sums of the closed event for the multiplier, which the
  // next event's strips can no longer reach
  logic capture;
  logic [Quarter-1:0][AccW-1:0] hold_x;
  logic [Quarter-1:0][AccW-1:0] hold_y;

  assign capture = lo_valid && lo_last;

  for (genvar p = 0; p < Quarter; p++) begin : g_hold
    always_ff @(posedge clk) begin
      if (hold_enable[p/HoldGroup]) begin
        hold_x[p] <= {hi_x_next[p], lo_x[p]};
        hold_y[p] <= {hi_y_next[p], lo_y[p]};
      end
    end
  end

  // Table bits of one multiplier step, by column
  function automatic logic [Quarter-1:0][StepBits-1:0] step_mask(input bit use_sin, input int step);
    logic [TableW-1:0] entry;
    for (int p = 0; p < Quarter; p++) begin
      entry = use_sin ? sin_entry(p) : cos_entry(p);
      for (int j = 0; j < StepBits; j++) begin
        step_mask[p][j] = (StepBits * step + j < TableW) ? entry[StepBits*step+j] : 1'b0;
      end
    end
  endfunction

  function automatic logic [Steps-1:0][Quarter-1:0][StepBits-1:0] mask_table(input bit use_sin);
    for (int t = 0; t < Steps; t++) mask_table[t] = step_mask(use_sin, t);
  endfunction

  localparam logic [Steps-1:0][Quarter-1:0][StepBits-1:0] MaskX = mask_table(1'b0);
  localparam logic [Steps-1:0][Quarter-1:0][StepBits-1:0] MaskY = mask_table(1'b1);

  if (StepBits * Steps < SUM_TABLE_BITS || Steps + 2 >= N_ETA) begin : g_check_steps
    $error("tcj_sum_met multiplier takes %0d steps", Steps);
  end

  // Step through the table bits, top bits first
  logic mul_valid;
  logic mul_first;
  logic [StepW-1:0] step;
  logic [StepW-1:0] step_next;
  logic [Quarter-1:0][StepBits-1:0] mask_x;
  logic [Quarter-1:0][StepBits-1:0] mask_y;

  assign step_next = capture ? StepW'(Steps - 1) : (step == '0) ? '0 : step - 1'b1;

  always_ff @(posedge clk) begin
    if (clear) begin
      mul_valid <= 1'b0;
    end else if (capture) begin
      mul_valid <= 1'b1;
    end else if (step == '0) begin
      mul_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    mul_first <= capture;
    step <= step_next;
    mask_x <= MaskX[step_next];
    mask_y <= MaskY[step_next];
  end

  // Form the rows of the held columns that this step's table bits select
  localparam int MulRows = Quarter * StepBits;
  localparam int MulLevels = (csa_levels(MulRows) + 1) / 2;
  localparam int MulOut = csa_rows_after(MulRows, MulLevels);

  if (MulLevels > SUM_CSA_MAX || csa_levels(MulOut + 2) > SUM_CSA_MAX) begin : g_check_mul_tree
    $error("tcj_sum_met multiplier tree needs %0d levels per stage", MulLevels);
  end

  logic [MulRows-1:0][VEC_W-1:0] mul_rows_x;
  logic [MulRows-1:0][VEC_W-1:0] mul_rows_y;
  logic [ MulOut-1:0][VEC_W-1:0] part_x;
  logic [ MulOut-1:0][VEC_W-1:0] part_y;

  for (genvar p = 0; p < Quarter; p++) begin : g_mul_row
    for (genvar j = 0; j < StepBits; j++) begin : g_bit
      assign mul_rows_x[p*StepBits+j] = mask_x[p][j] ? VEC_W'(signed'(hold_x[p])) << j : '0;
      assign mul_rows_y[p*StepBits+j] = mask_y[p][j] ? VEC_W'(signed'(hold_y[p])) << j : '0;
    end
  end

  tcj_csa #(
      .N_IN        (MulRows),
      .WIDTH       (VEC_W),
      .LEVELS      (MulLevels),
      .STAGE_LEVELS(MulLevels)
  ) u_mul_x (
      .clk    (clk),
      .rows   (mul_rows_x),
      .reduced(part_x)
  );

  tcj_csa #(
      .N_IN        (MulRows),
      .WIDTH       (VEC_W),
      .LEVELS      (MulLevels),
      .STAGE_LEVELS(MulLevels)
  ) u_mul_y (
      .clk    (clk),
      .rows   (mul_rows_y),
      .reduced(part_y)
  );

  logic part_valid;
  logic [3:0] part_first;
  logic part_last;

  always_ff @(posedge clk) begin
    if (clear) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    part_last <= (step == '0);
  end

  // Give each running row its own copy of the first-step mark
  tcj_copies #(
      .COPIES(4),
      .CLEAR (1'b1)
  ) u_part_first (
      .clk  (clk),
      .clear(clear),
      .d    (mul_first),
      .q    (part_first)
  );

  // Shift the running vectors up by one step and add the step's rows
  logic [MulOut+1:0][VEC_W-1:0] vec_rows_x;
  logic [MulOut+1:0][VEC_W-1:0] vec_rows_y;
  logic [VEC_W-1:0] vec_sum_next_x;
  logic [VEC_W-1:0] vec_carry_next_x;
  logic [VEC_W-1:0] vec_sum_next_y;
  logic [VEC_W-1:0] vec_carry_next_y;
  logic vec_valid;
  logic [VEC_W-1:0] vec_sum_x;
  logic [VEC_W-1:0] vec_carry_x;
  logic [VEC_W-1:0] vec_sum_y;
  logic [VEC_W-1:0] vec_carry_y;

  assign vec_rows_x[MulOut-1:0] = part_x;
  assign vec_rows_x[MulOut] = part_first[0] ? '0 : vec_sum_x << StepBits;
  assign vec_rows_x[MulOut+1] = part_first[1] ? '0 : vec_carry_x << StepBits;
  assign vec_rows_y[MulOut-1:0] = part_y;
  assign vec_rows_y[MulOut] = part_first[2] ? '0 : vec_sum_y << StepBits;
  assign vec_rows_y[MulOut+1] = part_first[3] ? '0 : vec_carry_y << StepBits;

  tcj_csa #(
      .N_IN (MulOut + 2),
      .WIDTH(VEC_W)
  ) u_vec_x (
      .rows(vec_rows_x),
      .reduced({vec_carry_next_x, vec_sum_next_x})
  );

  tcj_csa #(
      .N_IN (MulOut + 2),
      .WIDTH(VEC_W)
  ) u_vec_y (
      .rows(vec_rows_y),
      .reduced({vec_carry_next_y, vec_sum_next_y})
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      vec_valid <= 1'b0;
    end else begin
      vec_valid <= part_valid && part_last;
    end
  end

  // The running vectors load on every edge and are read only after the last step
  always_ff @(posedge clk) begin
    vec_sum_x   <= vec_sum_next_x;
    vec_carry_x <= vec_carry_next_x;
    vec_sum_y   <= vec_sum_next_y;
    vec_carry_y <= vec_carry_next_y;
  end

  // Resolve the vectors and the total ET
  logic x_valid;
  logic y_valid;
  logic et_valid;
  logic [VEC_W-1:0] x_magnitude;
  logic [VEC_W-1:0] y_magnitude;
  logic x_negative;
  logic y_negative;
  logic x_zero;
  logic y_zero;
  logic [EtW-1:0] et_value;
  logic et_negative;
  logic et_zero;

  tcj_sum_cpa #(
      .W(VEC_W)
  ) u_x_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (vec_valid),
      .in_sum   (vec_sum_x),
      .in_carry (vec_carry_x),
      .out_valid(x_valid),
      .magnitude(x_magnitude),
      .negative (x_negative),
      .zero     (x_zero)
  );

  tcj_sum_cpa #(
      .W(VEC_W)
  ) u_y_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (vec_valid),
      .in_sum   (vec_sum_y),
      .in_carry (vec_carry_y),
      .out_valid(y_valid),
      .magnitude(y_magnitude),
      .negative (y_negative),
      .zero     (y_zero)
  );

  tcj_sum_cpa #(
      .W     (EtW),
      .SIGNED(1'b0)
  ) u_et_cpa (
      .clk      (clk),
      .clear    (clear),
      .in_valid (et_closed),
      .in_sum   (et_sum),
      .in_carry (et_carry),
      .out_valid(et_valid),
      .magnitude(et_value),
      .negative (et_negative),
      .zero     (et_zero)
  );

  // Only the x adder's valid and the positive ET sum are needed
  logic unused;
  assign unused = &{1'b0, y_valid, et_valid, et_negative, et_zero};

  // Magnitudes and signs, with the sums negated: X = -sum(c cos)
  always_ff @(posedge clk) begin
    if (clear) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= x_valid;
    end
  end

  logic resolve_valid;
  logic [2:0] req_enable;

  always_ff @(posedge clk) begin
    if (clear) begin
      resolve_valid <= 1'b0;
    end else begin
      resolve_valid <= vec_valid;
    end
  end

  tcj_copies #(
      .COPIES(3),
      .CLEAR (1'b1)
  ) u_req_enable (
      .clk  (clk),
      .clear(clear),
      .d    (resolve_valid),
      .q    (req_enable)
  );

  always_ff @(posedge clk) begin
    if (req_enable[0]) req_ax <= x_magnitude;
    if (req_enable[1]) req_ay <= y_magnitude;
    if (req_enable[2]) begin
      req_tag  <= close_tag;
      req_xneg <= !x_negative && !x_zero;
      req_yneg <= !y_negative && !y_zero;
      et_total <= (et_value[EtW-1:SUM_ET_W] != '0) ? '1 : et_value[SUM_ET_W-1:0];
      et_sat   <= close_sat || (et_value[EtW-1:SUM_ET_W] != '0);
    end
  end

endmodule
