// Plateau tracker testbench wrapper

`ifndef TB_PLATEAU_HALF
`define TB_PLATEAU_HALF 1
`endif
`ifndef TB_PLATEAU_GROUP_COLS
`define TB_PLATEAU_GROUP_COLS 2
`endif
`ifndef TB_PLATEAU_PAY_W
`define TB_PLATEAU_PAY_W 32
`endif
`ifndef TB_PLATEAU_DELAY
`define TB_PLATEAU_DELAY 7
`endif

module tb_plateau_top
  import tcj_pkg::*;
#(
    parameter int HALF = `TB_PLATEAU_HALF,
    parameter int GROUP_COLS = `TB_PLATEAU_GROUP_COLS,
    parameter int PAY_W = `TB_PLATEAU_PAY_W,
    parameter int DELAY = `TB_PLATEAU_DELAY,
    localparam int N_GROUPS = N_PHI / GROUP_COLS
) (
    input logic clk,
    input logic clear,

    // Build constants, checked by the C++ bench
    output logic [7:0] build_n_eta,
    output logic [7:0] build_n_phi,
    output logic [7:0] build_half,
    output logic [7:0] build_group_cols,
    output logic [7:0] build_pay_w,
    output logic [7:0] build_delay,

    // Peak stream
    input logic peak_valid,
    input logic peak_first,
    input logic peak_last,
    input logic [ETA_BITS-1:0] peak_eta,
    input logic [N_PHI-1:0] peak,

    // Group objects, flattened
    input logic [N_GROUPS*PAY_W-1:0] pay,

    // Lanes, flattened
    output logic [N_GROUPS-1:0] lane_valid,
    output logic [N_GROUPS*ETA_BITS-1:0] lane_eta,
    output logic [N_GROUPS*PHI_BITS-1:0] lane_phi,
    output logic [N_GROUPS*PAY_W-1:0] lane_pay
);

  assign build_n_eta = 8'(N_ETA);
  assign build_n_phi = 8'(N_PHI);
  assign build_half = 8'(HALF);
  assign build_group_cols = 8'(GROUP_COLS);
  assign build_pay_w = 8'(PAY_W);
  assign build_delay = 8'(DELAY);

  logic [N_GROUPS-1:0][PAY_W-1:0] pay_groups;
  logic [N_GROUPS-1:0][ETA_BITS-1:0] lane_eta_groups;
  logic [N_GROUPS-1:0][PHI_BITS-1:0] lane_phi_groups;
  logic [N_GROUPS-1:0][PAY_W-1:0] lane_pay_groups;

  assign pay_groups = pay;
  assign lane_eta = lane_eta_groups;
  assign lane_phi = lane_phi_groups;
  assign lane_pay = lane_pay_groups;

  tcj_plateau #(
      .HALF(HALF),
      .GROUP_COLS(GROUP_COLS),
      .PAY_W(PAY_W),
      .DELAY(DELAY)
  ) u_plateau (
      .clk(clk),
      .clear(clear),
      .peak_valid(peak_valid),
      .peak_first(peak_first),
      .peak_last(peak_last),
      .peak_eta(peak_eta),
      .peak(peak),
      .pay(pay_groups),
      .lane_valid(lane_valid),
      .lane_eta(lane_eta_groups),
      .lane_phi(lane_phi_groups),
      .lane_pay(lane_pay_groups)
  );

endmodule
