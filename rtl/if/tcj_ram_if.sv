// APB access to a RAM window, csr to the RAM owner

interface tcj_ram_if;
  import tcj_pkg::*;

  localparam int ROW_W = 6;
  localparam int WORD_W = 4;

  logic req;
  logic we;
  logic [ROW_W-1:0] row;
  logic [WORD_W-1:0] word;
  logic [31:0] wdata;
  logic ack;
  logic [31:0] rdata;

  modport master(output req, we, row, word, wdata, input ack, rdata);
  modport slave(input req, we, row, word, wdata, output ack, rdata);
endinterface
