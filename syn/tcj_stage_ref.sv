// Reference adder stage

module tcj_stage_ref #(
    parameter int Width = 16
) (
    input logic clk,
    input logic [Width-1:0] a,
    input logic [Width-1:0] b,
    input logic [Width-1:0] threshold,
    output logic [Width-1:0] sum,
    output logic over
);

  logic [Width-1:0] a_q;
  logic [Width-1:0] b_q;
  logic [Width-1:0] threshold_q;
  logic [Width-1:0] total;

  // Register the operands
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
    threshold_q <= threshold;
  end

  // Add, then compare the sum with the threshold
  assign total = a_q + b_q;

  always_ff @(posedge clk) begin
    sum  <= total;
    over <= total > threshold_q;
  end

endmodule
