// e/gamma and tau cluster of one seed slot

module tcj_egc_slot
  import tcj_pkg::*;
(
    input logic clk,

    // Seed candidates at the even and odd phi of the slot
    input logic [1:0] seed,
    input logic [1:0] eg_pass,
    input logic [1:0] em,

    // Window rows -2..2, columns slot phi -3..+4
    input logic [4:0][7:0][CET_W-1:0] et,
    input logic [4:0][7:0] sat,
    input logic [2:0][7:0] in_eg,
    input logic [2:0][7:0] in_tau,

    // Isolation thresholds of the event's bank, two stages later
    input logic [15:0] eg_iso_base,
    input logic [ 7:0] eg_iso_slope,
    input logic [15:0] tau_iso_base,
    input logic [ 7:0] tau_iso_slope,

    output logic out_seed,
    output logic out_odd,
    output logic out_eg_valid,
    output logic out_em,
    output logic [OBJ_ET_W-1:0] out_eg_et,
    output logic out_eg_iso,
    output logic out_eg_sat,
    output logic [OBJ_ET_W-1:0] out_tau_et,
    output logic out_tau_iso,
    output logic out_tau_sat
);

  // Cluster and annulus sums stay below 2^21 and are exact in carry-save form at that
  // width, because every row is positive. The margin is kept modulo 2^30.
  localparam int TreeW = 21;
  localparam int SumW = 30;
  localparam int EgRows = 25;
  localparam int TauRows = 35;
  localparam int TreeStage = 4;

  localparam int EgLevels = csa_levels(EgRows);
  localparam int TauLevels = csa_levels(TauRows);

  if (EgLevels <= TreeStage || EgLevels >= 2 * TreeStage || TauLevels != 2 * TreeStage) begin : g_tree_check
    $error("tcj_egc_slot: the cluster trees must end in two rows after two stages");
  end

  // Centre the window on the seed, offsets -3..3
  logic odd;
  logic [4:0][6:0][CET_W-1:0] win;
  logic [4:0][6:0] win_sat;
  logic [2:0][6:0] win_eg;
  logic [2:0][6:0] win_tau;

  assign odd = seed[1];

  always_comb begin
    for (int d = 0; d < 7; d++) begin
      for (int r = 0; r < 5; r++) begin
        win[r][d] = odd ? et[r][d+1] : et[r][d];
        win_sat[r][d] = odd ? sat[r][d+1] : sat[r][d];
      end
      for (int r = 0; r < 3; r++) begin
        win_eg[r][d]  = odd ? in_eg[r][d+1] : in_eg[r][d];
        win_tau[r][d] = odd ? in_tau[r][d+1] : in_tau[r][d];
      end
    end
  end

  // Split the window into cluster and annulus
  logic [EgRows-1:0][TreeW-1:0] eg_in_rows;
  logic [EgRows-1:0][TreeW-1:0] eg_out_rows;
  logic [TauRows-1:0][TreeW-1:0] tau_in_rows;
  logic [TauRows-1:0][TreeW-1:0] tau_out_rows;
  logic [EgRows-1:0] eg_sat_rows;
  logic [TauRows-1:0] tau_sat_rows;
  logic [4:0][6:0] eg_member;
  logic [4:0][6:0] tau_member;

  // e/gamma: 3x3 above threshold, grown to (0, +-2) through (0, +-1).
  // Tau: the same in all three rows.
  always_comb begin
    eg_member  = '0;
    tau_member = '0;
    for (int r = 1; r <= 3; r++) begin
      for (int d = 2; d <= 4; d++) begin
        eg_member[r][d]  = win_eg[r-1][d];
        tau_member[r][d] = win_tau[r-1][d];
      end
      tau_member[r][5] = win_tau[r-1][5] && win_tau[r-1][4];
      tau_member[r][1] = win_tau[r-1][1] && win_tau[r-1][2];
    end
    eg_member[2][5]  = win_eg[1][5] && win_eg[1][4];
    eg_member[2][1]  = win_eg[1][1] && win_eg[1][2];
    eg_member[2][3]  = 1'b1;
    tau_member[2][3] = 1'b1;
  end

  always_comb begin
    for (int r = 0; r < 5; r++) begin
      for (int d = 0; d < 5; d++) begin
        eg_in_rows[5*r+d]  = eg_member[r][d+1] ? TreeW'(win[r][d+1]) : '0;
        eg_out_rows[5*r+d] = eg_member[r][d+1] ? '0 : TreeW'(win[r][d+1]);
        eg_sat_rows[5*r+d] = eg_member[r][d+1] && win_sat[r][d+1];
      end
      for (int d = 0; d < 7; d++) begin
        tau_in_rows[7*r+d]  = tau_member[r][d] ? TreeW'(win[r][d]) : '0;
        tau_out_rows[7*r+d] = tau_member[r][d] ? '0 : TreeW'(win[r][d]);
        tau_sat_rows[7*r+d] = tau_member[r][d] && win_sat[r][d];
      end
    end
  end

  // Carry flags and candidate bits to the output register
  localparam int Flags = 6;
  localparam int Delay = 4;

  logic [Flags-1:0] flags_0;
  logic [Delay:1][Flags-1:0] flags_q;
  logic seed_q;
  logic odd_q;
  logic eg_valid_q;
  logic em_q;
  logic eg_sat_q;
  logic tau_sat_q;

  assign flags_0 = {|seed, odd, |(seed & eg_pass), em[odd], |eg_sat_rows, |tau_sat_rows};
  assign {seed_q, odd_q, eg_valid_q, em_q, eg_sat_q, tau_sat_q} = flags_q[Delay];

  always_ff @(posedge clk) begin
    flags_q[1] <= flags_0;
    for (int k = 2; k <= Delay; k++) flags_q[k] <= flags_q[k-1];
  end

  // Reduce cluster and annulus sums over two stages
  // The 35-row trees register after levels four and eight, the 25-row trees after level
  // four and here after level seven.
  logic [1:0][TreeW-1:0] eg_e_next;
  logic [1:0][TreeW-1:0] eg_i_next;
  logic [1:0][TreeW-1:0] eg_e;
  logic [1:0][TreeW-1:0] eg_i;
  logic [1:0][TreeW-1:0] tau_e;
  logic [1:0][TreeW-1:0] tau_i;

  tcj_csa #(
      .N_IN(EgRows),
      .WIDTH(TreeW),
      .STAGE_LEVELS(TreeStage)
  ) u_eg_e (
      .clk(clk),
      .rows(eg_in_rows),
      .reduced(eg_e_next)
  );

  tcj_csa #(
      .N_IN(EgRows),
      .WIDTH(TreeW),
      .STAGE_LEVELS(TreeStage)
  ) u_eg_i (
      .clk(clk),
      .rows(eg_out_rows),
      .reduced(eg_i_next)
  );

  tcj_csa #(
      .N_IN(TauRows),
      .WIDTH(TreeW),
      .STAGE_LEVELS(TreeStage)
  ) u_tau_e (
      .clk(clk),
      .rows(tau_in_rows),
      .reduced(tau_e)
  );

  tcj_csa #(
      .N_IN(TauRows),
      .WIDTH(TreeW),
      .STAGE_LEVELS(TreeStage)
  ) u_tau_i (
      .clk(clk),
      .rows(tau_out_rows),
      .reduced(tau_i)
  );

  always_ff @(posedge clk) begin
    eg_e <= eg_e_next;
    eg_i <= eg_i_next;
  end

  // Isolated when E * slope + 256 * (base - I) >= 0, which is
  // I <= base + ((E * slope) >> 8) without the division
  logic [SumW-1:0] eg_m_sum;
  logic [SumW-1:0] eg_m_carry;
  logic [SumW-1:0] tau_m_sum;
  logic [SumW-1:0] tau_m_carry;

  tcj_egc_margin #(
      .W(SumW)
  ) u_eg_margin (
      .clk    (clk),
      .e_sum  (SumW'(eg_e[0])),
      .e_carry(SumW'(eg_e[1])),
      .i_sum  (SumW'(eg_i[0])),
      .i_carry(SumW'(eg_i[1])),
      .base   (eg_iso_base),
      .slope  (eg_iso_slope),
      .m_sum  (eg_m_sum),
      .m_carry(eg_m_carry)
  );

  tcj_egc_margin #(
      .W(SumW)
  ) u_tau_margin (
      .clk    (clk),
      .e_sum  (SumW'(tau_e[0])),
      .e_carry(SumW'(tau_e[1])),
      .i_sum  (SumW'(tau_i[0])),
      .i_carry(SumW'(tau_i[1])),
      .base   (tau_iso_base),
      .slope  (tau_iso_slope),
      .m_sum  (tau_m_sum),
      .m_carry(tau_m_carry)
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
    out_seed <= seed_q;
    out_odd <= odd_q;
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
