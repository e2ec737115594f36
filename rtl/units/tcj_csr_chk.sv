// Register block checker

module tcj_csr_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic [15:0] paddr,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic [31:0] orbit,
    input logic answer,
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
    input logic [2:0] lock,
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
    input logic [31:0] cnt_tmr,
    input logic write_copies_equal,
    input logic req_write,
    input logic [15:0] req_addr,
    input logic reg_write,
    input logic [8:0] selects,
    input logic [tcj_pkg::N_BANKS-1:0][tcj_csr_pkg::THR_INDEX_W:0] thr_selects,
    input logic [8+tcj_pkg::N_BANKS:0] loads
);

  import tcj_csr_pkg::*;

  // Decode the registered request on its own, as the reference for the
  // selects that the block registers from its setup-phase decode
  logic [9:0] req_word;
  logic req_reg_write;
  logic req_thr_idle;
  logic [8:0] selects_decoded;
  logic [8+tcj_pkg::N_BANKS:0] loads_decoded;

  assign req_word = req_addr[PAGE_LSB-1:2];
  assign req_reg_write = req_write && (req_addr[APB_ADDR_W-1:PAGE_LSB] == PAGE_REGS)
      && (req_addr[1:0] == 2'b00);
  assign req_thr_idle = (req_word >= 10'(WORD_THR_IDLE0)) && (req_word < 10'(WORD_THR_IDLE0 + THR_WORDS));
  assign selects_decoded = {
    req_word == 10'(WORD_CTRL),
    req_word == 10'(WORD_ORBIT_LENGTH),
    req_word == 10'(WORD_SLOT),
    req_word == 10'(WORD_IRQ_ENABLE),
    req_word == 10'(WORD_ARM),
    req_word == 10'(WORD_ARM_CANCEL),
    req_word == 10'(WORD_IRQ_STATUS),
    req_word == 10'(WORD_LANE_FAIL),
    req_word == 10'(WORD_LANE_CRC)
  } & {9{req_reg_write}};

  // A load is a checked register write (reg_write, set only for an aligned
  // write to the register page) to the load's word
  assign loads_decoded = {
    selects_decoded & {9{reg_write}}, {tcj_pkg::N_BANKS{reg_write && req_reg_write && req_thr_idle}}
  };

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

  // Responses, all from flops that the first edge with rst_n low clears
  a_quiet_after_reset_edge :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !spy_req && !cal_req && !jet_req);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_registers_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !ram_busy && !ram_start && !spy_busy && !spy_start |-> pready);

  // Answer from flops only. A register access ends in its first access cycle,
  // ORBIT and the ARM check use the counter of the setup phase, and a RAM or
  // spy answer ends the access one edge after its acknowledge.
  a_orbit_read_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && !pslverr && paddr == 16'(tcj_csr_pkg::WORD_ORBIT * 4)
    |-> prdata == $past(
      orbit
  ));

  a_arm_check_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && pwrite && pstrb == 4'hF && !$past(idle_locked)
        && paddr == 16'(tcj_csr_pkg::WORD_ARM * 4)
    |-> pslverr == !($signed(
      pwdata - $past(orbit)
  ) >= 32'sd2));

  a_answer_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) (cal_ack || jet_ack || spy_ack) |-> !pready);

  a_answer_ends_access :
  assert property (@(posedge clk) disable iff (!rst_n) answer |=> pready);

  a_wait_ends_by_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ram_busy || spy_busy
  ) && pready |-> $past(
      answer
  ));

  // Spy forwarding
  a_spy_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req |=> !spy_req);

  a_spy_req_in_first_access :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req |-> psel && penable && !spy_busy
      && !ram_busy && paddr >= 16'h3000);

  a_spy_req_registered :
  assert property (@(posedge clk) disable iff (!rst_n) spy_req == $past(
      rst_n && psel && !penable && paddr >= 16'h3000
  ));

  // Keep every write copy and select equal to the request it was loaded with
  a_write_copies :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> write_copies_equal);

  a_write_selects :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> selects == selects_decoded
      && thr_selects == {tcj_pkg::N_BANKS{req_reg_write && req_thr_idle, req_word[THR_INDEX_W-1:0]}});

  a_loads_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) loads == loads_decoded);

  a_spy_waits_for_ack :
  assert property (@(posedge clk) disable iff (!rst_n) spy_busy |-> !pready);

  a_spy_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) spy_busy |-> !spy_req);

  // RAM window handshake
  a_cal_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cal_req |=> !cal_req);

  a_jet_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) jet_req |=> !jet_req);

  a_cal_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) cal_req |-> ##4 cal_ack);

  a_cal_ack_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) cal_ack |-> $past(cal_req, 4));

  a_jet_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) jet_req |-> ##4 jet_ack);

  a_jet_ack_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) jet_ack |-> $past(jet_req, 4));

  // Decide the lock at the setup edge, because the request leaves one edge
  // later and a lock voted in by an upset at that edge must not refuse it
  a_window_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (cal_req || jet_req) |-> !$past(idle_locked));

  // Bank lock
  a_lock_covers_arm_and_refill :
  assert property (@(posedge clk) disable iff (!rst_n) (arm_pending || refill_req) |-> idle_locked);

  // Only the same bit upset in two copies sets two lock bits, and the third
  // copy then disagrees for that cycle
  a_lock_one_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (arm_pending && refill_req) |-> own_mismatch);

  // The lock can have lost its armed and cancel bits only by a double upset in
  // the cycle of the swap or the one before
  a_swap_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
    swap |-> (arm_pending || lock[2] || own_mismatch || $past(own_mismatch)) && !refill_req);

  // The lock shows the refill phase exactly while the refill is requested
  a_refill_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) refill_req == lock[1] || own_mismatch);

  a_unlock_after_refill :
  assert property (@(posedge clk) disable iff (!rst_n) unlock |-> refill_req);

  // The registers take the swap at the edge the event schedule reports it
  a_ctl_swap_matches :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_swap == swap);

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
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .orbit(status.orbit),
    .answer(ram_ack || spy_ack),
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
    .lock(u_cfg.bank_state_bits),
    .refill_req(cfg.refill_req),
    .soft_rst(cfg.soft_rst),
    .swap(swap),
    .ctl_swap(cfg.swap),
    .unlock(unlock),
    .own_mismatch(cfg_mismatch || soft_rst_mismatch),
    .copy_mismatch(tmr_mismatch),
    .tmr_seen(u_status.tmr_seen),
    .cnt_clear(u_status.clear_copy[tcj_csr_pkg::CNT_TMR]),
    .irq_tmr(irq_status[tcj_csr_pkg::IRQ_TMR]),
    .cnt_tmr(counter[tcj_csr_pkg::CNT_TMR]),
    .write_copies_equal(write_copy == {WriteCopies{req_wdata, req_strb}}),
    .req_write(req_write),
    .req_addr(req_addr),
    .reg_write(reg_write),
    .selects({
      sel_ctrl,
      sel_orbit_length,
      sel_slot,
      sel_irq_enable,
      sel_arm,
      sel_arm_cancel,
      sel_irq_status,
      sel_lane_fail,
      sel_lane_crc
    }),
    .thr_selects(thr_select),
    .loads({
      wr_ctrl,
      wr_orbit_length,
      wr_slot,
      wr_irq_enable,
      wr_arm,
      reg_write && sel_arm_cancel,
      reg_write && sel_irq_status,
      reg_write && sel_lane_fail,
      reg_write && sel_lane_crc,
      wr_thr
    })
);
