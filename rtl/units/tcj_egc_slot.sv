// e/gamma and tau cluster of one seed slot

module tcj_egc_slot
  import tcj_pkg::*;
(
    input logic clk,

    // Peak taken by the slot at its even or odd phi, at most one of the two,
    // unregistered from the seed stage
    input logic [1:0] seed,

    // Cluster rows -1..1 at indices 1..3 and columns slot phi -2..+3 at 1..6, with
    // the tower tests already limited to the event, one stage later
    input logic [1:0] eg_pass,
    input logic [1:0] em,
    input logic [3:1][6:1] in_eg,
    input logic [3:1][6:1] in_tau,

    // Tower values of the same window, two stages later
    input logic [3:1][6:1][CET_W-1:0] et,
    input logic [3:1][6:1] sat,

    // 5x5 and 5x7 window sums around the seed, carry-save, four stages later
    input logic [1:0][EGC_BOX5_W-1:0] box5,
    input logic [1:0][EGC_BOX7_W-1:0] box7,

    // Isolation thresholds of the event's bank, three stages later
    input logic [15:0] eg_iso_base,
    input logic [ 7:0] eg_iso_slope,
    input logic [15:0] tau_iso_base,
    input logic [ 7:0] tau_iso_slope,

    output logic out_eg_valid,
    output logic out_em,
    output logic [OBJ_ET_W-1:0] out_eg_et,
    output logic out_eg_iso,
    output logic out_eg_sat,
    output logic [OBJ_ET_W-1:0] out_tau_et,
    output logic out_tau_iso,
    output logic out_tau_sat
);

  // Cluster sums stay below 2^TreeW and are exact in carry-save form at that width,
  // because every row is positive. The margin is kept modulo 2^30.
  localparam int TreeW = EGC_CLUSTER_W;
  localparam int SumW = 30;
  localparam int EgRows = 11;
  localparam int TauRows = 15;
  localparam int FirstLevels = 2;
  localparam int EgMid = csa_rows_after(EgRows, FirstLevels);
  localparam int TauMid = csa_rows_after(TauRows, FirstLevels);
  localparam int SecondLevels = 4;

  if (csa_levels(EgMid) > SecondLevels || csa_levels(TauMid) > SecondLevels) begin : g_tree_check
    $error("tcj_egc_slot: the cluster trees must end in two rows after two stages");
  end

  // Register the seed in the slot, so that each copy drives only its own slot
  logic [1:0] seed_q;

  always_ff @(posedge clk) begin
    seed_q <= seed;
  end

  // Cluster members around each candidate, rows -1..1 and offsets -2..2 at indices
  // 1..3 and 1..5. e/gamma: 3x3 above threshold, grown to (0, +-2) through (0, +-1).
  // Tau: the same in all three rows.
  logic [1:0][3:1][5:1] eg_members;
  logic [1:0][3:1][5:1] tau_members;
  logic [1:0][3:1][5:1] eg_take;
  logic [1:0][3:1][5:1] tau_take;

  for (genvar a = 0; a < 2; a++) begin : g_align
    logic [3:1][5:1] eg_member;
    logic [3:1][5:1] tau_member;

    always_comb begin
      eg_member  = '0;
      tau_member = '0;
      for (int r = 1; r <= 3; r++) begin
        for (int d = 2; d <= 4; d++) begin
          eg_member[r][d]  = in_eg[r][d+a];
          tau_member[r][d] = in_tau[r][d+a];
        end
        tau_member[r][5] = in_tau[r][5+a] && in_tau[r][4+a];
        tau_member[r][1] = in_tau[r][1+a] && in_tau[r][2+a];
      end
      eg_member[2][5]  = in_eg[2][5+a] && in_eg[2][4+a];
      eg_member[2][1]  = in_eg[2][1+a] && in_eg[2][2+a];
      eg_member[2][3]  = 1'b1;
      tau_member[2][3] = 1'b1;
    end

    assign eg_members[a]  = eg_member;
    assign tau_members[a] = tau_member;
  end

  // Register the members of the seed's clusters, so that the seed's fanout
  // and the membership logic stay out of the first tree stage
  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      eg_take[a]  <= eg_members[a] & {15{seed_q[a]}};
      tau_take[a] <= tau_members[a] & {15{seed_q[a]}};
    end
  end

  // Select and gate each tower in one AND-OR on its registered member bits
  logic [3:1][5:1][CET_W-1:0] eg_value;
  logic [3:1][5:1][CET_W-1:0] tau_value;

  always_comb begin
    for (int r = 1; r <= 3; r++) begin
      for (int d = 1; d <= 5; d++) begin
        eg_value[r][d] = (eg_take[0][r][d] ? et[r][d] : '0) | (eg_take[1][r][d] ? et[r][d+1] : '0);
        tau_value[r][d] = (tau_take[0][r][d] ? et[r][d] : '0) | (tau_take[1][r][d] ? et[r][d+1] : '0);
      end
    end
  end

  logic [ EgRows-1:0][TreeW-1:0] eg_rows;
  logic [TauRows-1:0][TreeW-1:0] tau_rows;

  always_comb begin
    for (int r = 1; r <= 3; r++) begin
      for (int d = 2; d <= 4; d++) eg_rows[3*(r-1)+d-2] = TreeW'(eg_value[r][d]);
      for (int d = 1; d <= 5; d++) tau_rows[5*(r-1)+d-1] = TreeW'(tau_value[r][d]);
    end
    eg_rows[9]  = TreeW'(eg_value[2][1]);
    eg_rows[10] = TreeW'(eg_value[2][5]);
  end

  // Saturated members
  logic eg_sat;
  logic tau_sat;

  always_comb begin
    eg_sat  = 1'b0;
    tau_sat = 1'b0;
    for (int r = 1; r <= 3; r++) begin
      for (int d = 1; d <= 5; d++) begin
        eg_sat = eg_sat || (eg_take[0][r][d] && sat[r][d]) || (eg_take[1][r][d] && sat[r][d+1]);
        tau_sat = tau_sat || (tau_take[0][r][d] && sat[r][d]) || (tau_take[1][r][d] && sat[r][d+1]);
      end
    end
  end

  // Carry the candidate bits and the saturation flags to the output register
  localparam int Marks = 2;
  localparam int Delay = 5;

  logic [Delay:1][Marks-1:0] marks_q;
  logic [Delay:2][1:0] sat_q;
  logic eg_valid_q;
  logic em_q;
  logic eg_sat_q;
  logic tau_sat_q;

  assign {eg_valid_q, em_q} = marks_q[Delay];
  assign {eg_sat_q, tau_sat_q} = sat_q[Delay];

  always_ff @(posedge clk) begin
    marks_q[1] <= {|(seed_q & eg_pass), em[seed_q[1]]};
    sat_q[2]   <= {eg_sat, tau_sat};
    for (int k = 2; k <= Delay; k++) marks_q[k] <= marks_q[k-1];
    for (int k = 3; k <= Delay; k++) sat_q[k] <= sat_q[k-1];
  end

  // Reduce the cluster sums over two stages, the first after two levels
  logic [ EgMid-1:0][TreeW-1:0] eg_mid_next;
  logic [ EgMid-1:0][TreeW-1:0] eg_mid;
  logic [TauMid-1:0][TreeW-1:0] tau_mid_next;
  logic [TauMid-1:0][TreeW-1:0] tau_mid;

  tcj_csa #(
      .N_IN  (EgRows),
      .WIDTH (TreeW),
      .LEVELS(FirstLevels)
  ) u_eg_first (
      .rows(eg_rows),
      .reduced(eg_mid_next)
  );

  tcj_csa #(
      .N_IN  (TauRows),
      .WIDTH (TreeW),
      .LEVELS(FirstLevels)
  ) u_tau_first (
      .rows(tau_rows),
      .reduced(tau_mid_next)
  );

  always_ff @(posedge clk) begin
    eg_mid  <= eg_mid_next;
    tau_mid <= tau_mid_next;
  end

  logic [1:0][TreeW-1:0] eg_e_next;
  logic [1:0][TreeW-1:0] tau_e_next;
  logic [1:0][TreeW-1:0] eg_e;
  logic [1:0][TreeW-1:0] tau_e;

  tcj_csa #(
      .N_IN (EgMid),
      .WIDTH(TreeW)
  ) u_eg_second (
      .rows(eg_mid),
      .reduced(eg_e_next)
  );

  tcj_csa #(
      .N_IN (TauMid),
      .WIDTH(TreeW)
  ) u_tau_second (
      .rows(tau_mid),
      .reduced(tau_e_next)
  );

  always_ff @(posedge clk) begin
    eg_e  <= eg_e_next;
    tau_e <= tau_e_next;
  end

  // Hold the isolation thresholds in every slot, so that each margin tree
  // starts at its own registers rather than at one select for all slots
  logic [15:0] eg_base_q;
  logic [ 7:0] eg_slope_q;
  logic [15:0] tau_base_q;
  logic [ 7:0] tau_slope_q;

  always_ff @(posedge clk) begin
    eg_base_q   <= eg_iso_base;
    eg_slope_q  <= eg_iso_slope;
    tau_base_q  <= tau_iso_base;
    tau_slope_q <= tau_iso_slope;
  end

  // Isolated when E * slope + 256 * (base - I) >= 0, which is
  // I <= base + ((E * slope) >> 8) without the division. I is the window sum less E.
  logic [SumW-1:0] eg_m_sum;
  logic [SumW-1:0] eg_m_carry;
  logic [SumW-1:0] tau_m_sum;
  logic [SumW-1:0] tau_m_carry;

  tcj_egc_margin #(
      .W(SumW)
  ) u_eg_margin (
      .clk      (clk),
      .e_sum    (SumW'(eg_e[0])),
      .e_carry  (SumW'(eg_e[1])),
      .box_sum  (SumW'(box5[0])),
      .box_carry(SumW'(box5[1])),
      .base     (eg_base_q),
      .slope    (eg_slope_q),
      .m_sum    (eg_m_sum),
      .m_carry  (eg_m_carry)
  );

  tcj_egc_margin #(
      .W(SumW)
  ) u_tau_margin (
      .clk      (clk),
      .e_sum    (SumW'(tau_e[0])),
      .e_carry  (SumW'(tau_e[1])),
      .box_sum  (SumW'(box7[0])),
      .box_carry(SumW'(box7[1])),
      .base     (tau_base_q),
      .slope    (tau_slope_q),
      .m_sum    (tau_m_sum),
      .m_carry  (tau_m_carry)
  );

  // Add the low slice of each cluster energy
  logic [16:0] eg_e_low;
  logic [16:0] tau_e_low;
  logic [TreeW-1:16] eg_e_high_sum;
  logic [TreeW-1:16] eg_e_high_carry;
  logic [TreeW-1:16] tau_e_high_sum;
  logic [TreeW-1:16] tau_e_high_carry;

  always_ff @(posedge clk) begin
    eg_e_low <= {1'b0, eg_e[0][15:0]} + {1'b0, eg_e[1][15:0]};
    tau_e_low <= {1'b0, tau_e[0][15:0]} + {1'b0, tau_e[1][15:0]};
    eg_e_high_sum <= eg_e[0][TreeW-1:16];
    eg_e_high_carry <= eg_e[1][TreeW-1:16];
    tau_e_high_sum <= tau_e[0][TreeW-1:16];
    tau_e_high_carry <= tau_e[1][TreeW-1:16];
  end

  // Add the high slice
  // Cluster energies are below 2^19, so only three high bits matter, and the rounding
  // drops the three low bits.
  logic unused;
  logic [2:0] eg_e_high;
  logic [2:0] tau_e_high;
  logic [15:3] eg_e_low_r;
  logic [15:3] tau_e_low_r;

  assign unused = &{1'b0, eg_e_low[2:0], tau_e_low[2:0]};

  always_ff @(posedge clk) begin
    eg_e_high   <= 3'(eg_e_high_sum + eg_e_high_carry + (TreeW - 16)'(eg_e_low[16]));
    tau_e_high  <= 3'(tau_e_high_sum + tau_e_high_carry + (TreeW - 16)'(tau_e_low[16]));
    eg_e_low_r  <= eg_e_low[15:3];
    tau_e_low_r <= tau_e_low[15:3];
  end

  // Round the energies and take the margin signs
  // Object ET (E + 8) >> 4 is formed as ((E >> 3) + 1) >> 1. The sign needs only the carry
  // into the top bit of the margin, a compare rather than a sum.
  logic [15:0] eg_e_div8;
  logic [15:0] tau_e_div8;
  logic [OBJ_ET_W-1:0] eg_round;
  logic [OBJ_ET_W-1:0] tau_round;
  logic [SumW-1:0] eg_margin;
  logic [SumW-1:0] tau_margin;

  assign eg_e_div8  = {eg_e_high, eg_e_low_r};
  assign tau_e_div8 = {tau_e_high, tau_e_low_r};
  assign eg_round   = OBJ_ET_W'(({1'b0, eg_e_div8} + 17'd1) >> 1);
  assign tau_round  = OBJ_ET_W'(({1'b0, tau_e_div8} + 17'd1) >> 1);
  assign eg_margin  = eg_m_sum + eg_m_carry;
  assign tau_margin = tau_m_sum + tau_m_carry;

  always_ff @(posedge clk) begin
    out_eg_valid <= eg_valid_q;
    out_em <= em_q;
    out_eg_sat <= eg_sat_q;
    out_tau_sat <= tau_sat_q;
    out_eg_et <= eg_sat_q ? OBJ_ET_MAX : eg_round;
    out_tau_et <= tau_sat_q ? OBJ_ET_MAX : tau_round;
    out_eg_iso <= !eg_margin[SumW-1];
    out_tau_iso <= !tau_margin[SumW-1];
  end

endmodule
