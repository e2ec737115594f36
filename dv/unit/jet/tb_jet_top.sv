// Jet finder testbench wrapper

module tb_jet_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Strip stream
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [ETA_BITS-1:0] strip_eta,
    input logic [TAG_W-1:0] strip_tag,
    input logic strip_bank,
    input logic [N_PHI*$bits(cal_tower_t)-1:0] strip_tower,

    // Configuration
    input logic [15:0] seed_thr_0,
    input logic [15:0] seed_thr_1,
    input logic live_bank,
    input logic soft_rst,
    input logic refill_req,
    input logic parity_test,
    output logic refill_done,

    // Gain window
    input logic ram_req,
    input logic ram_we,
    input logic [5:0] ram_row,
    input logic [3:0] ram_word,
    input logic [31:0] ram_wdata,
    output logic ram_ack,
    output logic [31:0] ram_rdata,

    // Centre stream
    output logic cand_valid,
    output logic cand_first,
    output logic cand_last,
    output logic [ETA_BITS-1:0] cand_centre,
    output logic [TAG_W-1:0] cand_tag,
    output logic cand_bank,
    output logic [N_JET_SLOTS*$bits(slot_t)-1:0] cand_slot,

    // Flags and status
    output logic flag_valid,
    output logic [TAG_W-1:0] flag_tag,
    output logic [FLAG_W-1:0] flag_flags,
    output logic jet_parity
);

  tcj_cfg_if cfg ();
  tcj_ram_if ram ();
  tcj_cal_strip_if strip ();
  tcj_cand_if #(.N_SLOT(N_JET_SLOTS)) cand ();
  tcj_flag_if flag ();
  tcj_status_if status ();

  // Drive the interfaces
  always_comb begin
    cfg.thr = '0;
    cfg.thr[0].jet_seed_thr = seed_thr_0;
    cfg.thr[1].jet_seed_thr = seed_thr_1;
  end

  assign cfg.live_bank = live_bank;
  assign cfg.soft_rst = soft_rst;
  assign cfg.refill_req = refill_req;
  assign cfg.parity_test = parity_test;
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
  assign strip.tower = strip_tower;

  assign cand_valid = cand.valid;
  assign cand_first = cand.first;
  assign cand_last = cand.last;
  assign cand_centre = cand.centre;
  assign cand_tag = cand.tag;
  assign cand_bank = cand.bank;
  assign cand_slot = cand.slot;

  assign flag_valid = flag.valid;
  assign flag_tag = flag.tag;
  assign flag_flags = flag.flags;
  assign jet_parity = status.jet_parity;

  tcj_jet u_jet (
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
