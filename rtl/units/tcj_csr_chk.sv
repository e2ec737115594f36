// Register block checker

module tcj_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic [15:0] paddr,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic ram_busy,
    input logic ram_start,
    input logic cal_req,
    input logic cal_ack,
    input logic jet_req,
    input logic jet_ack,
    input logic idle_locked,
    input logic arm_pending,
    input logic refill_req,
    input logic soft_rst,
    input logic swap,
    input logic ctl_swap,
    input logic unlock
);

  // APB master rules the slave relies on
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Responses
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_registers_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !ram_busy && !ram_start |-> pready);

  // RAM window handshake
  a_cal_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cal_req |=> !cal_req);

  a_jet_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) jet_req |=> !jet_req);

  a_cal_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) cal_req |-> ##[1:3] cal_ack);

  a_jet_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) jet_req |-> ##[1:3] jet_ack);

  a_window_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (cal_req || jet_req) |-> !idle_locked);

  // Bank lock
  a_lock_covers_arm_and_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arm_pending || refill_req) |-> idle_locked && !(arm_pending && refill_req));

  a_swap_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> arm_pending);

  a_unlock_after_refill :
  assert property (@(posedge clk) disable iff (!rst_n) unlock |-> refill_req);

  // The event schedule swaps at the same edge, or reports it one cycle later
  a_ctl_swap_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_swap |-> swap || $past(swap));

  a_swap_seen_by_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      swap
  ) && !$past(
      ctl_swap
  ) |-> ctl_swap);

  a_soft_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> !soft_rst);

endmodule

bind tcj_csr tcj_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .paddr(paddr),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .ram_busy(ram_busy),
    .ram_start(ram_start),
    .cal_req(cal_ram.req),
    .cal_ack(cal_ram.ack),
    .jet_req(jet_ram.req),
    .jet_ack(jet_ram.ack),
    .idle_locked(idle_locked),
    .arm_pending(arm_pending),
    .refill_req(cfg.refill_req),
    .soft_rst(cfg.soft_rst),
    .swap(swap),
    .ctl_swap(cfg.swap),
    .unlock(unlock)
);
