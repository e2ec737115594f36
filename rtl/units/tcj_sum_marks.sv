// Stream markers along a pipelined tree

module tcj_sum_marks
  import tcj_pkg::*;
#(
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic clear,
    input logic take,
    input logic first,
    input logic last,
    input logic sat,
    input logic [TAG_W-1:0] tag,
    output logic take_out,
    output logic first_out,
    output logic last_out,
    output logic sat_out,
    output logic [TAG_W-1:0] tag_out
);

  logic [DEPTH-1:0] pipe_take;
  logic [DEPTH-1:0] pipe_first;
  logic [DEPTH-1:0] pipe_last;
  logic [DEPTH-1:0] pipe_sat;
  logic [DEPTH-1:0][TAG_W-1:0] pipe_tag;

  // Clear only the take marks, which qualify the rest
  always_ff @(posedge clk) begin
    if (clear) begin
      pipe_take <= '0;
    end else begin
      pipe_take <= {pipe_take[DEPTH-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    pipe_first <= {pipe_first[DEPTH-2:0], first};
    pipe_last  <= {pipe_last[DEPTH-2:0], last};
    pipe_sat   <= {pipe_sat[DEPTH-2:0], sat};
    pipe_tag   <= {pipe_tag[DEPTH-2:0], tag};
  end

  assign take_out  = pipe_take[DEPTH-1];
  assign first_out = pipe_first[DEPTH-1];
  assign last_out  = pipe_last[DEPTH-1];
  assign sat_out   = pipe_sat[DEPTH-1];
  assign tag_out   = pipe_tag[DEPTH-1];

endmodule
