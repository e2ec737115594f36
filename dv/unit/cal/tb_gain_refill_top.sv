// Jet gain refill testbench top

module tb_gain_refill_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [7:0] build_n_eta,

    // Configuration
    input  logic live_bank,
    input  logic soft_rst,
    input  logic refill_req,
    output logic refill_done,

    // Gain RAM window
    input logic ram_req,
    input logic ram_we,
    input logic [5:0] ram_row,
    input logic [3:0] ram_word,
    input logic [31:0] ram_wdata,
    output logic ram_ack,
    output logic [31:0] ram_rdata,

    // Strip markers, towers held at zero
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [ETA_BITS-1:0] strip_eta,
    input logic [TAG_W-1:0] strip_tag,
    input logic strip_bank,

    // Centre markers
    output logic cand_valid,
    output logic cand_first,
    output logic cand_last
);

  assign build_n_eta = 8'(N_ETA);

  tcj_cfg_if cfg ();
  tcj_ram_if ram ();
  tcj_cal_strip_if strip ();
  tcj_cand_if #(.N_SLOT(N_JET_SLOTS)) cand ();
  tcj_flag_if flag ();
  tcj_status_if status ();

  assign cfg.thr = '0;
  assign cfg.live_bank = live_bank;
  assign cfg.soft_rst = soft_rst;
  assign cfg.refill_req = refill_req;
  assign cfg.parity_test = 1'b0;
  assign refill_done = cfg.jet_refill_done;

  assign ram.req = ram_req;
  assign ram.we = ram_we;
  assign ram.row = ram_row;
  assign ram.word = ram_word;
  assign ram.wdata = ram_wdata;
  assign ram_ack = ram.ack;
  assign ram_rdata = ram.rdata;

  assign strip.valid = strip_valid;
  assign strip.first = strip_first;
  assign strip.last = strip_last;
  assign strip.eta = strip_eta;
  assign strip.tag = strip_tag;
  assign strip.bank = strip_bank;
  assign strip.tower = '0;

  assign cand_valid = cand.valid;
  assign cand_first = cand.first;
  assign cand_last = cand.last;

  tcj_jet u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.jet),
      .ram(ram.slave),
      .strip(strip.sink),
      .cand(cand.source),
      .flag(flag.source),
      .status(status.jet)
  );

endmodule
