// Spy map and sizes

package tcj_spy_pkg;

  import tcj_pkg::*;

  // Buffer sizes
  localparam int SPY_ROWS = 256;
  localparam int SPY_ROW_W = 8;
  localparam int SPY_EVENTS = SPY_ROWS / N_ETA;
  localparam int SPY_SLOT_W = $clog2(SPY_EVENTS);
  localparam int FRAME_STRIDE_W = 3;
  localparam int FRAME_ROWS = SPY_EVENTS << FRAME_STRIDE_W;
  localparam int FRAME_ROW_W = SPY_SLOT_W + FRAME_STRIDE_W;
  localparam int FRAME_WORD_W = 3;

  // Playback settings
  localparam int PLAY_EVENTS_W = 5;
  localparam int PLAY_PASSES_W = 16;

  typedef struct packed {
    logic [PLAY_PASSES_W-1:0] passes;
    logic [PLAY_EVENTS_W-1:0] events;
    logic [SPY_ROW_W-1:0] first_row;
  } play_cfg_t;

  localparam play_cfg_t PLAY_CFG_RESET = '{passes: 1, events: 1, first_row: 0};

  // Freeze condition
  typedef struct packed {
    logic orbit_en;
    logic bunch_en;
    logic [BUNCH_W-1:0] bunch;
  } cond_t;

  // Event record of one slot
  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic [TAG_W-1:0] tag;
    logic bank;
    logic [N_LANES-1:0] masked;
    logic [N_LANES-1:0] crc_error;
  } record_t;

  // Pages
  localparam int PAGE_LSB = 12;
  localparam logic [3:0] PAGE_SPY_REGS = 4'h3;
  localparam logic [3:0] PAGE_SPY_IN = 4'h4;
  localparam logic [3:0] PAGE_SPY_FRAME = 4'h5;

  // Register words on the spy page
  localparam int WORD_SPY_CTRL = 'h00;
  localparam int WORD_SPY_STATUS = 'h01;
  localparam int WORD_SPY_LANE = 'h02;
  localparam int WORD_SPY_COND = 'h03;
  localparam int WORD_SPY_COND_ORBIT = 'h04;
  localparam int WORD_SPY_FLAG_MASK = 'h05;
  localparam int WORD_PLAY_CTRL = 'h06;
  localparam int WORD_PLAY_CFG = 'h07;
  localparam logic [3:0] RECORD_BLOCK = 4'h1;

  // Register fields
  localparam int SPY_CTRL_ARM = 0;
  localparam int SPY_CTRL_FREEZE = 1;
  localparam int SPY_CTRL_ARM_FRAME = 2;
  localparam int PLAY_CTRL_START = 0;
  localparam int PLAY_CTRL_STOP = 1;
  localparam int SPY_STATUS_ARMED = 0;
  localparam int SPY_STATUS_FROZEN = 1;
  localparam int SPY_STATUS_HELD = 2;
  localparam int SPY_STATUS_PLAYING = 3;
  localparam int SPY_STATUS_FRAME_ONLY = 4;
  localparam int SPY_STATUS_FIRST_ROW = 8;
  localparam int SPY_STATUS_SLOT = 16;
  localparam int COND_BUNCH_EN = 16;
  localparam int COND_ORBIT_EN = 17;
  localparam int PLAY_CFG_EVENTS = 8;
  localparam int PLAY_CFG_PASSES = 16;
  localparam int RECORD_VALID = 16;

  // Fields of the frame's last word
  localparam int FRAME_BUNCH_LSB = 2 * LANE_W + 10;
  localparam int FRAME_FLAGS_LSB = 2 * LANE_W + 22;
  localparam int FRAME_ORBIT_LSB = 3 * LANE_W;

endpackage
