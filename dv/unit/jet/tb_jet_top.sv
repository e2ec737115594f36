// Jet finder testbench wrapper

`include "tb_top_ports.svh"

module tb_jet_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [7:0] build_n_eta,

    // Strip stream
    `TB_STRIP_PORTS(input, strip),
    input logic [N_PHI*$bits(cal_tower_t)-1:0] strip_tower,

    // Configuration
    input logic [15:0] seed_thr_0,
    input logic [15:0] seed_thr_1,
    `TB_CFG_PORTS,
    output logic refill_done,

    // Gain window
    `TB_RAM_WINDOW_PORTS,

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

  assign build_n_eta = 8'(N_ETA);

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

  `TB_CFG_WIRES(cfg)
  assign refill_done = cfg.jet_refill_done;

  `TB_RAM_WINDOW_WIRES(ram)

  `TB_STRIP_DRIVE_WIRES(strip, strip)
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
