// Serial-parallel bit exchange

module tcj_perm_sp
  import tcj_perm_pkg::*;
#(
    parameter int SERIAL_BIT   = 0,
    parameter int PARALLEL_BIT = 0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  swap,
    input  word_t in_word,
    output word_t out_word
);

  localparam int Delay = 1 << SERIAL_BIT;
  localparam int Shift = TOWER_W << PARALLEL_BIT;
  localparam word_t ZeroSide = position_mask(PARALLEL_BIT, 1'b0, -1, 1'b0);
  localparam word_t OneSide = ~ZeroSide;

  word_t fill;
  word_t delayed;

  // Buffer the one side before the muxes and the zero side after them. Each
  // side keeps its own word positions in the shared buffer.
  assign fill = (in_word & OneSide) | (swap ? (delayed & OneSide) >> Shift : in_word & ZeroSide);
  assign out_word = (delayed & ZeroSide) |
      (swap ? (in_word & ZeroSide) << Shift : delayed & OneSide);

  tcj_perm_delay #(
      .DEPTH(Delay),
      .WIDTH(WORD_W)
  ) u_buffers (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .din  (fill),
      .dout (delayed)
  );

endmodule
