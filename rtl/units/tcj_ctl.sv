// Timing and event schedule

module tcj_ctl
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic bx_strobe,
    input logic orbit_marker,
    input logic resync,
    tcj_cfg_if.ctl cfg,
    tcj_timing_if.source timing,
    tcj_status_if.ctl status,
    tcj_flag_if.sink rx_flag,
    tcj_flag_if.sink cal_flag,
    tcj_flag_if.sink jet_flag
);

  localparam int HalfW = ORBIT_W / 2;
  localparam int DrainGap = N_ETA + D_MIN;
  localparam int DrainW = $clog2(DrainGap + 1);
  localparam int StartDelay = FRAME_L - TX_LAT - 1;
  localparam int DoneDelay = FRAME_L + FRAME_WORDS - 2;
  localparam int TimeW = $clog2(DoneDelay + 1) + 1;
  localparam int InFlight = (FRAME_L + FRAME_WORDS + N_ETA - 1) / N_ETA + 1;

  if (N_ROT != (1 << ROT_BITS)) begin : g_rot_check
    $error("tcj_ctl needs N_ETA/2 to be a power of two of at least 2");
  end
  if (StartDelay < 1) begin : g_delay_check
    $error("tcj_ctl needs FRAME_L of at least TX_LAT + 2");
  end
  if (InFlight > N_TAGS) begin : g_tag_check
    $error("tcj_ctl has more events in flight than tags");
  end

  // Capture the timing pins. Nothing else reads them, and every rule acts one edge later.
  logic strobe;
  logic orbit_mark;
  logic resync_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe <= 1'b0;
      orbit_mark <= 1'b0;
      resync_edge <= 1'b0;
    end else begin
      strobe <= bx_strobe;
      orbit_mark <= orbit_marker;
      resync_edge <= resync;
    end
  end

  // Load the live orbit length and slot, each in three voted copies
  logic [BUNCH_W-1:0] last_bunch;
  logic [BUNCH_W-1:0] half_bunch;
  logic [ROT_BITS-1:0] slot;
  logic [2:0] live_mismatch;

  tcj_tmr #(
      .WIDTH(BUNCH_W),
      .RESET_VALUE(BUNCH_W'(ORBIT_LENGTH_DEFAULT - 1))
  ) u_tmr_last_bunch (
      .clk(clk),
      .rst_n(rst_n),
      .load(resync_edge),
      .load_value(cfg.orbit_length - BUNCH_W'(1)),
      .value(last_bunch),
      .mismatch(live_mismatch[0])
  );

  tcj_tmr #(
      .WIDTH(BUNCH_W),
      .RESET_VALUE(BUNCH_W'(ORBIT_LENGTH_DEFAULT / 2))
  ) u_tmr_half_bunch (
      .clk(clk),
      .rst_n(rst_n),
      .load(resync_edge),
      .load_value(cfg.orbit_length >> 1),
      .value(half_bunch),
      .mismatch(live_mismatch[1])
  );

  tcj_tmr #(
      .WIDTH(ROT_BITS),
      .RESET_VALUE('0)
  ) u_tmr_slot (
      .clk(clk),
      .rst_n(rst_n),
      .load(resync_edge),
      .load_value(cfg.slot),
      .value(slot),
      .mismatch(live_mismatch[2])
  );

  logic seen_strobe;
  logic synced;
  logic bunch_err;
  logic [BUNCH_W-1:0] bunch;
  logic [ORBIT_W-1:0] orbit;
  logic [ROT_BITS-1:0] rotation;

  // Classify the strobe edge. A count above the last bunch is left by a resync that shortened the orbit.
  logic marker;
  logic at_last;
  logic past_half;
  logic good_marker;
  logic marker_error;
  logic advance;
  logic bunch_flag;
  logic [BUNCH_W-1:0] bunch_next;
  logic [ORBIT_W-1:0] orbit_inc;
  logic [ORBIT_W-1:0] orbit_next;

  assign marker = strobe && orbit_mark;
  assign at_last = bunch >= last_bunch;
  assign past_half = bunch >= half_bunch;
  assign good_marker = marker && seen_strobe && at_last;
  assign marker_error = strobe && synced && (orbit_mark ? !at_last : at_last);
  assign bunch_flag = marker_error || (bunch_err && !good_marker);

  // A marker in the first half of the count follows a wrap the flywheel already counted
  assign advance = strobe && seen_strobe && (orbit_mark ? past_half : at_last);

  assign bunch_next = (marker || !seen_strobe || at_last) ? '0 : bunch + BUNCH_W'(1);

  // Count orbits in two 16-bit halves
  assign orbit_inc[HalfW-1:0] = orbit[HalfW-1:0] + HalfW'(1);
  assign orbit_inc[ORBIT_W-1:HalfW] = orbit[ORBIT_W-1:HalfW] + HalfW'(&orbit[HalfW-1:0]);
  assign orbit_next = advance ? orbit_inc : orbit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_strobe <= 1'b0;
      synced <= 1'b0;
      bunch_err <= 1'b0;
      bunch <= '0;
      orbit <= '0;
    end else if (strobe) begin
      seen_strobe <= 1'b1;
      synced <= synced || orbit_mark;
      bunch_err <= bunch_flag;
      bunch <= bunch_next;
      orbit <= orbit_next;
    end
  end

  // Count the rotation. A resync at a strobe edge clears it before the slot match.
  logic slot_match;

  assign slot_match = strobe && !resync_edge && (rotation == slot);

  always_ff @(posedge clk) begin
    if (!rst_n || resync_edge) begin
      rotation <= '0;
    end else if (strobe) begin
      rotation <= rotation + ROT_BITS'(1);
    end
  end

  // Hold new events back until the reorderer has drained
  logic draining;
  logic resync_pending;
  logic [DrainW-1:0] since_last;
  logic drained;
  logic event_start;
  logic slot_drop;

  assign drained = !draining || (since_last == DrainW'(DrainGap));
  assign event_start = slot_match && drained;
  assign slot_drop = slot_match && !drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
      resync_pending <= 1'b0;
      since_last <= DrainW'(DrainGap);
    end else begin
      if (resync_edge) begin
        draining <= 1'b1;
        resync_pending <= 1'b1;
      end else if (event_start) begin
        draining <= 1'b0;
        resync_pending <= 1'b0;
      end
      if (event_start) begin
        since_last <= DrainW'(1);
      end else if (since_last != DrainW'(DrainGap)) begin
        since_last <= since_last + DrainW'(1);
      end
    end
  end

  // Swap banks at the armed orbit
  logic swap;
  logic event_bank;

  assign swap = rst_n && advance && cfg.arm_pending && (orbit_inc == cfg.arm_orbit);
  assign event_bank = swap ? !cfg.live_bank : cfg.live_bank;

  // Start the event
  logic [TAG_W-1:0] next_tag;
  logic [TAG_W-1:0] start_tag;
  logic start_out;
  logic start_bank;
  logic start_resync;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag  <= '0;
      start_out <= 1'b0;
    end else begin
      start_out <= event_start && !cfg.soft_rst;
      if (event_start) next_tag <= next_tag + TAG_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (event_start) begin
      start_tag <= next_tag;
      start_bank <= event_bank;
      start_resync <= resync_pending;
    end
  end

  // Keep one record per tag
  typedef struct packed {
    logic [BUNCH_W-1:0] bunch;
    logic [ORBIT_W-1:0] orbit;
    logic bank;
    flags_t flags;
  } record_t;

  record_t record[N_TAGS];
  logic [N_TAGS-1:0] in_use;
  logic [TimeW-1:0] start_due[N_TAGS];
  logic [TimeW-1:0] done_due[N_TAGS];
  logic [TimeW-1:0] now;
  flags_t start_flags;
  flags_t posted[N_TAGS];

  always_comb begin
    start_flags = '0;
    start_flags[FLAG_BUNCH] = bunch_flag;
    start_flags[FLAG_RESYNC] = resync_pending;
  end

  // Merge the flag posts by tag
  always_comb begin
    for (int t = 0; t < N_TAGS; t++) begin
      posted[t] = '0;
      if (rx_flag.valid && rx_flag.tag == TAG_W'(t)) posted[t] |= rx_flag.flags;
      if (cal_flag.valid && cal_flag.tag == TAG_W'(t)) posted[t] |= cal_flag.flags;
      if (jet_flag.valid && jet_flag.tag == TAG_W'(t)) posted[t] |= jet_flag.flags;
    end
  end

  // Open a record or gather posts into it
  always_ff @(posedge clk) begin
    for (int t = 0; t < N_TAGS; t++) begin
      if (event_start && next_tag == TAG_W'(t)) begin
        record[t] <= '{
            bunch: bunch_next,
            orbit: orbit_next,
            bank: event_bank,
            flags: start_flags
        };
        start_due[t] <= now + TimeW'(StartDelay);
        done_due[t] <= now + TimeW'(DoneDelay);
      end else begin
        record[t].flags <= record[t].flags | posted[t];
      end
    end
  end

  // Find the frame due now
  logic [N_TAGS-1:0] start_hit;
  logic [N_TAGS-1:0] done_hit;
  logic [ TAG_W-1:0] start_hit_tag;
  logic [ TAG_W-1:0] done_hit_tag;

  always_comb begin
    start_hit_tag = '0;
    done_hit_tag  = '0;
    for (int t = 0; t < N_TAGS; t++) begin
      start_hit[t] = in_use[t] && (now == start_due[t]);
      done_hit[t]  = in_use[t] && (now == done_due[t]);
      if (start_hit[t]) start_hit_tag = TAG_W'(t);
      if (done_hit[t]) done_hit_tag = TAG_W'(t);
    end
  end

  // Close records at the last frame word
  logic frame_start;
  logic frame_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      in_use <= '0;
      frame_start <= 1'b0;
      frame_done <= 1'b0;
    end else begin
      now <= now + TimeW'(1);
      if (cfg.soft_rst) begin
        in_use <= '0;
        frame_start <= 1'b0;
        frame_done <= 1'b0;
      end else begin
        for (int t = 0; t < N_TAGS; t++) begin
          if (event_start && next_tag == TAG_W'(t)) in_use[t] <= 1'b1;
          else if (done_hit[t]) in_use[t] <= 1'b0;
        end
        frame_start <= |start_hit;
        frame_done  <= |done_hit;
      end
    end
  end

  // Take frame fields with same-cycle posts
  logic [TAG_W-1:0] frame_tag;
  logic [BUNCH_W-1:0] frame_bunch;
  logic [ORBIT_W-1:0] frame_orbit;
  flags_t frame_flags;
  logic frame_done_bank;

  always_ff @(posedge clk) begin
    if (|start_hit) begin
      frame_tag   <= start_hit_tag;
      frame_bunch <= record[start_hit_tag].bunch;
      frame_orbit <= record[start_hit_tag].orbit;
      frame_flags <= record[start_hit_tag].flags | posted[start_hit_tag];
    end
    if (|done_hit) frame_done_bank <= record[done_hit_tag].bank;
  end

  // Register the status pulses, the orbit advance and the swap report
  logic marker_out;
  logic marker_err_out;
  logic slot_drop_out;
  logic swap_out;
  logic advance_out;
  logic mismatch_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_out <= 1'b0;
      marker_err_out <= 1'b0;
      slot_drop_out <= 1'b0;
      swap_out <= 1'b0;
      advance_out <= 1'b0;
      mismatch_out <= 1'b0;
    end else begin
      marker_out <= marker;
      marker_err_out <= marker_error;
      slot_drop_out <= slot_drop;
      swap_out <= swap;
      advance_out <= advance;
      mismatch_out <= |live_mismatch;
    end
  end

  // Drive the outputs
  assign timing.ev_start = start_out;
  assign timing.ev_tag = start_tag;
  assign timing.ev_bank = start_bank;
  assign timing.ev_resync = start_resync;
  assign timing.marker = marker_out;
  assign timing.frame_start = frame_start;
  assign timing.frame_tag = frame_tag;
  assign timing.frame_bunch = frame_bunch;
  assign timing.frame_orbit = frame_orbit;
  assign timing.frame_flags = frame_flags;

  assign cfg.swap = swap_out;
  assign cfg.frame_done = frame_done;
  assign cfg.frame_done_bank = frame_done_bank;

  assign status.marker_err = marker_err_out;
  assign status.slot_drop = slot_drop_out;
  assign status.frame_sent = frame_done;
  assign status.synced = synced;
  assign status.orbit_advance = advance_out;
  assign status.bunch = bunch;
  assign status.orbit = orbit;
  assign status.ctl_tmr_mismatch = mismatch_out;

endmodule
