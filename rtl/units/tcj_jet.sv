// Sliding-window jet finder

module tcj_jet
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.jet cfg,
    tcj_ram_if.slave ram,
    tcj_cal_strip_if.sink strip,
    tcj_cand_if.source cand,
    tcj_flag_if.source flag,
    tcj_status_if.jet status
);

  if (UNIT_LAT != JET_LAT) begin : g_latency_check
    $error("tcj_jet: built latency %0d differs from JET_LAT %0d", UNIT_LAT, JET_LAT);
  end
  if (N_PHI % 4 != 0 || HALF < 3 || HALF > 5) begin : g_window_check
    $error("tcj_jet: needs JET_WIN 7, 9 or 11 and N_PHI a multiple of four");
  end

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Alternate the event select
  // Each event owns one of two accumulator sets, so that the last centres of an event
  // and the first strips of the next one never meet in one running sum.
  logic event_sel;
  strip_ctl_t strip_ctl;

  always_comb begin
    strip_ctl.valid = strip.valid;
    strip_ctl.first = strip.first;
    strip_ctl.last  = strip.last;
    strip_ctl.sel   = (strip.valid && strip.first) ? !event_sel : event_sel;
    strip_ctl.bank  = strip.bank;
    strip_ctl.tag   = strip.tag;
    strip_ctl.eta   = strip.eta;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      event_sel <= 1'b0;
    end else begin
      event_sel <= strip_ctl.sel;
    end
  end

  // Age the strip records
  // ctl[k] holds the strip that was sampled k cycles ago. The sums and the seed test
  // decode ctl_next, the value ctl takes at the next edge, into copies of their selects.
  strip_ctl_t [CTL_DEPTH-1:0] ctl;
  strip_ctl_t [CTL_DEPTH-1:0] ctl_next;

  always_comb begin
    ctl_next[0] = strip_ctl;
    for (int k = 1; k < CTL_DEPTH; k++) ctl_next[k] = ctl[k-1];
    if (clear) begin
      for (int k = 0; k < CTL_DEPTH; k++) ctl_next[k].valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    ctl <= ctl_next;
  end

  // Split the tower fields
  logic [N_PHI-1:0][CET_W-1:0] et;
  logic [N_PHI-1:0] sat;

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      et[p]  = strip.tower[p].et;
      sat[p] = strip.tower[p].sat;
    end
  end

  // Sum rings for the window
  lo_t [N_PHI-1:0] ring_lo;
  hi_t [N_PHI-1:0] ring_hi;

  tcj_jet_ring #(
      .LEN(WIN)
  ) u_ring (
      .clk(clk),
      .et(et),
      .sum_lo(ring_lo),
      .sum_hi(ring_hi)
  );

  // Run the sums over eta
  lo_t [N_PHI-1:0] sum_lo;
  hi_t [N_PHI-1:0] sum_hi;
  lo_t [N_PHI-1:0] annulus_lo;
  hi_t [N_PHI-1:0] annulus_hi;

  tcj_jet_eta u_eta (
      .clk(clk),
      .et(et),
      .ring_lo(ring_lo),
      .ring_hi(ring_hi),
      .ctl_next(ctl_next),
      .sum_lo(sum_lo),
      .sum_hi(sum_hi),
      .annulus_lo(annulus_lo),
      .annulus_hi(annulus_hi)
  );

  // Find peaks
  logic [N_BANKS-1:0][15:0] seed_thr;
  logic [N_PHI-1:0] peak;
  logic [N_PHI-1:0] window_sat;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) seed_thr[b] = cfg.thr[b].jet_seed_thr;
  end

  tcj_jet_seed u_seed (
      .clk(clk),
      .et(et),
      .sat(sat),
      .seed_thr(seed_thr),
      .ctl_next(ctl_next),
      .peak(peak),
      .window_sat(window_sat)
  );

  // Compact the groups and subtract pile-up
  logic [N_JET_SLOTS-1:0] slot_valid;
  logic [N_JET_SLOTS-1:0] slot_sat;
  logic [N_JET_SLOTS-1:0][E_W-1:0] slot_et;
  logic [N_JET_SLOTS-1:0] slot_negative;

  tcj_jet_pu u_pu (
      .clk(clk),
      .peak(peak),
      .window_sat(window_sat),
      .sum_lo(sum_lo),
      .sum_hi(sum_hi),
      .annulus_lo(annulus_lo),
      .annulus_hi(annulus_hi),
      .ctl(ctl),
      .slot_valid(slot_valid),
      .slot_sat(slot_sat),
      .slot_et(slot_et),
      .slot_negative(slot_negative)
  );

  // Read the gain row three cycles ahead of the bin
  logic read_valid;
  logic data_valid;
  logic data_last;
  logic data_bank;
  logic [ETA_BITS-1:0] data_row;
  logic next_valid;
  logic next_first;
  logic next_last;
  logic next_bank;
  logic refill_event;
  logic refill_spent;
  logic refill_now;
  logic refill_wr;
  logic refill_done;
  logic [N_BINS-1:0][GAIN_W-1:0] gain_row;
  logic gain_bad;
  logic unused_mask;

  assign read_valid = ctl[GAIN_READ_AGE].valid;
  assign data_valid = ctl[GAIN_DATA_AGE].valid;
  assign data_last = ctl[GAIN_DATA_AGE].last;
  assign data_bank = ctl[GAIN_DATA_AGE].bank;
  assign data_row = ctl[GAIN_DATA_AGE].eta;

  // Copy one event per lock, decided one edge before each row is decoded
  // A second copy must not start, because the next event's first centre is read
  // before the lock ends and its copy would overwrite rows written after the unlock.
  // The write at a soft reset edge is not held back, because it copies a live
  // row that the restarted copy writes again.
  assign next_valid = ctl[GAIN_DATA_AGE-1].valid;
  assign next_first = ctl[GAIN_DATA_AGE-1].first;
  assign next_last = ctl[GAIN_DATA_AGE-1].last;
  assign next_bank = ctl[GAIN_DATA_AGE-1].bank;
  assign refill_now = next_first ? (cfg.refill_req && (next_bank == cfg.live_bank) && !refill_spent)
      : refill_event;

  always_ff @(posedge clk) begin
    if (clear) begin
      refill_wr <= 1'b0;
      refill_event <= 1'b0;
      refill_spent <= 1'b0;
    end else begin
      refill_wr <= next_valid && refill_now;
      if (next_valid && next_first) refill_event <= refill_now;
      if (next_valid && next_last) refill_event <= 1'b0;
      if (!cfg.refill_req) begin
        refill_spent <= 1'b0;
      end else if (next_valid && next_first && refill_now) begin
        refill_spent <= 1'b1;
      end
    end
  end

  // Report the copy done after its last write
  always_ff @(posedge clk) begin
    if (clear) begin
      refill_done <= 1'b0;
    end else begin
      refill_done <= refill_wr && data_last;
    end
  end

  assign cfg.jet_refill_done = refill_done;

  tcj_lut_banks #(
      .ROWS(N_ETA),
      .MASK_WORDS(0)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(read_valid),
      .rd_bank(ctl[GAIN_READ_AGE].bank),
      .rd_ahead(1'b0),
      .rd_row(ctl[GAIN_READ_AGE].eta),
      .next_bank(next_bank),
      .next_first(1'b0),
      .data_valid(data_valid),
      .data_bank(data_bank),
      .data_row(data_row),
      .rd_mask(unused_mask),
      .rd_gain(gain_row),
      .rd_parity_err(gain_bad),
      .refill_wr(refill_wr),
      .idle_bank(!cfg.live_bank),
      .parity_test(cfg.parity_test),
      .ram(ram)
  );

  // Calibrate the group objects
  jet_pay_t [N_JET_SLOTS-1:0] pay;

  tcj_jet_cal u_cal (
      .clk(clk),
      .slot_valid(slot_valid),
      .slot_sat(slot_sat),
      .slot_et(slot_et),
      .slot_negative(slot_negative),
      .gain_row(gain_row),
      .gain_bad(gain_bad),
      .ctl(ctl),
      .pay(pay)
  );

  // Keep one seed per plateau
  // The tracker reads the peak map with the strip record of its own age, and its
  // lanes line up with the group objects of the strip where each plateau closes.
  // verilator lint_off UNUSEDSIGNAL
  // The tracker takes the strip markers and eta of the record
  strip_ctl_t peak_ctl;
  // verilator lint_on UNUSEDSIGNAL
  logic [N_JET_SLOTS-1:0] lane_valid;
  logic [N_JET_SLOTS-1:0][ETA_BITS-1:0] lane_eta;
  logic [N_JET_SLOTS-1:0][PHI_BITS-1:0] lane_phi;
  jet_pay_t [N_JET_SLOTS-1:0] lane_pay;

  assign peak_ctl = ctl[PEAK_AGE];

  tcj_plateau #(
      .HALF(HALF),
      .GROUP_COLS(SLICE_COLS),
      .PAY_W($bits(jet_pay_t)),
      .DELAY(PLATEAU_DELAY)
  ) u_plateau (
      .clk(clk),
      .clear(clear),
      .peak_valid(peak_ctl.valid),
      .peak_first(peak_ctl.first),
      .peak_last(peak_ctl.last),
      .peak_eta(peak_ctl.eta),
      .peak(peak),
      .pay(pay),
      .lane_valid(lane_valid),
      .lane_eta(lane_eta),
      .lane_phi(lane_phi),
      .lane_pay(lane_pay)
  );

  // Send the centre stream
  // verilator lint_off UNUSEDSIGNAL
  // The output takes every field but the event select
  strip_ctl_t out_ctl;
  // verilator lint_on UNUSEDSIGNAL

  assign out_ctl = ctl[SLOT_OUT_AGE];

  always_ff @(posedge clk) begin
    if (clear) begin
      cand.valid <= 1'b0;
      cand.first <= 1'b0;
      cand.last  <= 1'b0;
    end else begin
      cand.valid <= out_ctl.valid;
      cand.first <= out_ctl.valid && out_ctl.first;
      cand.last  <= out_ctl.valid && out_ctl.last;
    end
  end

  always_ff @(posedge clk) begin
    cand.centre <= out_ctl.eta;
    cand.tag <= out_ctl.tag;
    cand.bank <= out_ctl.bank;
  end

  // Drive the slots from the lanes
  slot_t [N_JET_SLOTS-1:0] slot;

  always_comb begin
    for (int u = 0; u < N_JET_SLOTS; u++) begin
      slot[u].valid = lane_valid[u];
      slot[u].obj.et = lane_pay[u].et;
      slot[u].obj.eta = OBJ_ETA_W'(lane_eta[u]);
      slot[u].obj.phi = OBJ_PHI_W'(lane_phi[u]);
      slot[u].obj.quality = lane_pay[u].quality;
    end
  end

  assign cand.slot = slot;

  // Post gain parity per centre
  logic gain_bad_q;
  logic parity_event;

  always_ff @(posedge clk) begin
    gain_bad_q <= gain_bad;
  end

  assign parity_event = ctl[GAIN_ROW_AGE].valid && gain_bad_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      flag.valid <= 1'b0;
      status.jet_parity <= 1'b0;
    end else begin
      flag.valid <= parity_event;
      status.jet_parity <= parity_event;
    end
  end

  always_ff @(posedge clk) begin
    flag.tag   <= ctl[GAIN_ROW_AGE].tag;
    flag.flags <= parity_event ? flags_t'(1 << FLAG_JET_PARITY) : '0;
  end

endmodule
