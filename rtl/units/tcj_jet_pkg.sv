// Jet finder definitions

package tcj_jet_pkg;
  import tcj_pkg::*;

  // Window
  localparam int WIN = JET_WIN;
  localparam int HALF = JET_H;
  localparam int RING_W = WIN + 2;

  // Wide sums are carried as a 16-bit low slice and a high slice one cycle behind
  localparam int LO_W = 16;
  localparam int HI_W = 8;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [HI_W-1:0] hi_t;

  // Pile-up and calibration arithmetic
  localparam int K_W = 12;
  localparam int Q_W = 34;
  localparam int E_W = 24;
  localparam int PROD_W = 34;
  localparam int BIN_IN_W = 16;

  // Strip record carried along the pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic sel;
    logic bank;
    logic [TAG_W-1:0] tag;
    logic [ETA_BITS-1:0] eta;
  } strip_ctl_t;

  // Strip ownership and clearing by the window's select bit
  function automatic logic owned(input strip_ctl_t record, input logic sel);
    // verilator lint_off UNUSEDSIGNAL
    // Ownership reads the valid and select fields only
    strip_ctl_t copy;
    // verilator lint_on UNUSEDSIGNAL
    copy = record;
    return copy.valid && (copy.sel == sel);
  endfunction

  function automatic logic clears(input strip_ctl_t record, input logic sel);
    // verilator lint_off UNUSEDSIGNAL
    // Clearing reads the valid, first and select fields only
    strip_ctl_t copy;
    // verilator lint_on UNUSEDSIGNAL
    copy = record;
    return copy.valid && copy.first && (copy.sel == sel);
  endfunction

  // Phi columns of one eta-sum or seed slice, one group of jet slots
  localparam int SLICE_COLS = 4;
  localparam int N_SLICES = N_PHI / SLICE_COLS;

  // Phi columns served by one copy of an eta-sum select, about 50 flops for each copy
  localparam int SUM_COPY_COLS = 1;

  // Eta-sum selects, grouped by the registers that read them
  typedef struct packed {
    logic [1:0] enter;
    logic [1:0] leave;
  } side_select_t;

  typedef struct packed {
    logic [1:0] lo;
    logic [1:0] hi;
  } clear_select_t;

  typedef struct packed {
    logic centre_lo;
    logic centre_hi;
    logic lower_lo;
    logic lower_hi;
    logic upper_lo;
    logic upper_hi;
  } annulus_select_t;

  typedef struct packed {
    logic [1:0] enter_lo;
    logic [1:0] leave_lo;
    logic [1:0] enter_hi;
    logic [1:0] leave_hi;
  } window_select_t;

  typedef struct packed {
    logic lo;
    logic hi;
  } out_select_t;

  typedef struct packed {
    side_select_t side;
    clear_select_t side_clear;
    annulus_select_t annulus;
    window_select_t window;
    clear_select_t window_clear;
    out_select_t out;
  } eta_select_t;

  // Seed selects: threshold, centre valid and the ownership of every window strip
  typedef struct packed {
    logic [15:0] thr;
    logic centre_valid;
    logic [WIN-1:0] strip_owned;
  } seed_select_t;

  // Centre c leaves the output register h + 14 cycles after strip c is sampled
  localparam int UNIT_LAT = HALF + 15;
  localparam int CTL_DEPTH = HALF + 14;

  // Strip record ages of the gain read, its RAM data, its recoded row and the output slots
  localparam int GAIN_READ_AGE = HALF + 7;
  localparam int GAIN_DATA_AGE = HALF + 9;
  localparam int GAIN_ROW_AGE = HALF + 10;
  localparam int SLOT_OUT_AGE = HALF + 13;

  // Peak map register and the delay from it to the group objects of its strip
  localparam int PEAK_AGE = HALF + 4;
  localparam int PLATEAU_DELAY = SLOT_OUT_AGE + 1 - PEAK_AGE;

  // Object fields computed per group, ahead of the plateau tracker
  typedef struct packed {
    logic [OBJ_QUAL_W-1:0] quality;
    logic [OBJ_ET_W-1:0]   et;
  } jet_pay_t;

  // Radix-4 Booth digit of 0, 1 or 2 with a sign
  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } booth_t;

  localparam int K_DIGITS = K_W / 2 + 1;
  localparam int GAIN_DIGITS = GAIN_W / 2 + 1;

  // Recode bits 2i+1, 2i and 2i-1 of a multiplier
  function automatic booth_t booth_digit(input logic [2:0] bits);
    booth_t digit;
    digit.once = bits[1] ^ bits[0];
    digit.twice = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    digit.negative = bits[2] && !(bits[1] && bits[0]);
    return digit;
  endfunction

  // Rows of a window of half-width h around eta ce that lie inside the event
  function automatic int rows_inside(input int ce, input int half);
    int low;
    int high;
    low  = (ce - half < 0) ? 0 : ce - half;
    high = (ce + half > N_ETA - 1) ? N_ETA - 1 : ce + half;
    return high - low + 1;
  endfunction

  // Jet over annulus area ratio, 10 fraction bits, rounded
  function automatic logic [K_W-1:0] pileup_k(input int ce);
    int jet_towers;
    int annulus_towers;
    jet_towers = WIN * rows_inside(ce, HALF);
    annulus_towers = RING_W * rows_inside(ce, HALF + 1) - jet_towers;
    return K_W'((2048 * jet_towers + annulus_towers) / (2 * annulus_towers));
  endfunction

  function automatic int pileup_k_max();
    int k_max;
    k_max = 0;
    for (int ce = 0; ce < N_ETA; ce++) begin
      int jet_towers;
      int annulus_towers;
      int k;
      jet_towers = WIN * rows_inside(ce, HALF);
      annulus_towers = RING_W * rows_inside(ce, HALF + 1) - jet_towers;
      k = (2048 * jet_towers + annulus_towers) / (2 * annulus_towers);
      if (k > k_max) k_max = k;
    end
    return k_max;
  endfunction

  // Phi index around the ring
  function automatic int wrap(input int phi);
    return (phi + 2 * N_PHI) % N_PHI;
  endfunction

  // Bin of a whole-GeV jet ET, clamped to the raw tower range
  function automatic logic [BIN_W-1:0] jet_bin(input logic [BIN_IN_W-1:0] whole);
    logic [RAW_ET_W-1:0] clamped;
    clamped = (whole > BIN_IN_W'(RAW_ET_SAT)) ? RAW_ET_SAT : whole[RAW_ET_W-1:0];
    return et_bin(clamped);
  endfunction

endpackage
