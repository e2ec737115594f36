// Register control copy

// Keep every copy a module of its own, because Yosys merges flops that share a
// driver and would rebuild the high-fanout net that the copies split.
(* keep_hierarchy *)
module tcj_csr_copy (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q <= 1'b0;
    end else begin
      q <= d;
    end
  end

endmodule
