// Configuration state and bank control

module tcj_csr_cfg
  import tcj_pkg::*;
  import tcj_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,

    // Register writes, data already merged with the byte strobes
    input logic wr_ctrl,
    input logic wr_orbit_length,
    input logic wr_slot,
    input logic wr_irq_enable,
    input logic wr_thr,
    input logic [THR_INDEX_W-1:0] wr_thr_index,
    input logic wr_arm,
    input logic [ORBIT_W-1:0] wr_arm_minus_one,
    input logic wr_cancel,
    input logic [31:0] wr_data,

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
    output thr_t [N_BANKS-1:0] thr,
    output logic live_bank,
    output logic arm_pending,
    output logic [ORBIT_W-1:0] arm_orbit,
    output logic idle_locked,
    output logic refill_req,
    output logic swap,
    output logic unlock,
    output logic lock_end
);

  // Write the plain registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_test <= 1'b0;
      orbit_length <= BUNCH_W'(ORBIT_LENGTH_DEFAULT);
      slot <= '0;
      irq_enable <= '0;
    end else begin
      if (wr_ctrl) parity_test <= wr_data[CTRL_PARITY_TEST];
      if (wr_orbit_length) orbit_length <= wr_data[BUNCH_W-1:0];
      if (wr_slot) slot <= wr_data[ROT_BITS-1:0];
      if (wr_irq_enable) irq_enable <= wr_data[IRQ_W-1:0];
    end
  end

  // Bank lock from ARM to the end of the refill
  typedef enum logic [1:0] {
    BANK_OPEN,
    BANK_ARMED,
    BANK_REFILL
  } bank_state_e;

  bank_state_e bank_state;
  logic cancel;
  logic [ORBIT_W-1:0] arm_minus_one;
  logic cal_seen;
  logic jet_seen;

  assign arm_pending = bank_state == BANK_ARMED;
  assign idle_locked = bank_state != BANK_OPEN;
  assign refill_req = bank_state == BANK_REFILL;

  // Swap at the edge that moves the orbit counter onto the armed orbit
  assign swap = arm_pending && orbit_advance && (orbit == arm_minus_one);
  assign unlock = refill_req && frame_done && (frame_done_bank == live_bank)
      && (cal_seen || cal_refill_done) && (jet_seen || jet_refill_done);

  // A cancel loses against a swap at the same edge, which the event schedule has already taken
  assign cancel = wr_cancel && arm_pending && !swap;
  assign lock_end = unlock || cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_state <= BANK_OPEN;
      live_bank  <= 1'b0;
      arm_orbit  <= '0;
    end else begin
      if (wr_arm) arm_orbit <= wr_data;
      case (bank_state)
        BANK_OPEN: begin
          if (wr_arm) bank_state <= BANK_ARMED;
        end
        BANK_ARMED: begin
          if (swap) begin
            bank_state <= BANK_REFILL;
            live_bank  <= !live_bank;
          end else if (cancel) begin
            bank_state <= BANK_OPEN;
          end
        end
        BANK_REFILL: begin
          if (unlock) bank_state <= BANK_OPEN;
        end
        default: bank_state <= BANK_OPEN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (wr_arm) arm_minus_one <= wr_arm_minus_one;
  end

  // Refill completions since the swap, forgotten at a soft reset
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst || swap) begin
      cal_seen <= 1'b0;
      jet_seen <= 1'b0;
    end else begin
      if (cal_refill_done) cal_seen <= 1'b1;
      if (jet_refill_done) jet_seen <= 1'b1;
    end
  end

  // Write the idle thresholds, or refill them at unlock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thr <= {N_BANKS{THR_RESET}};
    end else if (unlock) begin
      thr[!live_bank] <= thr[live_bank];
    end else if (wr_thr) begin
      thr[!live_bank] <= thr_write(thr[!live_bank], wr_thr_index, wr_data);
    end
  end

endmodule
