// CORDIC checker

module tcj_cordic_chk #(
    parameter int DATA_W = 16,
    parameter int LAST   = 10
) (
    input logic clk,
    input logic clear,
    input logic last_valid,
    input logic signed [DATA_W-1:0] last_y
);

  logic signed [DATA_W-1:0] last_step;

  assign last_step = last_y >>> LAST;

  // The last iteration adds the sign of y in place of y >> LAST
  a_last_step_small :
  assert property (@(posedge clk) disable iff (clear) last_valid |-> last_step == '0 || last_step == '1);

endmodule

bind tcj_cordic tcj_cordic_chk #(
    .DATA_W(DataW),
    .LAST  (Last)
) u_chk (
    .clk       (clk),
    .clear     (clear),
    .last_valid(valid[Last+1]),
    .last_y    (g_stage[Last].y)
);
