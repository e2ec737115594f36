// Carry-select adder with magnitude and sign

module tcj_sum_cpa #(
    parameter int W = 44,
    parameter bit SIGNED = 1'b1
) (
    input logic clk,
    input logic clear,
    input logic in_valid,
    input logic [W-1:0] in_sum,
    input logic [W-1:0] in_carry,
    output logic out_valid,
    output logic [W-1:0] magnitude,
    output logic negative,
    output logic zero
);

  localparam int SliceW = 16;
  localparam int Slices = (W + SliceW - 1) / SliceW;
  localparam logic [W-1:0] Two = W'(2);

  if (Slices < 2 || Slices > 3) begin : g_check
    $error("tcj_sum_cpa takes two or three slices, W is %0d", W);
  end

  // Negation as a second carry-save pair: -(s + c) = ~s + ~c + 2
  logic [W-1:0] neg_sum;
  logic [W-1:0] neg_carry;

  assign neg_sum   = ~in_sum ^ ~in_carry ^ Two;
  assign neg_carry = ((~in_sum & ~in_carry) | (~in_sum & Two) | (~in_carry & Two)) << 1;

  // Add every slice with a carry in of zero and of one
  logic add_valid;

  always_ff @(posedge clk) begin
    if (clear) begin
      add_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      add_valid <= in_valid;
      out_valid <= add_valid;
    end
  end

  for (genvar k = 0; k < Slices; k++) begin : g_slice
    localparam int Lo = k * SliceW;
    localparam int Hi = (Lo + SliceW < W) ? Lo + SliceW - 1 : W - 1;
    localparam int Width = Hi - Lo + 1;

    logic [Width:0] pos_add;
    logic [Width:0] neg_add;
    logic [Width:0] pos_0;
    logic [Width:0] pos_1;
    logic [Width:0] neg_0;
    logic [Width:0] neg_1;
    logic pos_zero_0;
    logic pos_zero_1;

    assign pos_add = {1'b0, in_sum[Hi:Lo]} + {1'b0, in_carry[Hi:Lo]};
    assign neg_add = {1'b0, neg_sum[Hi:Lo]} + {1'b0, neg_carry[Hi:Lo]};

    // A slice with a carry in of one is zero when it adds to all ones. The
    // slices load on every edge, because only the next stage reads them.
    always_ff @(posedge clk) begin
      pos_0 <= pos_add;
      pos_1 <= {1'b0, in_sum[Hi:Lo]} + {1'b0, in_carry[Hi:Lo]} + (Width + 1)'(1);
      neg_0 <= neg_add;
      neg_1 <= {1'b0, neg_sum[Hi:Lo]} + {1'b0, neg_carry[Hi:Lo]} + (Width + 1)'(1);
      pos_zero_0 <= pos_add[Width-1:0] == '0;
      pos_zero_1 <= pos_add[Width-1:0] == '1;
    end
  end

  // Resolve the slice carries and pick the magnitude
  logic [Slices:0] pos_cin;
  logic [Slices:0] neg_cin;
  logic [W-1:0] pos_value;
  logic [W-1:0] neg_value;
  logic [Slices-1:0] slice_zero;

  assign pos_cin[0] = 1'b0;
  assign neg_cin[0] = 1'b0;

  for (genvar k = 0; k < Slices; k++) begin : g_select
    localparam int Lo = k * SliceW;
    localparam int Hi = (Lo + SliceW < W) ? Lo + SliceW - 1 : W - 1;
    localparam int Width = Hi - Lo + 1;

    assign pos_cin[k+1] = pos_cin[k] ? g_slice[k].pos_1[Width] : g_slice[k].pos_0[Width];
    assign neg_cin[k+1] = neg_cin[k] ? g_slice[k].neg_1[Width] : g_slice[k].neg_0[Width];
    assign pos_value[Hi:Lo] = pos_cin[k] ? g_slice[k].pos_1[Width-1:0] : g_slice[k].pos_0[Width-1:0];
    assign neg_value[Hi:Lo] = neg_cin[k] ? g_slice[k].neg_1[Width-1:0] : g_slice[k].neg_0[Width-1:0];
    assign slice_zero[k] = pos_cin[k] ? g_slice[k].pos_zero_1 : g_slice[k].pos_zero_0;
  end

  // The top carries are the wrap of the modular sums
  logic unused;
  assign unused = &{1'b0, pos_cin[Slices], neg_cin[Slices]};

  // An unsigned sum is its own magnitude
  logic sign;

  if (SIGNED) begin : g_signed
    assign sign = pos_value[W-1];
  end else begin : g_unsigned
    assign sign = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      magnitude <= sign ? neg_value : pos_value;
      negative  <= sign;
      zero      <= &slice_zero;
    end
  end

endmodule
