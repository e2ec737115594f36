// Register map

package tcj_csr_pkg;

  import tcj_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h54434A01;
  localparam int APB_ADDR_W = 16;

  // Pages of the address map
  localparam int PAGE_LSB = 12;
  localparam logic [3:0] PAGE_REGS = 4'h0;
  localparam logic [3:0] PAGE_CAL_ROW = 4'h1;
  localparam logic [3:0] PAGE_JET_ROW = 4'h2;
  localparam int CAL_ROW_SHIFT = 6;
  localparam int JET_ROW_SHIFT = 5;

  // Pages from here up belong to the spy unit
  localparam logic [3:0] PAGE_SPY = 4'h3;

  // Register words on page 0
  localparam int WORD_ID = 'h00;
  localparam int WORD_BUILD = 'h01;
  localparam int WORD_CTRL = 'h02;
  localparam int WORD_STATUS = 'h03;
  localparam int WORD_ORBIT_LENGTH = 'h04;
  localparam int WORD_SLOT = 'h05;
  localparam int WORD_BUNCH = 'h06;
  localparam int WORD_ORBIT = 'h07;
  localparam int WORD_ARM = 'h08;
  localparam int WORD_ARM_CANCEL = 'h09;
  localparam int WORD_IRQ_STATUS = 'h0A;
  localparam int WORD_IRQ_ENABLE = 'h0B;
  localparam int WORD_LANE_LOCKED = 'h0C;
  localparam int WORD_LANE_FAIL = 'h0D;
  localparam int WORD_LANE_CRC = 'h0E;
  localparam int WORD_TIMING = 'h0F;
  localparam int WORD_CNT0 = 'h10;
  localparam int WORD_LANE_CNT0 = 'h40;
  localparam int WORD_THR_IDLE0 = 'h80;
  localparam int WORD_THR_LIVE0 = 'h90;

  // CTRL bits
  localparam int CTRL_SOFT_RESET = 0;
  localparam int CTRL_PARITY_TEST = 1;
  localparam int CTRL_CNT_CLEAR = 2;

  // STATUS bits
  localparam int STATUS_LIVE_BANK = 0;
  localparam int STATUS_ARM_PENDING = 1;
  localparam int STATUS_IDLE_LOCKED = 2;
  localparam int STATUS_SYNCED = 3;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int IRQ_W = 11;
  localparam int IRQ_LANE = 0;
  localparam int IRQ_CRC = 1;
  localparam int IRQ_CAL_PARITY = 2;
  localparam int IRQ_JET_PARITY = 3;
  localparam int IRQ_MARKER = 4;
  localparam int IRQ_SWAP = 5;
  localparam int IRQ_UNLOCK = 6;
  localparam int IRQ_SLOT_DROP = 7;
  localparam int IRQ_TMR = 8;
  localparam int IRQ_SPY_FROZEN = 9;
  localparam int IRQ_PLAY_DONE = 10;

  // Bits a W1C write can clear, in IRQ_STATUS or the lane sticky registers
  localparam int CLEAR_W = N_LANES > IRQ_W ? N_LANES : IRQ_W;

  // Counters in address order
  localparam int N_COUNTERS = 8;
  localparam int CNT_LANE_FAIL = 0;
  localparam int CNT_CRC = 1;
  localparam int CNT_CAL_PARITY = 2;
  localparam int CNT_JET_PARITY = 3;
  localparam int CNT_MARKER = 4;
  localparam int CNT_SLOT_DROP = 5;
  localparam int CNT_FRAMES = 6;
  localparam int CNT_TMR = 7;
  localparam int CNT_W = 32;
  localparam int LANE_CNT_W = 16;

  // Field limits
  localparam int ORBIT_LENGTH_MIN = 2;
  localparam int THR_WORDS = 8;
  localparam int THR_INDEX_W = 3;
  localparam int THR_SLOPE_LSB = 16;
  localparam int EG_SHAPE_EN_BIT = 8;

  localparam thr_t THR_RESET = '{
      jet_seed_thr: 16'd320,
      ht_thr: 16'd120,
      eg_seed_thr: 16'd128,
      eg_clus_thr: 16'd32,
      eg_hoe_max: HOE_W'(2),
      eg_shape_en: 1'b0,
      eg_iso_base: 16'd256,
      eg_iso_slope: 8'd26,
      tau_clus_thr: 16'd32,
      tau_iso_base: 16'd512,
      tau_iso_slope: 8'd26
  };

  // Register view of one threshold word
  function automatic logic [31:0] thr_read(input thr_t thr, input logic [THR_INDEX_W-1:0] index);
    logic [31:0] value;
    value = '0;
    case (index)
      3'd0: value[15:0] = thr.jet_seed_thr;
      3'd1: value[15:0] = thr.ht_thr;
      3'd2: value[15:0] = thr.eg_seed_thr;
      3'd3: value[15:0] = thr.eg_clus_thr;
      3'd4: begin
        value[HOE_W-1:0] = thr.eg_hoe_max;
        value[EG_SHAPE_EN_BIT] = thr.eg_shape_en;
      end
      3'd5: begin
        value[15:0] = thr.eg_iso_base;
        value[THR_SLOPE_LSB+:8] = thr.eg_iso_slope;
      end
      3'd6: value[15:0] = thr.tau_clus_thr;
      default: begin
        value[15:0] = thr.tau_iso_base;
        value[THR_SLOPE_LSB+:8] = thr.tau_iso_slope;
      end
    endcase
    return value;
  endfunction

  function automatic thr_t thr_write(input thr_t thr, input logic [THR_INDEX_W-1:0] index,
                                     input logic [31:0] value);
    thr_t next;
    next = thr;
    case (index)
      3'd0: next.jet_seed_thr = value[15:0];
      3'd1: next.ht_thr = value[15:0];
      3'd2: next.eg_seed_thr = value[15:0];
      3'd3: next.eg_clus_thr = value[15:0];
      3'd4: begin
        next.eg_hoe_max  = value[HOE_W-1:0];
        next.eg_shape_en = value[EG_SHAPE_EN_BIT];
      end
      3'd5: begin
        next.eg_iso_base  = value[15:0];
        next.eg_iso_slope = value[THR_SLOPE_LSB+:8];
      end
      3'd6: next.tau_clus_thr = value[15:0];
      default: begin
        next.tau_iso_base  = value[15:0];
        next.tau_iso_slope = value[THR_SLOPE_LSB+:8];
      end
    endcase
    return next;
  endfunction

endpackage
