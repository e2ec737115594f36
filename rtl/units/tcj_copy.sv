// Register copy

// One register that repeats its input one edge later, for a control signal
// whose loads are split between several copies. Each copy is a module of its
// own, because Yosys merges flops that share a driver and would rebuild the
// high-fanout net that the copies split. CLEAR adds a synchronous clear to
// zero; without it the clear input is ignored.
(* keep_hierarchy *)
module tcj_copy #(
    parameter int WIDTH = 1,
    parameter bit CLEAR = 1'b0
) (
    input logic clk,
    input logic clear,
    input logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk) begin
    if (CLEAR && clear) begin
      q <= '0;
    end else begin
      q <= d;
    end
  end

endmodule
