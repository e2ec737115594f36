// Stream markers along a pipelined tree

module tcj_sum_marks
  import tcj_pkg::*;
#(
    parameter int DEPTH  = 2,
    parameter int COPIES = 1
) (
    input logic clk,
    input logic clear,
    input logic take,
    input logic first,
    input logic last,
    input logic sat,
    input logic [TAG_W-1:0] tag,
    output logic [COPIES-1:0] take_out,
    output logic [COPIES-1:0] first_out,
    output logic last_out,
    output logic sat_out,
    output logic [TAG_W-1:0] tag_out
);

  logic [DEPTH-2:0] pipe_take;
  logic [DEPTH-2:0] pipe_first;
  logic [DEPTH-1:0] pipe_last;
  logic [DEPTH-1:0] pipe_sat;
  logic [DEPTH-1:0][TAG_W-1:0] pipe_tag;

  // Clear only the take marks, which qualify the rest
  always_ff @(posedge clk) begin
    if (clear) begin
      pipe_take <= '0;
    end else begin
      pipe_take <= (DEPTH - 1)'({pipe_take, take});
    end
  end

  // Give the last take and first marks one copy per accumulator group
  tcj_copies #(
      .COPIES(COPIES),
      .CLEAR (1'b1)
  ) u_take (
      .clk  (clk),
      .clear(clear),
      .d    (pipe_take[DEPTH-2]),
      .q    (take_out)
  );

  tcj_copies #(
      .COPIES(COPIES),
      .CLEAR (1'b1)
  ) u_first (
      .clk  (clk),
      .clear(clear),
      .d    (pipe_first[DEPTH-2]),
      .q    (first_out)
  );

  always_ff @(posedge clk) begin
    pipe_first <= (DEPTH - 1)'({pipe_first, first});
    pipe_last  <= {pipe_last[DEPTH-2:0], last};
    pipe_sat   <= {pipe_sat[DEPTH-2:0], sat};
    pipe_tag   <= {pipe_tag[DEPTH-2:0], tag};
  end

  assign last_out = pipe_last[DEPTH-1];
  assign sat_out  = pipe_sat[DEPTH-1];
  assign tag_out  = pipe_tag[DEPTH-1];

endmodule
