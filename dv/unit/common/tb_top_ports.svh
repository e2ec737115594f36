// Flat port groups of the unit testbench tops

`ifndef TB_TOP_PORTS_SVH
`define TB_TOP_PORTS_SVH

// Bank, reset and refill controls of a unit with calibration RAM
`define TB_CFG_PORTS \
    input logic live_bank, \
    input logic soft_rst, \
    input logic refill_req, \
    input logic parity_test

`define TB_CFG_WIRES(cfg) \
  assign cfg.live_bank = live_bank; \
  assign cfg.soft_rst = soft_rst; \
  assign cfg.refill_req = refill_req; \
  assign cfg.parity_test = parity_test;

// RAM window ports, driven by the C++ harness
`define TB_RAM_WINDOW_PORTS \
    input logic ram_req, \
    input logic ram_we, \
    input logic [5:0] ram_row, \
    input logic [3:0] ram_word, \
    input logic [31:0] ram_wdata, \
    output logic ram_ack, \
    output logic [31:0] ram_rdata

// Connect the ram_* ports to the owner's side of a RAM window
`define TB_RAM_WINDOW_WIRES(window) \
  assign window.req = ram_req; \
  assign window.we = ram_we; \
  assign window.row = ram_row; \
  assign window.word = ram_word; \
  assign window.wdata = ram_wdata; \
  assign ram_ack = window.ack; \
  assign ram_rdata = window.rdata;

// RAM window ports, answered by the C++ harness
`define TB_RAM_OWNER_PORTS(prefix) \
    output logic prefix``_req, \
    output logic prefix``_we, \
    output logic [5:0] prefix``_row, \
    output logic [3:0] prefix``_word, \
    output logic [31:0] prefix``_wdata, \
    input logic prefix``_ack, \
    input logic [31:0] prefix``_rdata

// Connect the csr side of a RAM window to the prefix_* ports
`define TB_RAM_OWNER_WIRES(window, prefix) \
  assign prefix``_req = window.req; \
  assign prefix``_we = window.we; \
  assign prefix``_row = window.row; \
  assign prefix``_word = window.word; \
  assign prefix``_wdata = window.wdata; \
  assign window.ack = prefix``_ack; \
  assign window.rdata = prefix``_rdata;

// Strip markers and fields other than the towers, in or out
`define TB_STRIP_PORTS(direction, prefix) \
    direction logic prefix``_valid, \
    direction logic prefix``_first, \
    direction logic prefix``_last, \
    direction logic [ETA_BITS-1:0] prefix``_eta, \
    direction logic [TAG_W-1:0] prefix``_tag, \
    direction logic prefix``_bank

// Drive a strip interface from the prefix_* ports
`define TB_STRIP_DRIVE_WIRES(strip, prefix) \
  assign strip.valid = prefix``_valid; \
  assign strip.first = prefix``_first; \
  assign strip.last = prefix``_last; \
  assign strip.eta = prefix``_eta; \
  assign strip.tag = prefix``_tag; \
  assign strip.bank = prefix``_bank;

`endif
