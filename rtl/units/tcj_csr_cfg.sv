// Configuration state and bank control

module tcj_csr_cfg
  import tcj_pkg::*;
  import tcj_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    // Register writes, each merged here with the byte strobes
    input logic wr_ctrl,
    input logic wr_orbit_length,
    input logic wr_slot,
    input logic wr_irq_enable,
    input logic wr_arm,
    input logic wr_cancel,
    input logic [31:0] wr_data,
    input logic [3:0] wr_strb,

    // Threshold writes to the idle bank, with a copy of the data per bank
    input logic [N_BANKS-1:0] wr_thr,
    input logic [N_BANKS-1:0][THR_INDEX_W-1:0] wr_thr_index,
    input logic [N_BANKS-1:0][31:0] wr_thr_data,
    input logic [N_BANKS-1:0][3:0] wr_thr_strb,

    // Orbit and bank events
    input logic [ORBIT_W-1:0] orbit,
    input logic orbit_advance,
    input logic frame_done,
    input logic frame_done_bank,
    input logic cal_refill_done,
    input logic jet_refill_done,

    // Configuration
    output logic parity_test,
    output logic [BUNCH_W-1:0] orbit_length,
    output logic [ROT_BITS-1:0] slot,
    output logic [IRQ_W-1:0] irq_enable,
    output logic [IRQ_W-1:0] irq_enable_next,
    output thr_t [N_BANKS-1:0] thr,
    output logic live_bank,
    output logic arm_pending,
    output logic [ORBIT_W-1:0] arm_orbit,
    output logic idle_locked,
    output logic refill_req,
    output logic swap,
    output logic unlock,
    output logic lock_end,
    output logic mismatch
);

  localparam int ThrW = $bits(thr_t);
  localparam int PlainRegs = 10;

  // Bank lock from ARM to the end of the refill
  localparam int LockArmed = 0;
  localparam int LockRefill = 1;
  localparam int LockCancel = 2;

  // Give each lock phase a bit of its own, so arm_pending leaves as a voted
  // flop with no decode after the vote
  typedef enum logic [2:0] {
    BANK_OPEN   = 3'b000,
    BANK_ARMED  = 3'b001,
    BANK_REFILL = 3'b010,
    BANK_CANCEL = 3'b100
  } bank_state_e;

  logic [2:0] bank_state_bits;
  logic schedule_armed;
  bank_state_e bank_state;
  bank_state_e bank_state_next;
  logic cancelling;
  logic cancel;
  logic cancel_done;
  logic refill_req_next;
  logic [1:0] refill_seen;
  logic [1:0] refill_seen_next;
  logic cal_seen;
  logic jet_seen;

  assign bank_state = bank_state_e'(bank_state_bits);
  assign arm_pending = bank_state_bits[LockArmed];
  assign idle_locked = |bank_state_bits || refill_req || swap;
  assign cal_seen = refill_seen[0];
  assign jet_seen = refill_seen[1];

  // Treat every code other than OPEN and ARMED as a cancel in progress while
  // no refill is requested. Only a double upset makes the unused codes, or a
  // refill code without the request.
  assign cancelling = !refill_req && (bank_state_bits[LockRefill] || bank_state_bits[LockCancel]);

  // Follow the swap one edge after the event schedule took it, when the
  // registered advance shows the orbit counter on the armed orbit. Test the
  // ARM_PENDING that the schedule saw before that edge, because a double
  // upset can leave the lock with neither its armed nor its cancel bit in the
  // cycle after. Hold the lock in the cycle of the swap for the same reason.
  assign swap = schedule_armed && orbit_advance && (orbit == arm_orbit);
  assign unlock = refill_req && frame_done && (frame_done_bank == live_bank)
      && (cal_seen || cal_refill_done) && (jet_seen || jet_refill_done);

  // A cancel withdraws the arm from the event schedule at once, but opens the
  // lock only one edge later. The schedule may have swapped at the cancel
  // edge itself, and that swap wins.
  assign cancel = wr_cancel && arm_pending && !swap;
  assign cancel_done = cancelling && !swap;
  assign lock_end = unlock || cancel_done;

  // Step the bank lock
  // The refill request is held apart from the lock, so a double upset of the
  // lock during the refill neither opens it nor reaches the datapath, and the
  // lock takes the refill code again at the next edge.
  always_comb begin
    if (swap) begin
      bank_state_next = BANK_REFILL;
    end else if (refill_req) begin
      bank_state_next = unlock ? BANK_OPEN : BANK_REFILL;
    end else begin
      case (bank_state)
        BANK_OPEN: bank_state_next = wr_arm ? BANK_ARMED : BANK_OPEN;
        BANK_ARMED: bank_state_next = cancel ? BANK_CANCEL : BANK_ARMED;
        default: bank_state_next = BANK_OPEN;
      endcase
    end
  end

  assign refill_req_next = swap || (refill_req && !unlock);

  // Collect refill completions since the swap, forgotten at a soft reset
  always_comb begin
    if (soft_rst || swap) begin
      refill_seen_next = '0;
    end else begin
      refill_seen_next = refill_seen | {jet_refill_done, cal_refill_done};
    end
  end

  // Merge each write with the register's own voted value
  logic [31:0] wr_mask;
  logic parity_test_merged;
  logic [BUNCH_W-1:0] orbit_length_merged;
  logic [ROT_BITS-1:0] slot_merged;
  logic [IRQ_W-1:0] irq_enable_merged;
  logic [ORBIT_W-1:0] arm_orbit_merged;

  assign wr_mask = strobe_mask(wr_strb);
  assign parity_test_merged = wr_mask[CTRL_PARITY_TEST] ? wr_data[CTRL_PARITY_TEST] : parity_test;
  assign orbit_length_merged = BUNCH_W'(merge_bytes(32'(orbit_length), wr_mask, wr_data));
  assign slot_merged = ROT_BITS'(merge_bytes(32'(slot), wr_mask, wr_data));
  assign irq_enable_merged = IRQ_W'(merge_bytes(32'(irq_enable), wr_mask, wr_data));
  assign arm_orbit_merged = merge_bytes(arm_orbit, wr_mask, wr_data);

  // Give the interrupt flop the enable it will hold after this edge
  assign irq_enable_next = wr_irq_enable ? irq_enable_merged : irq_enable;

  // Hold every setting in three voted copies
  logic [PlainRegs+N_BANKS-1:0] copy_mismatch;

  tcj_tmr #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tmr_parity_test (
      .clk(clk),
      .rst_n(rst_n),
      .load(wr_ctrl),
      .load_value(parity_test_merged),
      .value(parity_test),
      .mismatch(copy_mismatch[0])
  );

  tcj_tmr #(
      .WIDTH(BUNCH_W),
      .RESET_VALUE(BUNCH_W'(ORBIT_LENGTH_DEFAULT))
  ) u_tmr_orbit_length (
      .clk(clk),
      .rst_n(rst_n),
      .load(wr_orbit_length),
      .load_value(orbit_length_merged),
      .value(orbit_length),
      .mismatch(copy_mismatch[1])
  );

  tcj_tmr #(
      .WIDTH(ROT_BITS),
      .RESET_VALUE('0)
  ) u_tmr_slot (
      .clk(clk),
      .rst_n(rst_n),
      .load(wr_slot),
      .load_value(slot_merged),
      .value(slot),
      .mismatch(copy_mismatch[2])
  );

  tcj_tmr #(
      .WIDTH(IRQ_W),
      .RESET_VALUE('0)
  ) u_tmr_irq_enable (
      .clk(clk),
      .rst_n(rst_n),
      .load(wr_irq_enable),
      .load_value(irq_enable_merged),
      .value(irq_enable),
      .mismatch(copy_mismatch[3])
  );

  tcj_tmr #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tmr_live_bank (
      .clk(clk),
      .rst_n(rst_n),
      .load(swap),
      .load_value(!live_bank),
      .value(live_bank),
      .mismatch(copy_mismatch[4])
  );

  tcj_tmr #(
      .WIDTH(3),
      .RESET_VALUE(BANK_OPEN)
  ) u_tmr_bank_state (
      .clk(clk),
      .rst_n(rst_n),
      .load(1'b1),
      .load_value(bank_state_next),
      .value(bank_state_bits),
      .mismatch(copy_mismatch[5])
  );

  tcj_tmr #(
      .WIDTH(ORBIT_W),
      .RESET_VALUE('0)
  ) u_tmr_arm_orbit (
      .clk(clk),
      .rst_n(rst_n),
      .load(wr_arm),
      .load_value(arm_orbit_merged),
      .value(arm_orbit),
      .mismatch(copy_mismatch[6])
  );

  tcj_tmr #(
      .WIDTH(2),
      .RESET_VALUE('0)
  ) u_tmr_refill_seen (
      .clk(clk),
      .rst_n(rst_n),
      .load(1'b1),
      .load_value(refill_seen_next),
      .value(refill_seen),
      .mismatch(copy_mismatch[7])
  );

  // Keep the ARM_PENDING that the event schedule saw before this edge
  tcj_tmr #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tmr_schedule_armed (
      .clk(clk),
      .rst_n(rst_n),
      .load(1'b1),
      .load_value(arm_pending),
      .value(schedule_armed),
      .mismatch(copy_mismatch[8])
  );

  tcj_tmr #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_tmr_refill_req (
      .clk(clk),
      .rst_n(rst_n),
      .load(1'b1),
      .load_value(refill_req_next),
      .value(refill_req),
      .mismatch(copy_mismatch[9])
  );

  // Write the idle thresholds, or refill them from the live bank at unlock
  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic idle;
    logic load;
    logic [31:0] merged;
    thr_t load_value;

    assign idle = live_bank != 1'(b);
    assign load = idle && (unlock || wr_thr[b]);
    assign merged = merge_bytes(
        thr_read(thr[b], wr_thr_index[b]), strobe_mask(wr_thr_strb[b]), wr_thr_data[b]
    );
    assign load_value = unlock ? thr[live_bank] : thr_write(thr[b], wr_thr_index[b], merged);

    tcj_tmr #(
        .WIDTH(ThrW),
        .RESET_VALUE(THR_RESET)
    ) u_tmr_thr (
        .clk(clk),
        .rst_n(rst_n),
        .load(load),
        .load_value(load_value),
        .value(thr[b]),
        .mismatch(copy_mismatch[PlainRegs+b])
    );
  end

  assign mismatch = |copy_mismatch;

endmodule
