// Skewed carry-propagate adder with negation

module tcj_sum_cpa #(
    parameter int W = 44
) (
    input logic clk,
    input logic clear,
    input logic in_valid,
    input logic [W-1:0] in_sum,
    input logic [W-1:0] in_carry,
    output logic out_valid,
    output logic [W-1:0] value,
    output logic [W-1:0] negated
);

  localparam int SliceW = 16;
  localparam int Slices = (W + SliceW - 1) / SliceW;
  localparam logic [W-1:0] Two = W'(2);

  if (Slices < 2) begin : g_check
    $error("tcj_sum_cpa needs W above one slice");
  end

  // Negation as a second carry-save pair: -(s + c) = ~s + ~c + 2
  logic [W-1:0] neg_sum;
  logic [W-1:0] neg_carry;

  assign neg_sum   = ~in_sum ^ ~in_carry ^ Two;
  assign neg_carry = ((~in_sum & ~in_carry) | (~in_sum & Two) | (~in_carry & Two)) << 1;

  // One slice of both sums per stage, upper operands carried along
  logic [Slices-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Slices-2:0], in_valid};
    end
  end

  for (genvar k = 0; k < Slices; k++) begin : g_slice
    localparam int Lo = k * SliceW;
    localparam int Hi = (Lo + SliceW < W) ? Lo + SliceW - 1 : W - 1;
    localparam int Width = Hi - Lo + 1;

    logic take;
    logic [W-1:Lo] ps_in;
    logic [W-1:Lo] pc_in;
    logic [W-1:Lo] ns_in;
    logic [W-1:Lo] nc_in;
    logic [Hi:0] pr_in;
    logic [Hi:0] nr_in;
    logic pcarry_in;
    logic ncarry_in;
    logic [Width:0] pos_add;
    logic [Width:0] neg_add;
    logic [Hi:0] pos_result;
    logic [Hi:0] neg_result;

    if (k == 0) begin : g_first
      assign take = in_valid;
      assign ps_in = in_sum;
      assign pc_in = in_carry;
      assign ns_in = neg_sum;
      assign nc_in = neg_carry;
      assign pcarry_in = 1'b0;
      assign ncarry_in = 1'b0;
      assign pr_in = pos_add[Width-1:0];
      assign nr_in = neg_add[Width-1:0];
    end else begin : g_next
      assign take = stage_valid[k-1];
      assign ps_in = g_slice[k-1].g_carry.pos_s[W-1:Lo];
      assign pc_in = g_slice[k-1].g_carry.pos_c[W-1:Lo];
      assign ns_in = g_slice[k-1].g_carry.neg_s[W-1:Lo];
      assign nc_in = g_slice[k-1].g_carry.neg_c[W-1:Lo];
      assign pcarry_in = g_slice[k-1].g_carry.pos_cout;
      assign ncarry_in = g_slice[k-1].g_carry.neg_cout;
      assign pr_in = {pos_add[Width-1:0], g_slice[k-1].pos_result};
      assign nr_in = {neg_add[Width-1:0], g_slice[k-1].neg_result};
    end

    assign pos_add = {1'b0, ps_in[Hi:Lo]} + {1'b0, pc_in[Hi:Lo]} + (Width + 1)'(pcarry_in);
    assign neg_add = {1'b0, ns_in[Hi:Lo]} + {1'b0, nc_in[Hi:Lo]} + (Width + 1)'(ncarry_in);

    always_ff @(posedge clk) begin
      if (take) begin
        pos_result <= pr_in;
        neg_result <= nr_in;
      end
    end

    if (k < Slices - 1) begin : g_carry
      logic [W-1:Hi+1] pos_s;
      logic [W-1:Hi+1] pos_c;
      logic [W-1:Hi+1] neg_s;
      logic [W-1:Hi+1] neg_c;
      logic pos_cout;
      logic neg_cout;

      always_ff @(posedge clk) begin
        if (take) begin
          pos_s <= ps_in[W-1:Hi+1];
          pos_c <= pc_in[W-1:Hi+1];
          neg_s <= ns_in[W-1:Hi+1];
          neg_c <= nc_in[W-1:Hi+1];
          pos_cout <= pos_add[Width];
          neg_cout <= neg_add[Width];
        end
      end
    end else begin : g_top
      // The top carry is the wrap of the modular sum
      logic unused;
      assign unused = &{1'b0, pos_add[Width], neg_add[Width]};
    end
  end

  assign out_valid = stage_valid[Slices-1];
  assign value = g_slice[Slices-1].pos_result;
  assign negated = g_slice[Slices-1].neg_result;

endmodule
