// Tisdale-CJT shared definitions

`ifndef TCJ_N_ETA
`define TCJ_N_ETA 32
`endif
`ifndef TCJ_N_PHI
`define TCJ_N_PHI 64
`endif
`ifndef TCJ_JET_WIN
`define TCJ_JET_WIN 9
`endif
`ifndef TCJ_N_JET
`define TCJ_N_JET 12
`endif

package tcj_pkg;

  // Build parameters
  localparam int N_ETA = `TCJ_N_ETA;
  localparam int N_PHI = `TCJ_N_PHI;
  localparam int JET_WIN = `TCJ_JET_WIN;
  localparam int N_JET = `TCJ_N_JET;
  localparam int N_EG = 12;
  localparam int N_TAU = 8;

  // Derived sizes
  localparam int ETA_BITS = $clog2(N_ETA);
  localparam int PHI_BITS = $clog2(N_PHI);
  localparam int IDX_BITS = ETA_BITS + PHI_BITS;
  localparam int TOWERS_PER_WORD = 4;
  localparam int SLOT_BITS = 2;
  localparam int N_LANES = N_PHI / TOWERS_PER_WORD;
  localparam int LANE_BITS = $clog2(N_LANES);
  localparam int LANE_W = 64;
  localparam int N_ROT = N_ETA / 2;
  localparam int ROT_BITS = (N_ROT > 1) ? $clog2(N_ROT) : 1;
  localparam int OUT_LANES = 4;
  localparam int OUT_W = OUT_LANES * LANE_W;

  // Event tags and banks
  localparam int TAG_W = 3;
  localparam int N_TAGS = 1 << TAG_W;
  localparam int N_BANKS = 2;

  // Tower formats
  localparam int RAW_ET_W = 9;
  localparam int HOE_W = 3;
  localparam int CET_W = 15;
  localparam logic [RAW_ET_W-1:0] RAW_ET_SAT = '1;

  typedef struct packed {
    logic [2:0] spare;
    logic em;
    logic [HOE_W-1:0] hoe;
    logic [RAW_ET_W-1:0] et;
  } lane_tower_t;

  typedef struct packed {
    logic em;
    logic [HOE_W-1:0] hoe;
    logic [RAW_ET_W-1:0] et;
  } raw_tower_t;

  typedef struct packed {
    logic sat;
    logic em;
    logic [HOE_W-1:0] hoe;
    logic [CET_W-1:0] et;
  } cal_tower_t;

  typedef logic [LANE_W-1:0] lane_word_t;

  // Gains and ET bins
  localparam int GAIN_W = 10;
  localparam int GAIN_FRAC = 9;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(1 << GAIN_FRAC);
  localparam int N_BINS = 16;
  localparam int BIN_W = 4;

  // Expand APB byte strobes, and merge written bytes into a register
  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] mask,
                                              input logic [31:0] data);
    return (old & ~mask) | (data & mask);
  endfunction

  // Piecewise-logarithmic bin: leading-one position and the bit below it
  function automatic logic [BIN_W-1:0] et_bin(input logic [RAW_ET_W-1:0] et);
    logic [BIN_W-1:0] bin;
    bin = '0;
    if (et == RAW_ET_SAT) begin
      bin = BIN_W'(N_BINS - 1);
    end else begin
      for (int p = 2; p < RAW_ET_W; p++) begin
        if (et[p]) bin = BIN_W'(2 * p - 3 + int'(et[p-1]));
      end
    end
    return bin;
  endfunction

  // Carry-save tree depth down to two rows, and the register stages of a tree
  // (tcj_csa) that is registered after every stage_levels-th level
  function automatic int csa_levels(input int count);
    int left;
    int levels;
    left   = count;
    levels = 0;
    while (left > 2) begin
      left = 2 * (left / 3) + left % 3;
      levels++;
    end
    return levels;
  endfunction

  function automatic int csa_rows_after(input int count, input int levels);
    int left;
    left = count;
    for (int l = 0; l < levels; l++) left = 2 * (left / 3) + left % 3;
    return left;
  endfunction

  function automatic int csa_latency(input int levels, input int stage_levels);
    return (stage_levels > 0) ? levels / stage_levels : 0;
  endfunction

  // Output objects, in frame order of fields
  localparam int OBJ_W = 32;
  localparam int OBJ_ET_W = 16;
  localparam int OBJ_ETA_W = 6;
  localparam int OBJ_PHI_W = 7;
  localparam int OBJ_QUAL_W = 3;
  localparam logic [OBJ_ET_W-1:0] OBJ_ET_MAX = '1;

  typedef struct packed {
    logic [OBJ_QUAL_W-1:0] quality;
    logic [OBJ_PHI_W-1:0]  phi;
    logic [OBJ_ETA_W-1:0]  eta;
    logic [OBJ_ET_W-1:0]   et;
  } obj_t;

  typedef struct packed {
    logic valid;
    obj_t obj;
  } slot_t;

  // Quality bits
  localparam int QUAL_JET_SAT = 0;
  localparam int QUAL_JET_EDGE = 1;
  localparam int QUAL_EG_ISO = 0;
  localparam int QUAL_EG_EM = 1;
  localparam int QUAL_EG_SAT = 2;

  // Slot counts per centre
  localparam int N_JET_SLOTS = N_PHI / 4;
  localparam int N_EG_SLOTS = N_PHI / 2;
  localparam int N_TAU_SLOTS = N_PHI / 2;

  // Event flags
  localparam int FLAG_W = 16;
  localparam int FLAG_LANE = 0;
  localparam int FLAG_CRC = 1;
  localparam int FLAG_CAL_PARITY = 2;
  localparam int FLAG_JET_PARITY = 3;
  localparam int FLAG_BUNCH = 4;
  localparam int FLAG_RESYNC = 5;
  localparam int FLAG_ET_SAT = 6;
  localparam int FLAG_HT_SAT = 7;
  localparam int FLAG_PLAYBACK = 8;
  typedef logic [FLAG_W-1:0] flags_t;

  // Timing counters
  localparam int BUNCH_W = 12;
  localparam int ORBIT_W = 32;
  localparam int ORBIT_LENGTH_DEFAULT = 3564;

  // Sums
  localparam int SUM_ET_W = 24;
  localparam int SUM_HT_W = 24;
  localparam int MISS_W = 16;
  localparam int ANGLE_W = 10;

  // Thresholds of one bank
  typedef struct packed {
    logic [15:0] jet_seed_thr;
    logic [15:0] ht_thr;
    logic [15:0] eg_seed_thr;
    logic [15:0] eg_clus_thr;
    logic [HOE_W-1:0] eg_hoe_max;
    logic eg_shape_en;
    logic [15:0] eg_iso_base;
    logic [7:0] eg_iso_slope;
    logic [15:0] tau_clus_thr;
    logic [15:0] tau_iso_base;
    logic [7:0] tau_iso_slope;
  } thr_t;

  // Link map: position bit p carries index bit map[p]. Position bits are
  // [1:0] slot, [LANE_BITS+1:2] lane, [IDX_BITS-1:LANE_BITS+2] cycle.
  // Index bits are [PHI_BITS-1:0] phi, [IDX_BITS-1:PHI_BITS] eta.
  localparam int POS_LANE0 = SLOT_BITS;
  localparam int POS_CYCLE0 = SLOT_BITS + LANE_BITS;
  typedef logic [IDX_BITS-1:0][7:0] link_map_t;

  function automatic link_map_t default_link_map();
    link_map_t map;
    map[0] = 8'd0;
    map[1] = 8'd1;
    for (int k = 0; k < PHI_BITS - 3; k++) map[POS_LANE0+k] = 8'(3 + k);
    map[POS_LANE0+LANE_BITS-1] = 8'(PHI_BITS + ETA_BITS - 1);
    for (int k = 0; k < ETA_BITS - 1; k++) map[POS_CYCLE0+k] = 8'(PHI_BITS + k);
    map[IDX_BITS-1] = 8'd2;
    return map;
  endfunction

