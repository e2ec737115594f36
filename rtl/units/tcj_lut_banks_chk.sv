// LUT bank checker

module tcj_lut_banks_chk #(
    parameter int ROW_W  = 5,
    parameter int COPIES = 1,
    parameter bit HELD   = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic rd_bank,
    input logic rd_ahead,
    input logic [ROW_W-1:0] rd_row,
    input logic [1:0] read_sel,
    input logic data_valid,
    input logic data_bank,
    input logic [ROW_W-1:0] data_row,
    input logic [COPIES-1:0] bank_copy,
    input logic [COPIES-1:0] held_copy,
    input logic refill_wr,
    input logic [1:0] apb_blocked,
    input logic req,
    input logic ack,
    input logic [31:0] rdata
);

  // Follow each bank's reads to their data cycle
  logic [1:0][1:0] read_line;
  logic [1:0][ROW_W-1:0] row_line;

  always_ff @(posedge clk) begin
    read_line <= {read_line[0], read_sel};
    row_line  <= {row_line[0], rd_row};
  end

  // The lock keeps APB off the RAM the datapath reads
  a_apb_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) apb_blocked == '0);

  // The decoded row is the one read two cycles before, ahead or not, or the
  // held first row
  logic data_held;

  assign data_held = HELD && data_row == '0;

  a_data_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid && !data_held |-> read_line[1][data_bank] && row_line[1] == data_row);

  // Every source select copy names the bank and the source of the decoded row
  a_bank_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid |-> bank_copy == {COPIES{data_bank}} && held_copy == {COPIES{data_held}});

  a_ahead_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ahead |-> !rd_en);

  // Refill writes the other bank of the decoded row
  a_refill_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) refill_wr |-> data_valid);

  a_refill_free_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    refill_wr |-> !(rd_en && rd_bank != data_bank));

  // Every request answered four cycles later
  a_ack_timing :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> ##4 ack);

  a_no_stray_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> $past(req, 4));

  // Read data stays zero outside the acknowledge
  a_rdata_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !ack |-> rdata == '0);

endmodule

bind tcj_lut_banks tcj_lut_banks_chk #(
    .ROW_W (RowAddrW),
    .COPIES(BankCopies),
    .HELD  (HELD_FIRST_ROW)
) u_lut_banks_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en(rd_en),
    .rd_bank(rd_bank),
    .rd_ahead(rd_ahead),
    .rd_row(rd_row),
    .read_sel(dp_sel | ahead_sel),
    .data_valid(data_valid),
    .data_bank(data_bank),
    .data_row(data_row),
    .bank_copy(bank_copy),
    .held_copy(held_copy),
    .refill_wr(refill_wr),
    .apb_blocked(apb_blocked),
    .req(ram.req),
    .ack(ram.ack),
    .rdata(ram.rdata)
);
