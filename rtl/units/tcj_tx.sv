// Output framer

module tcj_tx
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_timing_if.sink timing,
    tcj_list_if.sink eg,
    tcj_list_if.sink tau,
    tcj_list_if.sink jet,
    tcj_sums_if.sink sums,
    output logic [OUT_W-1:0] tx_data,
    output logic tx_valid,
    output logic tx_first,
    output logic tx_last
);

  localparam int ObjWords = FRAME_WORDS - 1;
  localparam int ObjSlots = ObjWords * OBJ_PER_WORD;
  localparam int WordW = (FRAME_WORDS > 1) ? $clog2(FRAME_WORDS) : 1;
  localparam int DataW = 48;

  // Holding depth for a result ready at edge E_k + ready
  function automatic int ring_depth(input int ready);
    int last_read;
    int depth;
    last_read = FRAME_L - TX_LAT + FRAME_WORDS - 1;
    depth = (last_read - ready) / N_ETA + 1;
    if (depth < 1) depth = 1;
    return 1 << $clog2(depth);
  endfunction

  localparam int EgDepth = ring_depth(T_EG_LIST);
  localparam int TauDepth = ring_depth(T_TAU_LIST);
  localparam int JetDepth = ring_depth(T_JET_LIST);
  localparam int MetDepth = ring_depth(T_LAST_STRIP);
  localparam int MhtDepth = ring_depth(T_MHT);

  // Stop when a sorted list would reach its ring after the frame reads it
  if (EG_LIST_SPARE < 0) begin : g_eg_late
    $error("tcj_tx: e/gamma list ready at edge %0d, its first frame word is read at %0d",
           T_EG_LIST, frame_read_edge(0));
  end
  if (TAU_LIST_SPARE < 0) begin : g_tau_late
    $error("tcj_tx: tau list ready at edge %0d, its first frame word is read at %0d",
           T_TAU_LIST, frame_read_edge(N_EG));
  end
  if (JET_LIST_SPARE < 0) begin : g_jet_late
    $error("tcj_tx: jet list ready at edge %0d, its first frame word is read at %0d",
           T_JET_LIST, frame_read_edge(N_EG + N_TAU));
  end

  typedef struct packed {
    logic [SUM_ET_W-1:0] et_total;
    logic et_sat;
    logic [MISS_W-1:0] met;
    logic [ANGLE_W-1:0] met_phi;
  } met_entry_t;

  typedef struct packed {
    logic [SUM_HT_W-1:0] ht;
    logic ht_sat;
    logic [MISS_W-1:0] mht;
    logic [ANGLE_W-1:0] mht_phi;
  } mht_entry_t;

  // Result rings, indexed by event tag
  slot_t [N_EG-1:0] eg_ring[EgDepth];
  slot_t [N_TAU-1:0] tau_ring[TauDepth];
  slot_t [N_JET-1:0] jet_ring[JetDepth];
  met_entry_t met_ring[MetDepth];
  mht_entry_t mht_ring[MhtDepth];

  logic [EgDepth-1:0] eg_full;
  logic [TauDepth-1:0] tau_full;
  logic [JetDepth-1:0] jet_full;
  logic [MetDepth-1:0] met_full;
  logic [MhtDepth-1:0] mht_full;

  // Ring depths are powers of two, so the low tag bits index them
  function automatic int ring_index(input logic [TAG_W-1:0] tag_in, input int depth);
    return int'(tag_in) & (depth - 1);
  endfunction

  // Capture results as they arrive
  always_ff @(posedge clk) begin
    if (eg.valid) eg_ring[ring_index(eg.tag, EgDepth)] <= eg.entry;
    if (tau.valid) tau_ring[ring_index(tau.tag, TauDepth)] <= tau.entry;
    if (jet.valid) jet_ring[ring_index(jet.tag, JetDepth)] <= jet.entry;
    if (sums.met_valid) begin
      met_ring[ring_index(sums.met_tag, MetDepth)] <= '{
          et_total: sums.et_total,
          et_sat: sums.et_sat,
          met: sums.met,
          met_phi: sums.met_phi
      };
    end
    if (sums.mht_valid) begin
      mht_ring[ring_index(sums.mht_tag, MhtDepth)] <= '{
          ht: sums.ht,
          ht_sat: sums.ht_sat,
          mht: sums.mht,
          mht_phi: sums.mht_phi
      };
    end
  end

  // Frame sequencing
  logic active;
  logic [WordW-1:0] word;
  logic [TAG_W-1:0] tag;
  logic [BUNCH_W-1:0] bunch;
  logic [ORBIT_W-1:0] orbit;
  flags_t flags;
  logic [OUT_LANES-1:0][15:0] crc;

  logic [WordW-1:0] word_next;
  logic [TAG_W-1:0] tag_now;
  logic starting;
  logic sending;
  logic closing;

  assign starting = timing.frame_start;
  assign sending = starting || active;
  assign word_next = starting ? '0 : word + WordW'(1);
  assign tag_now = starting ? timing.frame_tag : tag;
  assign closing = sending && (word_next == WordW'(FRAME_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      active <= 1'b0;
      word <= '0;
    end else if (sending) begin
      active <= !closing;
      word <= word_next;
    end
  end

  always_ff @(posedge clk) begin
    if (starting) begin
      tag <= timing.frame_tag;
      bunch <= timing.frame_bunch;
      orbit <= timing.frame_orbit;
      flags <= timing.frame_flags;
    end
  end

  // Object words: e/γ, then taus, then jets
  obj_t [ObjSlots-1:0] objects;
  slot_t [N_EG-1:0] eg_now;
  slot_t [N_TAU-1:0] tau_now;
  slot_t [N_JET-1:0] jet_now;

  assign eg_now = eg_ring[ring_index(tag_now, EgDepth)];
  assign tau_now = tau_ring[ring_index(tag_now, TauDepth)];
  assign jet_now = jet_ring[ring_index(tag_now, JetDepth)];

  always_comb begin
    objects = '0;
    for (int i = 0; i < N_EG; i++) begin
      if (eg_now[i].valid) objects[i] = eg_now[i].obj;
    end
    for (int i = 0; i < N_TAU; i++) begin
      if (tau_now[i].valid) objects[N_EG+i] = tau_now[i].obj;
    end
    for (int i = 0; i < N_JET; i++) begin
      if (jet_now[i].valid) objects[N_EG+N_TAU+i] = jet_now[i].obj;
    end
  end

  logic [OUT_W-1:0] object_word;
  assign object_word = objects[int'(word_next)*OBJ_PER_WORD+:OBJ_PER_WORD];

  // Last word fields
  met_entry_t met_now;
  mht_entry_t mht_now;
  flags_t frame_flags;
  logic [OUT_LANES-1:0][DataW-1:0] last_data;

  // The MHT group arrives in the cycle the last word is registered, so bypass its ring
  logic mht_bypass;
  assign mht_bypass = sums.mht_valid && (sums.mht_tag == tag);
  assign met_now = met_ring[ring_index(tag, MetDepth)];
  assign mht_now = mht_bypass ? '{
      ht: sums.ht,
      ht_sat: sums.ht_sat,
      mht: sums.mht,
      mht_phi: sums.mht_phi
  } : mht_ring[ring_index(tag, MhtDepth)];

  always_comb begin
    frame_flags = flags;
    frame_flags[FLAG_ET_SAT] = flags[FLAG_ET_SAT] | met_now.et_sat;
    frame_flags[FLAG_HT_SAT] = flags[FLAG_HT_SAT] | mht_now.ht_sat;

    last_data[0] = {mht_now.ht, met_now.et_total};
    last_data[1] = {6'd0, mht_now.mht, met_now.met_phi, met_now.met};
    last_data[2] = {10'd0, frame_flags, bunch, mht_now.mht_phi};
    last_data[3] = {16'd0, orbit};
  end

  // Lane CRCs over the object words, then the last word's data
  logic [OUT_LANES-1:0][15:0] crc_start;
  logic [OUT_LANES-1:0][15:0] crc_next;
  logic [OUT_LANES-1:0][15:0] crc_last;

  always_comb begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      crc_start[lane] = starting ? 16'hFFFF : crc[lane];
      crc_next[lane] = tcj_crc_pkg::crc16_update64(crc_start[lane],
                                                   object_word[lane*LANE_W+:LANE_W]);
      crc_last[lane] = tcj_crc_pkg::crc16_update48(crc[lane], last_data[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (sending && !closing) crc <= crc_next;
  end

  // Registered outputs
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      tx_valid <= 1'b0;
      tx_first <= 1'b0;
      tx_last <= 1'b0;
      tx_data <= '0;
    end else begin
      tx_valid <= sending;
      tx_first <= starting;
      tx_last <= closing;
      if (!sending) begin
        tx_data <= '0;
      end else if (closing) begin
        for (int lane = 0; lane < OUT_LANES; lane++) begin
          tx_data[lane*LANE_W+:LANE_W] <= {crc_last[lane], last_data[lane]};
        end
      end else begin
        tx_data <= object_word;
      end
    end
  end

  // Ring occupancy, for the overwrite check
  function automatic logic [N_TAGS-1:0] ring_bit(input logic [TAG_W-1:0] tag_in, input int depth);
    return N_TAGS'(1) << ring_index(tag_in, depth);
  endfunction

  logic frame_end;
  assign frame_end = sending && closing;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.soft_rst) begin
      eg_full <= '0;
      tau_full <= '0;
      jet_full <= '0;
      met_full <= '0;
      mht_full <= '0;
    end else begin
      eg_full <= (eg_full & ~(frame_end ? EgDepth'(ring_bit(tag_now, EgDepth)) : '0))
          | (eg.valid ? EgDepth'(ring_bit(eg.tag, EgDepth)) : '0);
      tau_full <= (tau_full & ~(frame_end ? TauDepth'(ring_bit(tag_now, TauDepth)) : '0))
          | (tau.valid ? TauDepth'(ring_bit(tau.tag, TauDepth)) : '0);
      jet_full <= (jet_full & ~(frame_end ? JetDepth'(ring_bit(tag_now, JetDepth)) : '0))
          | (jet.valid ? JetDepth'(ring_bit(jet.tag, JetDepth)) : '0);
      met_full <= (met_full & ~(frame_end ? MetDepth'(ring_bit(tag_now, MetDepth)) : '0))
          | (sums.met_valid ? MetDepth'(ring_bit(sums.met_tag, MetDepth)) : '0);
      mht_full <= (mht_full & ~(frame_end ? MhtDepth'(ring_bit(tag_now, MhtDepth)) : '0))
          | ((sums.mht_valid && !(frame_end && mht_bypass)) ?
             MhtDepth'(ring_bit(sums.mht_tag, MhtDepth)) : '0);
    end
  end

  // Overwrite and completeness terms for the checker
  logic eg_write_full;
  logic tau_write_full;
  logic jet_write_full;
  logic met_write_full;
  logic mht_write_full;
  logic results_ready;

  assign eg_write_full = eg.valid && eg_full[ring_index(eg.tag, EgDepth)];
  assign tau_write_full = tau.valid && tau_full[ring_index(tau.tag, TauDepth)];
  assign jet_write_full = jet.valid && jet_full[ring_index(jet.tag, JetDepth)];
  assign met_write_full = sums.met_valid && met_full[ring_index(sums.met_tag, MetDepth)];
  assign mht_write_full = sums.mht_valid && mht_full[ring_index(sums.mht_tag, MhtDepth)];
  assign results_ready = eg_full[ring_index(tag, EgDepth)] && tau_full[ring_index(tag, TauDepth)]
      && jet_full[ring_index(tag, JetDepth)] && met_full[ring_index(tag, MetDepth)]
      && (mht_full[ring_index(tag, MhtDepth)] || mht_bypass);

endmodule
