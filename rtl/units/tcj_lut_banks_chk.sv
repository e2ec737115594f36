// LUT bank checker

module tcj_lut_banks_chk (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic rd_bank,
    input logic refill_pend,
    input logic refill_bank,
    input logic [1:0] apb_blocked,
    input logic apb_pend,
    input logic req,
    input logic ack
);

  // The lock keeps APB off the RAM the datapath reads
  a_apb_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) apb_blocked == '0);

  // Refill writes the other bank of the row read before it
  a_refill_free_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    refill_pend |-> !(rd_en && rd_bank == refill_bank));

  // Every request answered two cycles later
  a_ack_timing :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> ##2 ack);

  a_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> $past(req, 2));

endmodule

bind tcj_lut_banks tcj_lut_banks_chk u_lut_banks_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en(rd_en),
    .rd_bank(rd_bank),
    .refill_pend(refill_pend),
    .refill_bank(refill_bank),
    .apb_blocked(apb_blocked),
    .apb_pend(apb_pend),
    .req(ram.req),
    .ack(ram.ack)
);
