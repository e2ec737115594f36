// Register block testbench top

`include "tb_top_ports.svh"

module tb_csr_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [7:0] build_n_eta,
    output logic [7:0] build_n_phi,
    output logic [7:0] build_jet_win,
    output logic [7:0] build_n_jet,

    // APB4
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    // Configuration out
    output logic [N_BANKS*$bits(thr_t)-1:0] thr,
    output logic live_bank,
    output logic soft_rst,
    output logic [BUNCH_W-1:0] orbit_length,
    output logic [ROT_BITS-1:0] slot,
    output logic arm_pending,
    output logic [ORBIT_W-1:0] arm_orbit,
    output logic refill_req,
    output logic parity_test,

    // Bank events in
    input logic swap,
    input logic frame_done,
    input logic frame_done_bank,
    input logic cal_refill_done,
    input logic jet_refill_done,

    // RAM windows
    `TB_RAM_OWNER_PORTS(cal),
    `TB_RAM_OWNER_PORTS(jet),

    // Spy bus
    output logic spy_req,
    output logic spy_we,
    output logic [15:0] spy_addr,
    output logic [31:0] spy_wdata,
    output logic [3:0] spy_strb,
    input logic spy_ack,
    input logic spy_err,
    input logic [31:0] spy_rdata,
    input logic spy_frozen_event,
    input logic spy_play_done_event,
    input logic spy_tmr_mismatch,

    // Status in
    input logic [N_LANES-1:0] lane_locked,
    input logic [N_LANES-1:0] lane_fail,
    input logic [N_LANES-1:0] lane_crc,
    input logic cal_parity,
    input logic jet_parity,
    input logic marker_err,
    input logic slot_drop,
    input logic frame_sent,
    input logic synced,
    input logic orbit_advance,
    input logic [BUNCH_W-1:0] bunch,
    input logic [ORBIT_W-1:0] orbit
);

  assign build_n_eta   = 8'(N_ETA);
  assign build_n_phi   = 8'(N_PHI);
  assign build_jet_win = 8'(JET_WIN);
  assign build_n_jet   = 8'(N_JET);

  tcj_cfg_if cfg ();
  tcj_ram_if cal_ram ();
  tcj_ram_if jet_ram ();
  tcj_status_if status ();
  tcj_spy_bus_if spy ();

  assign thr = cfg.thr;
  assign live_bank = cfg.live_bank;
  assign soft_rst = cfg.soft_rst;
  assign orbit_length = cfg.orbit_length;
  assign slot = cfg.slot;
  assign arm_pending = cfg.arm_pending;
  assign arm_orbit = cfg.arm_orbit;
  assign refill_req = cfg.refill_req;
  assign parity_test = cfg.parity_test;
  assign cfg.swap = swap;
  assign cfg.frame_done = frame_done;
  assign cfg.frame_done_bank = frame_done_bank;
  assign cfg.cal_refill_done = cal_refill_done;
  assign cfg.jet_refill_done = jet_refill_done;

  `TB_RAM_OWNER_WIRES(cal_ram, cal)
  `TB_RAM_OWNER_WIRES(jet_ram, jet)

  assign spy_req = spy.req;
  assign spy_we = spy.we;
  assign spy_addr = spy.addr;
  assign spy_wdata = spy.wdata;
  assign spy_strb = spy.strb;
  assign spy.ack = spy_ack;
  assign spy.err = spy_err;
  assign spy.rdata = spy_rdata;
  assign spy.frozen_event = spy_frozen_event;
  assign spy.play_done_event = spy_play_done_event;
  assign spy.tmr_mismatch = spy_tmr_mismatch;

  assign status.lane_locked = lane_locked;
  assign status.lane_fail = lane_fail;
  assign status.lane_crc = lane_crc;
  assign status.cal_parity = cal_parity;
  assign status.jet_parity = jet_parity;
  assign status.marker_err = marker_err;
  assign status.slot_drop = slot_drop;
  assign status.frame_sent = frame_sent;
  assign status.synced = synced;
  assign status.ctl_tmr_mismatch = 1'b0;
  assign status.orbit_advance = orbit_advance;
  assign status.bunch = bunch;
  assign status.orbit = orbit;

  tcj_csr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg(cfg.csr),
      .cal_ram(cal_ram.master),
      .jet_ram(jet_ram.master),
      .status(status.csr),
      .spy(spy.master),
      .irq(irq)
  );

endmodule
