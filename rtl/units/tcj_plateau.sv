// Plateau tracker

module tcj_plateau
  import tcj_pkg::*;
#(
    parameter int HALF = 1,
    parameter int GROUP_COLS = 2,
    parameter int PAY_W = 32,
    parameter int DELAY = 6
) (
    input logic clk,
    input logic clear,

    input logic peak_valid,
    input logic peak_first,
    input logic peak_last,
    input logic [ETA_BITS-1:0] peak_eta,
    input logic [N_PHI-1:0] peak,

    input logic [N_PHI/GROUP_COLS-1:0][PAY_W-1:0] pay,

    output logic [N_PHI/GROUP_COLS-1:0] lane_valid,
    output logic [N_PHI/GROUP_COLS-1:0][ETA_BITS-1:0] lane_eta,
    output logic [N_PHI/GROUP_COLS-1:0][PHI_BITS-1:0] lane_phi,
    output logic [N_PHI/GROUP_COLS-1:0][PAY_W-1:0] lane_pay
);

  localparam int Groups = N_PHI / GROUP_COLS;
  localparam int Sectors = (N_PHI + HALF) / (HALF + 1);
  localparam int SectorBits = $clog2(Sectors);
  localparam int LiveBits = $clog2(HALF + 1);
  localparam int IdxBits = ETA_BITS + PHI_BITS;
  localparam int Squarings = $clog2(Sectors);

  // Stages from the tracked strip to the lanes: strip record, runs, the two
  // halves of the union, seeds and commands, objects
  localparam int Stages = 6;
  localparam int FrontDelay = DELAY - Stages;

  // The union's first half takes the larger share of the squarings, because
  // its second half also extends the classes to the sectors of the new strip
  localparam int SquaringsFirst = (Squarings + 2) / 2;

  typedef logic [Sectors-1:0] row_t;
  typedef logic [IdxBits-1:0] index_t;

  // Sectors of HALF or HALF + 1 columns, so that only neighbours can link
  function automatic int sector_start(input int s);
    return (s * N_PHI) / Sectors;
  endfunction

  function automatic int sector_width(input int s);
    return sector_start(s + 1) - sector_start(s);
  endfunction

  function automatic int group_span();
    int span;
    span = 1;
    for (int s = 0; s < Sectors; s++) begin
      int first_group;
      int last_group;
      first_group = sector_start(s) / GROUP_COLS;
      last_group  = (sector_start(s + 1) - 1) / GROUP_COLS;
      if (last_group - first_group + 1 > span) span = last_group - first_group + 1;
    end
    return span;
  endfunction

  localparam int Span = group_span();
  localparam int SpanBits = (Span > 1) ? $clog2(Span) : 1;

  function automatic int min_width();
    int width;
    width = N_PHI;
    for (int s = 0; s < Sectors; s++) if (sector_width(s) < width) width = sector_width(s);
    return width;
  endfunction

  function automatic int max_width();
    int width;
    width = 0;
    for (int s = 0; s < Sectors; s++) if (sector_width(s) > width) width = sector_width(s);
    return width;
  endfunction

  if (HALF < 1 || DELAY < Stages || N_PHI % GROUP_COLS != 0 || Sectors < 3 || Sectors > Groups)
  begin : g_size_check
    $error(
        "tcj_plateau: needs HALF >= 1, DELAY >= %0d, GROUP_COLS dividing N_PHI and 3 to N_PHI/GROUP_COLS sectors",
        Stages
    );
  end
  if (min_width() < HALF || max_width() > HALF + 1) begin : g_sector_check
    $error(
        "tcj_plateau: sectors of %0d to %0d columns for a half-width of %0d",
        min_width(),
        max_width(),
        HALF
    );
  end

  // Delay the peak stream to its first stage
  logic strip_valid;
  logic strip_first;
  logic strip_last;
  logic [ETA_BITS-1:0] strip_eta;
  logic [N_PHI-1:0] strip_peak;

  if (FrontDelay > 0) begin : g_delay
    logic [FrontDelay-1:0] line_valid;
    logic [FrontDelay-1:0] line_first;
    logic [FrontDelay-1:0] line_last;
    logic [FrontDelay-1:0][ETA_BITS-1:0] line_eta;
    logic [FrontDelay-1:0][N_PHI-1:0] line_peak;

    always_ff @(posedge clk) begin
      if (clear) begin
        line_valid <= '0;
      end else begin
        line_valid[0] <= peak_valid;
        for (int k = 1; k < FrontDelay; k++) line_valid[k] <= line_valid[k-1];
      end
    end

    always_ff @(posedge clk) begin
      line_first[0] <= peak_first;
      line_last[0]  <= peak_last;
      line_eta[0]   <= peak_eta;
      line_peak[0]  <= peak;
      for (int k = 1; k < FrontDelay; k++) begin
        line_first[k] <= line_first[k-1];
        line_last[k]  <= line_last[k-1];
        line_eta[k]   <= line_eta[k-1];
        line_peak[k]  <= line_peak[k-1];
      end
    end

    assign strip_valid = line_valid[FrontDelay-1];
    assign strip_first = line_first[FrontDelay-1];
    assign strip_last  = line_last[FrontDelay-1];
    assign strip_eta   = line_eta[FrontDelay-1];
    assign strip_peak  = line_peak[FrontDelay-1];
  end else begin : g_direct
    assign strip_valid = peak_valid;
    assign strip_first = peak_first;
    assign strip_last  = peak_last;
    assign strip_eta   = peak_eta;
    assign strip_peak  = peak;
  end

  // Follow the event. A strip outside an event, as after a clear in mid-event,
  // is ignored, so that no plateau is sent without its first strips.
  logic in_event;
  logic taken;

  assign taken = strip_valid && (strip_first || in_event);

  always_ff @(posedge clk) begin
    if (clear) begin
      in_event <= 1'b0;
    end else if (taken) begin
      in_event <= !strip_last;
    end
  end

  // Count down the live columns
  // live counts the strips that can still link to a column.
  logic [N_PHI-1:0][LiveBits-1:0] live;
  logic [N_PHI-1:0] old_col;
  logic [N_PHI-1:0] in_play;
  logic [N_PHI-1:0][LiveBits-1:0] live_next;

  always_comb begin
    for (int c = 0; c < N_PHI; c++) begin
      old_col[c] = !strip_first && (live[c] != '0);
      in_play[c] = old_col[c] || strip_peak[c];
      if (strip_last) begin
        live_next[c] = '0;
      end else if (strip_peak[c]) begin
        live_next[c] = LiveBits'(HALF);
      end else if (old_col[c]) begin
        live_next[c] = live[c] - 1'b1;
      end else begin
        live_next[c] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      live <= '0;
    end else if (taken) begin
      live <= live_next;
    end
  end

  // Mark the sectors in play
  row_t sector_active;
  row_t sector_old;
  row_t sector_live;
  row_t held;
  row_t link_up;

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      sector_active[s] = 1'b0;
      sector_old[s] = 1'b0;
      sector_live[s] = 1'b0;
      held[s] = 1'b0;
      for (int k = 0; k < sector_width(s); k++) begin
        sector_active[s] |= in_play[sector_start(s)+k];
        sector_old[s] |= old_col[sector_start(s)+k];
        sector_live[s] |= (live_next[sector_start(s)+k] != '0);
        held[s] |= (live[sector_start(s)+k] != '0);
      end
    end

    // Link a sector to the next one through columns within HALF
    for (int s = 0; s < Sectors; s++) begin
      int last_col;
      int next_col;
      last_col   = sector_start(s) + sector_width(s) - 1;
      next_col   = sector_start((s + 1) % Sectors);
      link_up[s] = 1'b0;
      for (int i = 0; i < sector_width(s); i++) begin
        for (int j = 0; j < sector_width((s + 1) % Sectors); j++) begin
          if (i + j <= HALF - 1) link_up[s] |= in_play[last_col-i] && in_play[next_col+j];
        end
      end
    end
  end

  // Find the first peak of every sector and its object group
  logic [PHI_BITS-1:0] first_col  [Sectors];
  logic [SpanBits-1:0] first_group[Sectors];

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      first_col[s]   = PHI_BITS'(sector_start(s));
      first_group[s] = '0;
      for (int k = sector_width(s) - 1; k >= 0; k--) begin
        if (strip_peak[sector_start(s)+k]) begin
          first_col[s] = PHI_BITS'(sector_start(s) + k);
          first_group[s] =
              SpanBits'((sector_start(s) + k) / GROUP_COLS - sector_start(s) / GROUP_COLS);
        end
      end
    end
  end

  // Record the strip
  // A cycle that is not taken records its live sectors as old, active and
  // live after, with no link, so that the union passes every class through.
  typedef struct packed {
    logic taken;
    logic last;
    logic [ETA_BITS-1:0] eta;
    row_t active;
    row_t old;
    row_t live_after;
  } strip_t;

  typedef struct packed {
    logic [Sectors-1:0][PHI_BITS-1:0] col;
    logic [Sectors-1:0][SpanBits-1:0] group;
  } first_t;

  strip_t strip_next;
  strip_t record_1;
  strip_t record_2;
  strip_t record_3;
  strip_t record_4;
  first_t first_next;
  first_t first_1;
  first_t first_2;
  first_t first_3;
  first_t first_4;
  row_t   link_1;

  always_comb begin
    strip_next.taken = taken;
    strip_next.last = strip_last;
    strip_next.eta = strip_eta;
    strip_next.active = taken ? sector_active : held;
    strip_next.old = taken ? sector_old : held;
    strip_next.live_after = taken ? sector_live : held;
    for (int s = 0; s < Sectors; s++) begin
      first_next.col[s]   = first_col[s];
      first_next.group[s] = first_group[s];
    end
  end

  always_ff @(posedge clk) begin
    record_1 <= strip_next;
    record_2 <= record_1;
    record_3 <= record_2;
    record_4 <= record_3;
    if (clear) begin
      record_1.taken <= 1'b0;
      record_2.taken <= 1'b0;
      record_3.taken <= 1'b0;
      record_4.taken <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    first_1 <= first_next;
    first_2 <= first_1;
    first_3 <= first_2;
    first_4 <= first_3;
    link_1  <= taken ? link_up : '0;
  end

  // Close the runs of linked sectors in the strip
  // A run is a stretch of the ring with every link set, so two sectors share a
  // run when either arc between them has no gap.
  row_t run[Sectors];
  row_t run_2[Sectors];
  row_t join_2[Sectors];

  for (genvar s = 0; s < Sectors; s++) begin : g_run
    always_comb begin
      logic up_open;
      logic down_open;
      run[s] = '0;
      run[s][s] = record_1.active[s];
      up_open = 1'b1;
      down_open = 1'b1;
      for (int d = 1; d < Sectors; d++) begin
        up_open   = up_open && link_1[(s+d-1)%Sectors];
        down_open = down_open && link_1[(s+Sectors-d)%Sectors];
        run[s][(s+d)%Sectors] |= up_open;
        run[s][(s+Sectors-d)%Sectors] |= down_open;
      end
      run[s] &= {Sectors{record_1.active[s]}} & record_1.active;
    end
  end

  // Join the runs of the previous strip and the paths through this one
  // A path leaves the previous strip and comes back only through sectors that
  // go on from it, the old sectors of this strip.
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sectors; s++) begin
      run_2[s]  <= run[s];
      join_2[s] <= run_2[s] | (run[s] & {Sectors{record_1.old[s]}} & record_1.old);
    end
  end

  // Start the union of the strip from the classes two strips back
  // The classes of the previous strip are still being formed, so the union of
  // strip k closes those of strip k-2 with the links of strips k-1 and k.
  row_t reach[Sectors];
  row_t start[Sectors];

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      start[s] = join_2[s] | (reach[s] & {Sectors{record_3.old[s]}} & record_3.old);
      start[s][s] = 1'b1;
    end
  end

  // Square the relation, one doubling of path length each
  // Every row holds its own sector, so a product also keeps the paths it had.
  for (genvar n = 0; n < Squarings; n++) begin : g_square
    row_t from[Sectors];
    row_t to  [Sectors];

    if (n == 0) begin : g_first
      assign from = start;
    end else if (n == SquaringsFirst) begin : g_cut
      always_ff @(posedge clk) begin
        from <= g_square[n-1].to;
      end
    end else begin : g_later
      assign from = g_square[n-1].to;
    end

    tcj_plateau_product #(
        .SECTORS(Sectors)
    ) u_square (
        .left(from),
        .right(from),
        .product(to)
    );
  end

  // Carry the runs of the strip past the first half
  row_t run_3[Sectors];
  row_t closed_3[Sectors];

  always_ff @(posedge clk) begin
    run_3 <= run_2;
  end

  if (SquaringsFirst < Squarings) begin : g_closed_late
    assign closed_3 = g_square[Squarings-1].to;
  end else begin : g_closed_cut
    always_ff @(posedge clk) begin
      closed_3 <= g_square[Squarings-1].to;
    end
  end

  // Extend the classes to the sectors of the strip
  // A sector of the strip joins the class of every old sector in its run.
  row_t via_old  [Sectors];
  row_t via_old_t[Sectors];
  row_t extended [Sectors];
  row_t class_of [Sectors];

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      via_old[s] = run_3[s] & record_3.old;
      for (int t = 0; t < Sectors; t++) via_old_t[t][s] = via_old[s][t];
    end
  end

  tcj_plateau_product #(
      .SECTORS(Sectors)
  ) u_extend (
      .left(via_old),
      .right(closed_3),
      .product(extended)
  );

  tcj_plateau_product #(
      .SECTORS(Sectors)
  ) u_class (
      .left(extended),
      .right(via_old_t),
      .product(class_of)
  );

  always_ff @(posedge clk) begin
    for (int s = 0; s < Sectors; s++) reach[s] <= run_3[s] | class_of[s];
  end

  // Tracker state
  // Every open plateau has one home sector, where its seed and its object are
  // kept.
  logic [SectorBits-1:0] home[Sectors];
  index_t seed[Sectors];

  // Pick the winner of each merged plateau, the home of the lowest seed
  row_t is_home;
  row_t lower_seed[Sectors];
  row_t winner;
  row_t has_old;

  always_comb begin
    for (int u = 0; u < Sectors; u++) is_home[u] = record_4.old[u] && (home[u] == SectorBits'(u));
  end

  // Compare each pair once, because the seeds of two homes never tie
  for (genvar u = 0; u < Sectors; u++) begin : g_order
    always_comb begin
      lower_seed[u][u] = 1'b0;
      for (int v = 0; v < u; v++) lower_seed[u][v] = seed[v] < seed[u];
      for (int v = u + 1; v < Sectors; v++) lower_seed[u][v] = !(seed[u] < seed[v]);
    end
  end

  always_comb begin
    for (int u = 0; u < Sectors; u++) begin
      winner[u]  = is_home[u] && ((reach[u] & is_home & lower_seed[u]) == '0);
      has_old[u] = (reach[u] & record_4.old) != '0;
    end
  end

  // Place every plateau. A new one starts at its lowest sector, which holds
  // its lowest peak. An open one moves home to its lowest live sector.
  row_t head;
  row_t closing;
  row_t new_home;
  row_t winner_of[Sectors];
  logic [SectorBits-1:0] home_next[Sectors];
  index_t seed_next[Sectors];
  logic [SectorBits-1:0] source[Sectors];
  logic track_last;
  row_t active;
  row_t live_after;

  assign track_last = record_4.last;
  assign active = record_4.active;
  assign live_after = record_4.live_after;

  for (genvar s = 0; s < Sectors; s++) begin : g_place
    localparam row_t Below = row_t'((Sectors'(1) << s) - 1'b1);

    always_comb begin
      head[s] = active[s] && !has_old[s] && ((reach[s] & Below) == '0);
      closing[s] = active[s] && (track_last || ((reach[s] & live_after) == '0));
      new_home[s] = live_after[s] && !track_last && ((reach[s] & live_after & Below) == '0);
      winner_of[s] = reach[s] & winner;
    end
  end

  for (genvar s = 0; s < Sectors; s++) begin : g_next
    always_comb begin
      home_next[s] = '0;
      source[s] = '0;
      for (int t = 0; t < Sectors; t++) begin
        if (reach[s][t] && new_home[t]) home_next[s] |= SectorBits'(t);
        if (winner_of[s][t]) source[s] |= SectorBits'(t);
      end
      seed_next[s] = {record_4.eta, first_4.col[s]};
      if (has_old[s]) begin
        seed_next[s] = '0;
        for (int t = 0; t < Sectors; t++) begin
          if (winner_of[s][t]) seed_next[s] |= seed[t];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_4.taken) begin
      home <= home_next;
      for (int s = 0; s < Sectors; s++) begin
        if (new_home[s]) seed[s] <= seed_next[s];
      end
    end
  end

  // Register the object commands of the strip
  // A new plateau's object is taken from its group when the objects arrive, an
  // open plateau's object follows its home, and a closing plateau is sent from
  // its winner's home. Only the last strip sends plateaus that start in it.
  row_t take;
  row_t move;
  row_t send_kept;
  row_t send_new;
  logic [SectorBits-1:0] move_from[Sectors];
  logic [SpanBits-1:0] take_group[Sectors];
  index_t send_seed[Sectors];

  always_ff @(posedge clk) begin
    if (clear || !record_4.taken) begin
      take <= '0;
      move <= '0;
      send_kept <= '0;
      send_new <= '0;
    end else begin
      take <= new_home & ~has_old;
      move <= new_home & has_old;
      send_kept <= winner & closing;
      send_new <= head & {Sectors{track_last}};
    end
  end

  always_ff @(posedge clk) begin
    move_from <= source;
    for (int s = 0; s < Sectors; s++) begin
      take_group[s] <= first_4.group[s];
      send_seed[s]  <= has_old[s] ? seed[s] : {record_4.eta, first_4.col[s]};
    end
  end

  // Hold the objects at their homes
  logic [PAY_W-1:0] store[Sectors];
  logic [PAY_W-1:0] store_next[Sectors];
  logic [PAY_W-1:0] fresh[Sectors];

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      fresh[s] = '0;
      for (int g = 0; g < Span; g++) begin
        if (take_group[s] == SpanBits'(g) && sector_start(s) / GROUP_COLS + g < Groups) begin
          fresh[s] |= pay[sector_start(s)/GROUP_COLS+g];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Sectors; s++) begin
      if (take[s]) begin
        store_next[s] = fresh[s];
      end else if (move[s]) begin
        store_next[s] = store[move_from[s]];
      end else begin
        store_next[s] = store[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    store <= store_next;
  end

  // Send the closed plateaus from flops
  // A kept object leaves from its winner's home as the strip's commands apply,
  // and a plateau that starts in the last strip takes its group's object.
  always_ff @(posedge clk) begin
    lane_valid <= '0;
    lane_eta   <= '0;
    lane_phi   <= '0;
    lane_pay   <= '0;
    if (!clear) begin
      for (int s = 0; s < Sectors; s++) begin
        lane_valid[s] <= send_kept[s] || send_new[s];
        if (send_kept[s] || send_new[s]) begin
          {lane_eta[s], lane_phi[s]} <= send_seed[s];
        end
        lane_pay[s] <= (send_kept[s] ? store[s] : '0) | (send_new[s] ? fresh[s] : '0);
      end
    end
  end

endmodule
