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

    // Isolation thresholds of the event's bank, one stage later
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

  // Sums are kept modulo 2^30, wide enough for the signed isolation margin
  localparam int SumW = 30;
  localparam int EgRows = 25;
  localparam int TauRows = 35;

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
  logic [EgRows-1:0][SumW-1:0] eg_in_rows;
  logic [EgRows-1:0][SumW-1:0] eg_out_rows;
  logic [TauRows-1:0][SumW-1:0] tau_in_rows;
  logic [TauRows-1:0][SumW-1:0] tau_out_rows;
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
        eg_in_rows[5*r+d]  = eg_member[r][d+1] ? SumW'(win[r][d+1]) : '0;
        eg_out_rows[5*r+d] = eg_member[r][d+1] ? '0 : SumW'(win[r][d+1]);
        eg_sat_rows[5*r+d] = eg_member[r][d+1] && win_sat[r][d+1];
      end
      for (int d = 0; d < 7; d++) begin
        tau_in_rows[7*r+d]  = tau_member[r][d] ? SumW'(win[r][d]) : '0;
        tau_out_rows[7*r+d] = tau_member[r][d] ? '0 : SumW'(win[r][d]);
        tau_sat_rows[7*r+d] = tau_member[r][d] && win_sat[r][d];
      end
    end
  end

  logic eg_sat_any;
  logic tau_sat_any;

  assign eg_sat_any  = |eg_sat_rows;
  assign tau_sat_any = |tau_sat_rows;

  // Carry-save sums of cluster and annulus
  logic [SumW-1:0] eg_e_sum_next;
  logic [SumW-1:0] eg_e_carry_next;
  logic [SumW-1:0] eg_i_sum_next;
  logic [SumW-1:0] eg_i_carry_next;
  logic [SumW-1:0] tau_e_sum_next;
  logic [SumW-1:0] tau_e_carry_next;
  logic [SumW-1:0] tau_i_sum_next;
  logic [SumW-1:0] tau_i_carry_next;

  tcj_csa #(
      .N_IN (EgRows),
      .WIDTH(SumW)
  ) u_eg_e (
      .rows(eg_in_rows),
      .reduced({eg_e_carry_next, eg_e_sum_next})
  );

  tcj_csa #(
      .N_IN (EgRows),
      .WIDTH(SumW)
  ) u_eg_i (
      .rows(eg_out_rows),
      .reduced({eg_i_carry_next, eg_i_sum_next})
  );

  tcj_csa #(
      .N_IN (TauRows),
      .WIDTH(SumW)
  ) u_tau_e (
      .rows(tau_in_rows),
      .reduced({tau_e_carry_next, tau_e_sum_next})
  );

  tcj_csa #(
      .N_IN (TauRows),
      .WIDTH(SumW)
  ) u_tau_i (
      .rows(tau_out_rows),
      .reduced({tau_i_carry_next, tau_i_sum_next})
  );

  logic [2:0] seed_pipe;
  logic [2:0] odd_pipe;
  logic [2:0] eg_valid_pipe;
  logic [2:0] em_pipe;
  logic [2:0] eg_sat_pipe;
  logic [2:0] tau_sat_pipe;
  logic [SumW-1:0] eg_e_sum;
  logic [SumW-1:0] eg_e_carry;
  logic [SumW-1:0] eg_i_sum;
  logic [SumW-1:0] eg_i_carry;
  logic [SumW-1:0] tau_e_sum;
  logic [SumW-1:0] tau_e_carry;
  logic [SumW-1:0] tau_i_sum;
  logic [SumW-1:0] tau_i_carry;

  always_ff @(posedge clk) begin
    seed_pipe <= {seed_pipe[1:0], |seed};
    odd_pipe <= {odd_pipe[1:0], odd};
    eg_valid_pipe <= {eg_valid_pipe[1:0], |(seed & eg_pass)};
    em_pipe <= {em_pipe[1:0], em[odd]};
    eg_sat_pipe <= {eg_sat_pipe[1:0], eg_sat_any};
    tau_sat_pipe <= {tau_sat_pipe[1:0], tau_sat_any};
    eg_e_sum <= eg_e_sum_next;
    eg_e_carry <= eg_e_carry_next;
    eg_i_sum <= eg_i_sum_next;
    eg_i_carry <= eg_i_carry_next;
    tau_e_sum <= tau_e_sum_next;
    tau_e_carry <= tau_e_carry_next;
    tau_i_sum <= tau_i_sum_next;
    tau_i_carry <= tau_i_carry_next;
  end

  // Isolated when E * slope + 256 * (base - I) >= 0, which is
  // I <= base + ((E * slope) >> 8) without the division
  logic [SumW-1:0] eg_m_sum;
  logic [SumW-1:0] eg_m_carry;
  logic [SumW-1:0] tau_m_sum;
  logic [SumW-1:0] tau_m_carry;

  tcj_egc_margin u_eg_margin (
      .e_sum  (eg_e_sum),
      .e_carry(eg_e_carry),
      .i_sum  (eg_i_sum),
      .i_carry(eg_i_carry),
      .base   (eg_iso_base),
      .slope  (eg_iso_slope),
      .m_sum  (eg_m_sum),
      .m_carry(eg_m_carry)
  );

  tcj_egc_margin u_tau_margin (
      .e_sum  (tau_e_sum),
      .e_carry(tau_e_carry),
      .i_sum  (tau_i_sum),
      .i_carry(tau_i_carry),
      .base   (tau_iso_base),
      .slope  (tau_iso_slope),
      .m_sum  (tau_m_sum),
      .m_carry(tau_m_carry)
  );

  // Resolve cluster energy and margin in two 16-bit slices
  logic [16:0] eg_e_low;
  logic [16:0] tau_e_low;
  logic eg_m_low_carry;
  logic tau_m_low_carry;
  logic [16:0] eg_m_low;
  logic [16:0] tau_m_low;
  logic [SumW-1:16] eg_e_high_sum;
  logic [SumW-1:16] eg_e_high_carry;
  logic [SumW-1:16] tau_e_high_sum;
  logic [SumW-1:16] tau_e_high_carry;
  logic [SumW-1:16] eg_m_high_sum;
  logic [SumW-1:16] eg_m_high_carry;
  logic [SumW-1:16] tau_m_high_sum;
  logic [SumW-1:16] tau_m_high_carry;

  always_ff @(posedge clk) begin
    eg_e_low <= {1'b0, eg_e_sum[15:0]} + {1'b0, eg_e_carry[15:0]};
    tau_e_low <= {1'b0, tau_e_sum[15:0]} + {1'b0, tau_e_carry[15:0]};
    eg_e_high_sum <= eg_e_sum[SumW-1:16];
    eg_e_high_carry <= eg_e_carry[SumW-1:16];
    tau_e_high_sum <= tau_e_sum[SumW-1:16];
    tau_e_high_carry <= tau_e_carry[SumW-1:16];
    eg_m_high_sum <= eg_m_sum[SumW-1:16];
    eg_m_high_carry <= eg_m_carry[SumW-1:16];
    tau_m_high_sum <= tau_m_sum[SumW-1:16];
    tau_m_high_carry <= tau_m_carry[SumW-1:16];
    eg_m_low_carry <= eg_m_low[16];
    tau_m_low_carry <= tau_m_low[16];
  end

  // The ET rounding drops the three low bits of E, and the margin needs
  // only the carry of its low slice
  logic unused;
  assign unused = &{1'b0, eg_e_low[2:0], tau_e_low[2:0], eg_m_low[15:0], tau_m_low[15:0]};

  // Only the carry of the low margin slice is kept
  assign eg_m_low = {1'b0, eg_m_sum[15:0]} + {1'b0, eg_m_carry[15:0]};
  assign tau_m_low = {1'b0, tau_m_sum[15:0]} + {1'b0, tau_m_carry[15:0]};

  // Cluster energies are below 2^19, so only three high bits matter
  logic [2:0] eg_e_high;
  logic [2:0] tau_e_high;
  logic [15:3] eg_e_low_r;
  logic [15:3] tau_e_low_r;
  logic [SumW-1:16] eg_m_high;
  logic [SumW-1:16] tau_m_high;

  always_ff @(posedge clk) begin
    eg_e_high   <= 3'(eg_e_high_sum + eg_e_high_carry + (SumW - 16)'(eg_e_low[16]));
    tau_e_high  <= 3'(tau_e_high_sum + tau_e_high_carry + (SumW - 16)'(tau_e_low[16]));
    eg_e_low_r  <= eg_e_low[15:3];
    tau_e_low_r <= tau_e_low[15:3];
    eg_m_high   <= eg_m_high_sum + eg_m_high_carry + (SumW - 16)'(eg_m_low_carry);
    tau_m_high  <= tau_m_high_sum + tau_m_high_carry + (SumW - 16)'(tau_m_low_carry);
  end

  // Object ET (E + 8) >> 4 as ((E >> 3) + 1) >> 1, and the margin sign
  logic [15:0] eg_e_div8;
  logic [15:0] tau_e_div8;
  logic [OBJ_ET_W-1:0] eg_round;
  logic [OBJ_ET_W-1:0] tau_round;

  assign eg_e_div8  = {eg_e_high, eg_e_low_r};
  assign tau_e_div8 = {tau_e_high, tau_e_low_r};
  assign eg_round   = OBJ_ET_W'(({1'b0, eg_e_div8} + 17'd1) >> 1);
  assign tau_round  = OBJ_ET_W'(({1'b0, tau_e_div8} + 17'd1) >> 1);

  always_ff @(posedge clk) begin
    out_seed <= seed_pipe[2];
    out_odd <= odd_pipe[2];
    out_eg_valid <= eg_valid_pipe[2];
    out_em <= em_pipe[2];
    out_eg_sat <= eg_sat_pipe[2];
    out_tau_sat <= tau_sat_pipe[2];
    out_eg_et <= eg_sat_pipe[2] ? OBJ_ET_MAX : eg_round;
    out_tau_et <= tau_sat_pipe[2] ? OBJ_ET_MAX : tau_round;
    out_eg_iso <= !eg_m_high[SumW-1];
    out_tau_iso <= !tau_m_high[SumW-1];
  end

endmodule
