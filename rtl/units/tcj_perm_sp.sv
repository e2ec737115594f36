// Serial-parallel bit exchange

module tcj_perm_sp
  import tcj_pkg::N_PHI;
  import tcj_perm_pkg::*;
#(
    parameter int SERIAL_BIT = 0,
    parameter int PARALLEL_BIT = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [SP_COPIES-1:0] swap,
    input  word_t             in_word,
    output word_t             out_word
);

  localparam int Delay = 1 << SERIAL_BIT;
  localparam int Pairs = N_PHI / 2;

  word_t fill;
  word_t delayed;

  // Buffer the one side before the muxes and the zero side after them. Each
  // side keeps its own word positions in the shared buffer, and each group
  // of pairs takes its own copy of the select.
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    localparam int Zero = ((p >> PARALLEL_BIT) << (PARALLEL_BIT + 1)) |
        (p & ((1 << PARALLEL_BIT) - 1));
    localparam int One = Zero + (1 << PARALLEL_BIT);

    logic select;

    assign select = swap[p/PAIRS_PER_SELECT];

    assign fill[TOWER_W*Zero+:TOWER_W] = select ? delayed[TOWER_W*One+:TOWER_W] :
        in_word[TOWER_W*Zero+:TOWER_W];
    assign fill[TOWER_W*One+:TOWER_W] = in_word[TOWER_W*One+:TOWER_W];
    assign out_word[TOWER_W*Zero+:TOWER_W] = delayed[TOWER_W*Zero+:TOWER_W];
    assign out_word[TOWER_W*One+:TOWER_W] = select ? in_word[TOWER_W*Zero+:TOWER_W] :
        delayed[TOWER_W*One+:TOWER_W];
  end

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
