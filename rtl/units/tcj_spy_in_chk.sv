// Spy window read select checks

module tcj_spy_in_chk
  import tcj_pkg::*;
#(
    parameter int COLUMNS  = 2,
    parameter int BYTES    = 4,
    parameter int COLUMN_W = $clog2(COLUMNS),
    parameter int SELECT_W = 1 + $clog2(N_LANES / COLUMNS)
) (
    input logic clk,
    input logic rst_n,
    input logic window_read,
    input logic [LANE_BITS-1:0] window_lane,
    input logic window_half,
    input logic [COLUMN_W-1:0] read_column,
    input logic [COLUMNS-1:0][BYTES-1:0][SELECT_W-1:0] read_select
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int LaneW = SELECT_W - 1;

  // Follow the lane and half of the last window read
  logic [LANE_BITS-1:0] read_lane;
  logic read_half;
  logic read_seen;

  always_ff @(posedge clk) begin
    if (window_read) begin
      read_lane <= window_lane;
      read_half <= window_half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else if (window_read) begin
      read_seen <= 1'b1;
    end
  end

  // Keep every byte select of every column equal to that lane and half
  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    for (genvar b = 0; b < BYTES; b++) begin : g_byte
      a_read_select_copy :
      assert property (read_seen |-> read_select[c][b] == {read_half, read_lane[LaneW-1:0]});
    end
  end

  a_read_column_copy :
  assert property (read_seen |-> read_column == COLUMN_W'(read_lane >> LaneW));

endmodule

bind tcj_spy_in tcj_spy_in_chk #(
    .COLUMNS(Columns),
    .BYTES  (Bytes)
) u_spy_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .window_read(window_read),
    .window_lane(window_lane),
    .window_half(window_half),
    .read_column(read_column),
    .read_select(read_select)
);
