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
    input logic spy_busy,
    input logic spy_start,
    input logic spy_req,
    input logic spy_ack,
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
    input logic unlock,
    input logic own_mismatch,
    input logic copy_mismatch,
    input logic tmr_seen,
    input logic cnt_clear,
    input logic irq_tmr,
    input logic [31:0] cnt_tmr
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
    psel && penable && !ram_busy && !ram_start && !spy_busy && !spy_start |-> pready);

  // Spy forwarding
  a_spy_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req |=> !spy_req);

  a_spy_req_in_first_access :
  assert property (@(posedge clk) spy_req |-> rst_n && psel && penable && !spy_busy && !ram_busy
      && paddr >= 16'h3000);

  a_spy_waits_for_ack :
  assert property (@(posedge clk) disable iff (!rst_n) spy_busy |-> pready == spy_ack);

  a_spy_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) spy_busy |-> !spy_req);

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

  // Copy disagreement reaches IRQ_STATUS.TMR and CNT_TMR two edges later
  a_copies_agree_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(!rst_n) |-> !own_mismatch);

  a_tmr_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) copy_mismatch |=> tmr_seen);

  a_tmr_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n) tmr_seen |=> irq_tmr);

  a_tmr_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    tmr_seen && !cnt_clear && cnt_tmr != '1 |=> cnt_tmr == $past(
      cnt_tmr
  ) + 32'd1);

  a_tmr_count_only_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) !tmr_seen && !cnt_clear |=> cnt_tmr == $past(
      cnt_tmr
  ));

  a_soft_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> !soft_rst);

  // Cover a counted copy disagreement
  c_tmr_counted :
  cover property (@(posedge clk) disable iff (!rst_n) tmr_seen && !cnt_clear);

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
    .spy_busy(spy_busy),
    .spy_start(spy_start),
    .spy_req(spy.req),
    .spy_ack(spy.ack),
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
    .unlock(unlock),
    .own_mismatch(cfg_mismatch || soft_rst_mismatch),
    .copy_mismatch(tmr_mismatch),
    .tmr_seen(u_status.tmr_mismatch_q),
    .cnt_clear(cnt_clear),
    .irq_tmr(irq_status[tcj_csr_pkg::IRQ_TMR]),
    .cnt_tmr(counter[tcj_csr_pkg::CNT_TMR])
);
