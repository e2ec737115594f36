// Calibration testbench top

`include "tb_top_ports.svh"

module tb_cal_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [7:0] build_n_eta,
    output logic [7:0] build_n_phi,

    // Configuration
    `TB_CFG_PORTS,
    output logic cal_refill_done,

    // Calibration RAM window
    `TB_RAM_WINDOW_PORTS,

    // Raw strips
    `TB_STRIP_PORTS(input, raw),
    input logic [N_PHI*$bits(raw_tower_t)-1:0] raw_tower,

    // Calibrated strips
    `TB_STRIP_PORTS(output, strip),
    output logic [N_PHI*$bits(cal_tower_t)-1:0] strip_tower,

    // Flags and status
    output logic flag_valid,
    output logic [TAG_W-1:0] flag_tag,
    output logic [FLAG_W-1:0] flag_flags,
    output logic cal_parity,

    // Stand-alone gain banks laid out as the jet finder uses them
    input logic gain_rd_en,
    input logic gain_rd_bank,
    input logic gain_rd_ahead,
    input logic [ETA_BITS-1:0] gain_rd_row,
    input logic gain_next_bank,
    input logic gain_data_valid,
    input logic gain_data_bank,
    input logic [ETA_BITS-1:0] gain_data_row,
    input logic gain_refill_wr,
    output logic [N_BINS*GAIN_W-1:0] gain_rd_gain,
    output logic gain_rd_parity_err,
    input logic gain_req,
    output logic gain_ack,
    output logic [31:0] gain_rdata
);

  assign build_n_eta = 8'(N_ETA);
  assign build_n_phi = 8'(N_PHI);

  tcj_cfg_if cfg ();
  tcj_ram_if ram ();
  tcj_ram_if gain_ram ();
  tcj_raw_strip_if raw ();
  tcj_cal_strip_if strip ();
  tcj_flag_if flag ();
  tcj_status_if status ();

  `TB_CFG_WIRES(cfg)
  assign cfg.thr = '0;
  assign cal_refill_done = cfg.cal_refill_done;

  `TB_RAM_WINDOW_WIRES(ram)

  `TB_STRIP_DRIVE_WIRES(raw, raw)
  assign raw.tower = raw_tower;

  assign strip_valid = strip.valid;
  assign strip_first = strip.first;
  assign strip_last = strip.last;
  assign strip_eta = strip.eta;
  assign strip_tag = strip.tag;
  assign strip_bank = strip.bank;
  assign strip_tower = strip.tower;

  assign flag_valid = flag.valid;
  assign flag_tag = flag.tag;
  assign flag_flags = flag.flags;
  assign cal_parity = status.cal_parity;

  tcj_cal u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.cal),
      .ram(ram.slave),
      .raw(raw.sink),
      .strip(strip.source),
      .flag(flag.source),
      .status(status.cal)
  );

  // The gain banks share the window's request fields with the cal RAM
  assign gain_ram.req = gain_req;
  assign gain_ram.we = ram_we;
  assign gain_ram.row = ram_row;
  assign gain_ram.word = ram_word;
  assign gain_ram.wdata = ram_wdata;
  assign gain_ack = gain_ram.ack;
  assign gain_rdata = gain_ram.rdata;

  logic gain_rd_mask;

  tcj_lut_banks #(
      .ROWS(N_ETA),
      .MASK_WORDS(0)
  ) u_gain_banks (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(gain_rd_en),
      .rd_bank(gain_rd_bank),
      .rd_ahead(gain_rd_ahead),
      .rd_row(gain_rd_row),
      .next_bank(gain_next_bank),
      .next_first(1'b0),
      .data_valid(gain_data_valid),
      .data_bank(gain_data_bank),
      .data_row(gain_data_row),
      .rd_mask(gain_rd_mask),
      .rd_gain(gain_rd_gain),
      .rd_parity_err(gain_rd_parity_err),
      .refill_wr(gain_refill_wr),
      .idle_bank(!live_bank),
      .parity_test(parity_test),
      .ram(gain_ram.slave)
  );

endmodule
