// Serial-serial bit exchange

module tcj_perm_ss
  import tcj_pkg::N_PHI;
  import tcj_perm_pkg::*;
#(
    parameter int HIGH_BIT = 1,
    parameter int LOW_BIT = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [SS_COPIES-1:0] bypass,
    input  word_t             in_word,
    output word_t             out_word
);

  localparam int Delay = (1 << HIGH_BIT) - (1 << LOW_BIT);

  word_t fill;
  word_t delayed;

  // Recirculate the buffer while the input bypasses it, each group of
  // positions on its own copy of the select
  for (genvar r = 0; r < N_PHI; r++) begin : g_position
    logic select;

    assign select = bypass[r/POSITIONS_PER_SELECT];

    assign fill[TOWER_W*r+:TOWER_W] = select ? delayed[TOWER_W*r+:TOWER_W] :
        in_word[TOWER_W*r+:TOWER_W];
    assign out_word[TOWER_W*r+:TOWER_W] = select ? in_word[TOWER_W*r+:TOWER_W] :
        delayed[TOWER_W*r+:TOWER_W];
  end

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
