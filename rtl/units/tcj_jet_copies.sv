// Jet select copies

module tcj_jet_copies #(
    parameter int WIDTH  = 1,
    parameter int COPIES = 1
) (
    input logic clk,
    input logic [WIDTH-1:0] d,
    output logic [COPIES-1:0][WIDTH-1:0] q
);

  for (genvar g = 0; g < COPIES; g++) begin : g_copy
    tcj_jet_copy #(
        .WIDTH(WIDTH)
    ) u_copy (
        .clk(clk),
        .d  (d),
        .q  (q[g])
    );
  end

endmodule
