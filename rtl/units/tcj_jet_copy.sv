// Jet control copy

// Keep every copy a module of its own, because Yosys merges flops that share a
// driver and would rebuild the high-fanout net that the copies split.
(* keep_hierarchy *)
module tcj_jet_copy #(
    parameter int WIDTH = 1
) (
    input logic clk,
    input logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk) begin
    q <= d;
  end

endmodule
