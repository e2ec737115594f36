// Serial-serial bit exchange

module tcj_perm_ss
  import tcj_perm_pkg::*;
#(
    parameter int HIGH_BIT = 1,
    parameter int LOW_BIT  = 0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  bypass,
    input  word_t in_word,
    output word_t out_word
);

  localparam int Delay = (1 << HIGH_BIT) - (1 << LOW_BIT);

  word_t fill;
  word_t delayed;

  // Recirculate the buffer while the input bypasses it
  assign fill = bypass ? delayed : in_word;
  assign out_word = bypass ? in_word : delayed;

  tcj_perm_delay #(
      .DEPTH(Delay),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .din  (fill),
      .dout (delayed)
  );

endmodule
