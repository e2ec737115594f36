// Calibration checker

module tcj_cal_chk
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic refill_req,
    input logic refill_done,
    input logic raw_valid,
    input logic raw_first,
    input logic raw_last,
    input logic [ETA_BITS-1:0] raw_eta,
    input logic raw_bank,
    input logic [TAG_W-1:0] raw_tag,
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [TAG_W-1:0] strip_tag,
    input logic flag_valid,
    input logic cal_parity
);

  logic clear;

  assign clear = !rst_n || soft_rst;

  // Follow every strip through the three stages
  logic [CAL_LAT-1:0] due;
  logic [CAL_LAT-1:0] due_first;
  logic [CAL_LAT-1:0] due_last;
  logic [CAL_LAT-1:0][TAG_W-1:0] due_tag;

  always_ff @(posedge clk) begin
    if (clear) begin
      due <= '0;
    end else begin
      due <= {due[CAL_LAT-2:0], raw_valid};
    end
  end

  always_ff @(posedge clk) begin
    due_first <= {due_first[CAL_LAT-2:0], raw_first};
    due_last  <= {due_last[CAL_LAT-2:0], raw_last};
    due_tag   <= {due_tag[CAL_LAT-2:0], raw_tag};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) strip_valid == due[CAL_LAT-1]);

  a_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
    strip_valid |-> strip_first == due_first[CAL_LAT-1] && strip_last == due_last[CAL_LAT-1]
      && strip_tag == due_tag[CAL_LAT-1]);

  // Events on the input open with first and close with last
  logic open;

  always_ff @(posedge clk) begin
    if (clear) begin
      open <= 1'b0;
    end else if (raw_valid) begin
      open <= !raw_last;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (clear) raw_valid |-> raw_first == !open);

  // The rows are read two strips ahead on this order
  logic before_valid;
  logic before_bank;
  logic [ETA_BITS-1:0] before_eta;

  always_ff @(posedge clk) begin
    before_valid <= raw_valid;
    before_bank  <= raw_bank;
    before_eta   <= raw_eta;
  end

  a_eta_order :
  assert property (@(posedge clk) disable iff (clear)
    raw_valid && !raw_first |-> before_valid && raw_bank == before_bank
      && raw_eta == before_eta + 1'b1);

  a_eta_ends :
  assert property (@(posedge clk) disable iff (clear)
    raw_valid |-> (raw_first == (raw_eta == '0)) && (raw_last == (raw_eta == ETA_BITS'(N_ETA - 1))));

  // Parity posts and refill completion
  a_flag_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid == cal_parity);

  a_refill_done_requested :
  assert property (@(posedge clk) disable iff (clear) refill_done |-> $past(refill_req));

endmodule

bind tcj_cal tcj_cal_chk u_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .refill_req(cfg.refill_req),
    .refill_done(cfg.cal_refill_done),
    .raw_valid(raw.valid),
    .raw_first(raw.first),
    .raw_last(raw.last),
    .raw_eta(raw.eta),
    .raw_bank(raw.bank),
    .raw_tag(raw.tag),
    .strip_valid(strip.valid),
    .strip_first(strip.first),
    .strip_last(strip.last),
    .strip_tag(strip.tag),
    .flag_valid(flag.valid),
    .cal_parity(status.cal_parity)
);