`ifdef TCJ_LINK_MAP
  localparam link_map_t LINK_MAP = `TCJ_LINK_MAP;
`else
  localparam link_map_t LINK_MAP = default_link_map();
`endif

  // Time weight of a position bit in arrival order
  function automatic int arrival_weight(input int pos);
    return (pos >= POS_CYCLE0) ? (1 << (pos - POS_CYCLE0)) : 0;
  endfunction

  // Time weight of an index bit in processing order
  function automatic int processing_weight(input int bit_index);
    return (bit_index >= PHI_BITS) ? (1 << (bit_index - PHI_BITS)) : 0;
  endfunction

  function automatic bit map_is_bijection(input link_map_t map);
    logic [IDX_BITS-1:0] seen;
    seen = '0;
    for (int p = 0; p < IDX_BITS; p++) begin
      if (int'(map[p]) >= IDX_BITS) return 1'b0;
      if (seen[int'(map[p])]) return 1'b0;
      seen[int'(map[p])] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic int d_min(input link_map_t map);
    int total;
    int lead;
    total = 0;
    for (int p = 0; p < IDX_BITS; p++) begin
      lead = arrival_weight(p) - processing_weight(int'(map[p]));
      if (lead > 0) total += lead;
    end
    return total;
  endfunction

  localparam int D_MIN = d_min(LINK_MAP);

  // Frame
  localparam int N_OBJ = N_EG + N_TAU + N_JET;
  localparam int OBJ_PER_WORD = OUT_W / OBJ_W;
  localparam int FRAME_WORDS = (N_OBJ + OBJ_PER_WORD - 1) / OBJ_PER_WORD + 1;

  // Bitonic sorter depth for n inputs rounded up to a power of two
  function automatic int bitonic_stages(input int n);
    int lg;
    lg = $clog2(n);
    return lg * (lg + 1) / 2;
  endfunction

  // Unit latencies in cycles, input sample edge to output sample edge
  localparam int RX_LAT = 2;
  localparam int PERM_LAT = D_MIN;
  localparam int CAL_LAT = 3;
  localparam int STRIP_T0 = RX_LAT + PERM_LAT + CAL_LAT;

  localparam int JET_H = (JET_WIN - 1) / 2;
  localparam int JET_SUM_PIPE = 7;
  localparam int JET_PU_LAT = 4;
  localparam int JET_CAL_LAT = 3;
  localparam int JET_LAT = JET_H + 1 + JET_SUM_PIPE + JET_PU_LAT + JET_CAL_LAT;

  localparam int EGC_PIPE = 9;
  localparam int EGC_LAT = 2 + EGC_PIPE;

  // e/gamma sums of n towers, in the width that holds them exactly
  function automatic int egc_sum_w(input int towers);
    return $clog2(towers * ((1 << CET_W) - 1) + 1);
  endfunction

  localparam int EGC_COL_W = egc_sum_w(5);
  localparam int EGC_CLUSTER_W = egc_sum_w(15);
  localparam int EGC_BOX5_W = egc_sum_w(25);
  localparam int EGC_BOX7_W = egc_sum_w(35);

  // One network stage per compare-exchange level, then the compare, count
  // and merge stages
  function automatic int sort_lat(input int n_slots);
    return bitonic_stages(n_slots) + 3;
  endfunction

  // Energy sums: product tree stages, carry-select adds, feeds to the CORDIC.
  // The MET constants multiply the event's column sums over SUM_MET_STEPS
  // cycles, SUM_STEP_BITS table bits at a time.
  localparam int SUM_CSA_MAX = 5;
  localparam int SUM_TREE_LAT = 3;
  localparam int SUM_CPA_LAT = 2;
  localparam int SUM_TABLE_BITS = 15;
  localparam int SUM_STEP_BITS = 2;
  localparam int SUM_MET_STEPS = (SUM_TABLE_BITS + SUM_STEP_BITS - 1) / SUM_STEP_BITS;
  localparam int SUM_MET_FEED = 6 + SUM_MET_STEPS + SUM_CPA_LAT + 1;
  localparam int SUM_FANOUT = 64;
  localparam int SUM_MHT_FEED = 1 + SUM_TREE_LAT + 1 + SUM_CPA_LAT;
  localparam int CORDIC_LAT = 13;
  localparam int CORDIC_ITER = 11;
  localparam int CORDIC_IN_BITS = 13;
  localparam int MHT_LAT = SUM_MHT_FEED + CORDIC_LAT + 1;
  localparam int TX_LAT = 1;

  // Path to the frame's last word, after the last input word
  localparam int TOTAL_LAT = RX_LAT + PERM_LAT + CAL_LAT + JET_LAT + MHT_LAT + TX_LAT;
  localparam int LATENCY_LIMIT = D_MIN + 48;
  localparam int FRAME_L = N_ETA - 1 + TOTAL_LAT - (FRAME_WORDS - 1);

  // Ready edges of each result relative to E_k
  localparam int T_LAST_STRIP = STRIP_T0 + N_ETA - 1;
  localparam int T_JET_LAST = T_LAST_STRIP + JET_LAT;
  localparam int T_MHT = T_JET_LAST + MHT_LAT;
  localparam int T_EGC_LAST = T_LAST_STRIP + EGC_LAT;
  localparam int T_EG_LIST = T_EGC_LAST + sort_lat(N_EG_SLOTS);
  localparam int T_TAU_LIST = T_EGC_LAST + sort_lat(N_TAU_SLOTS);
  localparam int T_JET_LIST = T_JET_LAST + sort_lat(N_JET_SLOTS);

  // Edge at which the framer registers the first frame word that carries
  // a given object. Objects go e/gamma first, then taus, then jets.
  function automatic int frame_read_edge(input int first_object);
    return FRAME_L - TX_LAT + first_object / OBJ_PER_WORD;
  endfunction

  // Cycles a list waits in its ring before the frame reads it. A list is in
  // time at zero, because the ring is written one edge before that read.
  function automatic int list_spare(input int ready, input int first_object);
    return frame_read_edge(first_object) - 1 - ready;
  endfunction

  localparam int EG_LIST_SPARE = list_spare(T_EG_LIST, 0);
  localparam int TAU_LIST_SPARE = list_spare(T_TAU_LIST, N_EG);
  localparam int JET_LIST_SPARE = list_spare(T_JET_LIST, N_EG + N_TAU);

endpackage
