// Register copies

// COPIES registers of one input, each driving its own group of loads
module tcj_copies #(
    parameter int WIDTH  = 1,
    parameter int COPIES = 1,
    parameter bit CLEAR  = 1'b0
) (
    input logic clk,
    input logic clear,
    input logic [WIDTH-1:0] d,
    output logic [COPIES-1:0][WIDTH-1:0] q
);

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    tcj_copy #(
        .WIDTH(WIDTH),
        .CLEAR(CLEAR)
    ) u_copy (
        .clk  (clk),
        .clear(clear),
        .d    (d),
        .q    (q[c])
    );
  end

endmodule
