// Triplicated register with continuous majority voting

module tcj_tmr #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [WIDTH-1:0] load_value,
    output logic [WIDTH-1:0] value,
    output logic mismatch
);

  localparam int N_COPIES = 3;

  logic [WIDTH-1:0] next;
  logic [N_COPIES-1:0][WIDTH-1:0] copy;

  // Load all copies, or write the vote back into each
  assign next = load ? load_value : value;

  for (genvar c = 0; c < N_COPIES; c++) begin : g_copy
    tcj_tmr_copy #(
        .WIDTH(WIDTH),
        .RESET_VALUE(RESET_VALUE)
    ) u_copy (
        .clk(clk),
        .rst_n(rst_n),
        .d(next),
        .q(copy[c])
    );
  end

  // Vote bit by bit
  assign value = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
  assign mismatch = (copy[0] != copy[1]) || (copy[0] != copy[2]);

endmodule
