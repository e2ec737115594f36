// Replicated control register

module tcj_sum_copies #(
    parameter int COPIES = 1
) (
    input logic clk,
    input logic clear,
    input logic d,
    output logic [COPIES-1:0] q
);

  // Keep every copy through synthesis, so that each one drives its own
  // group of loads rather than one net driving them all before placement
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic copy;

    (* keep *)
    always_ff @(posedge clk) begin
      if (clear) begin
        copy <= 1'b0;
      end else begin
        copy <= d;
      end
    end

    assign q[c] = copy;
  end

endmodule
