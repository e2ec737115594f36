// Saturating event counter

module tcj_csr_cnt #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [INC_W-1:0] inc,
    output logic [WIDTH-1:0] value
);

  localparam int SliceW = 16;

  if (WIDTH != SliceW && WIDTH != 2 * SliceW) begin : g_width_check
    $error("tcj_csr_cnt supports 16 or 32 bits");
  end
  if (INC_W > SliceW) begin : g_inc_check
    $error("tcj_csr_cnt increment wider than a slice");
  end

  logic [SliceW-1:0] low;
  logic [  SliceW:0] low_sum;

  assign low_sum = {1'b0, low} + (SliceW + 1)'(inc);

  if (WIDTH == SliceW) begin : g_single
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        low <= '0;
      end else if (low_sum[SliceW]) begin
        low <= '1;
      end else begin
        low <= low_sum[SliceW-1:0];
      end
    end

    assign value = low;
  end else begin : g_split
    logic [SliceW-1:0] high;
    logic [SliceW-1:0] high_next;

    // The upper slice adds its carry from a precomputed increment. It can
    // only be stale in the cycle after the upper slice moves, and the lower
    // slice cannot wrap again that soon.
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        low <= '0;
        high <= '0;
        high_next <= SliceW'(1);
      end else begin
        high_next <= high + SliceW'(1);
        if (!low_sum[SliceW]) begin
          low <= low_sum[SliceW-1:0];
        end else if (high == '1) begin
          low <= '1;
        end else begin
          low  <= low_sum[SliceW-1:0];
          high <= high_next;
        end
      end
    end

    assign value = {high, low};
  end

endmodule
