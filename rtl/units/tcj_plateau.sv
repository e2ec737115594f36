// Plateau tracker

module tcj_plateau
  import tcj_pkg::*;
#(
    parameter int HALF = 1,
    parameter int GROUP_COLS = 2,
    parameter int PAY_W = 32,
    parameter int DELAY = 2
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

  if (HALF < 1 || DELAY < 1 || N_PHI % GROUP_COLS != 0 || Sectors < 3 || Sectors > Groups) begin : g_size_check
    $error(
        "tcj_plateau: needs HALF >= 1, DELAY >= 1, GROUP_COLS dividing N_PHI and 3 to N_PHI/GROUP_COLS sectors"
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

  // Delay the peak stream to meet its objects
  logic track_valid;
  logic track_first;
  logic track_last;
  logic [ETA_BITS-1:0] track_eta;
  logic [N_PHI-1:0] track_peak;

  if (DELAY > 1) begin : g_delay
    logic [DELAY-2:0] line_valid;
    logic [DELAY-2:0] line_first;
    logic [DELAY-2:0] line_last;
    logic [DELAY-2:0][ETA_BITS-1:0] line_eta;
    logic [DELAY-2:0][N_PHI-1:0] line_peak;

    always_ff @(posedge clk) begin
      if (clear) begin
        line_valid <= '0;
      end else begin
        line_valid[0] <= peak_valid;
        for (int k = 1; k < DELAY - 1; k++) line_valid[k] <= line_valid[k-1];
      end
    end

    always_ff @(posedge clk) begin
      line_first[0] <= peak_first;
      line_last[0]  <= peak_last;
      line_eta[0]   <= peak_eta;
      line_peak[0]  <= peak;
      for (int k = 1; k < DELAY - 1; k++) begin
        line_first[k] <= line_first[k-1];
        line_last[k]  <= line_last[k-1];
        line_eta[k]   <= line_eta[k-1];
        line_peak[k]  <= line_peak[k-1];
      end
    end

    assign track_valid = line_valid[DELAY-2];
    assign track_first = line_first[DELAY-2];
    assign track_last  = line_last[DELAY-2];
    assign track_eta   = line_eta[DELAY-2];
    assign track_peak  = line_peak[DELAY-2];
  end else begin : g_direct
    assign track_valid = peak_valid;
    assign track_first = peak_first;
    assign track_last  = peak_last;
    assign track_eta   = peak_eta;
    assign track_peak  = peak;
  end

  // Follow the event. A strip outside an event, as after a clear in mid-event,
  // is ignored, so that no plateau is sent without its first strips.
  logic in_event;
  logic taken;

  assign taken = track_valid && (track_first || in_event);

  always_ff @(posedge clk) begin
    if (clear) begin
      in_event <= 1'b0;
    end else if (taken) begin
      in_event <= !track_last;
    end
  end

  // Tracker state
  // live counts the strips that can still link to a column. Every open plateau
  // has one home sector, where its seed and its object are kept.
  logic [N_PHI-1:0][LiveBits-1:0] live;
  logic [SectorBits-1:0] home[Sectors];
  index_t seed[Sectors];

  // Mark the columns and sectors in play
  logic [N_PHI-1:0] old_col;
  logic [N_PHI-1:0] in_play;
  logic [N_PHI-1:0][LiveBits-1:0] live_next;
  row_t active;
  row_t old;
  row_t live_after;
  row_t link_up;

  always_comb begin
    for (int c = 0; c < N_PHI; c++) begin
      old_col[c] = !track_first && (live[c] != '0);
      in_play[c] = old_col[c] || track_peak[c];
      if (track_last) begin
        live_next[c] = '0;
      end else if (track_peak[c]) begin
        live_next[c] = LiveBits'(HALF);
      end else if (old_col[c]) begin
        live_next[c] = live[c] - 1'b1;
      end else begin
        live_next[c] = '0;
      end
    end

    for (int s = 0; s < Sectors; s++) begin
      active[s] = 1'b0;
      old[s] = 1'b0;
      live_after[s] = 1'b0;
      for (int k = 0; k < sector_width(s); k++) begin
        active[s] |= in_play[sector_start(s)+k];
        old[s] |= old_col[sector_start(s)+k];
        live_after[s] |= (live_next[sector_start(s)+k] != '0);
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

  // Join sectors by links and by a shared home
  row_t joined[Sectors];

  for (genvar s = 0; s < Sectors; s++) begin : g_join
    localparam int Up = (s + 1) % Sectors;
    localparam int Down = (s + Sectors - 1) % Sectors;

    always_comb begin
      for (int t = 0; t < Sectors; t++) begin
        joined[s][t] = active[s] && active[t] && old[s] && old[t] && (home[s] == home[t]);
      end
      joined[s][s] = active[s];
      joined[s][Up] |= link_up[s];
      joined[s][Down] |= link_up[Down];
    end
  end

  // Close the relation by repeated squaring, one doubling of path length each
  // Each squaring is a module of its own, so that synthesis maps it once.
  row_t reach[Sectors];

  for (genvar n = 0; n < Squarings; n++) begin : g_square
    row_t to[Sectors];

    if (n == 0) begin : g_first
      tcj_plateau_square #(
          .SECTORS(Sectors)
      ) u_square (
          .from(joined),
          .to  (to)
      );
    end else begin : g_later
      tcj_plateau_square #(
          .SECTORS(Sectors)
      ) u_square (
          .from(g_square[n-1].to),
          .to  (to)
      );
    end
  end

  assign reach = g_square[Squarings-1].to;

  // Pick the winner of each merged plateau, the home of the lowest seed
  row_t is_home;
  row_t lower_seed[Sectors];
  row_t winner;
  row_t has_old;

  always_comb begin
    for (int u = 0; u < Sectors; u++) is_home[u] = old[u] && (home[u] == SectorBits'(u));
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
      has_old[u] = (reach[u] & old) != '0;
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
        if (track_peak[sector_start(s)+k]) begin
          first_col[s] = PHI_BITS'(sector_start(s) + k);
          first_group[s] =
              SpanBits'((sector_start(s) + k) / GROUP_COLS - sector_start(s) / GROUP_COLS);
        end
      end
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
      seed_next[s] = {track_eta, first_col[s]};
      if (has_old[s]) begin
        seed_next[s] = '0;
        for (int t = 0; t < Sectors; t++) begin
          if (winner_of[s][t]) seed_next[s] |= seed[t];
        end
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

  always_ff @(posedge clk) begin
    if (taken) begin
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
    if (clear || !taken) begin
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
    move_from  <= source;
    take_group <= first_group;
    for (int s = 0; s < Sectors; s++) begin
      send_seed[s] <= has_old[s] ? seed[s] : {track_eta, first_col[s]};
    end
  end

  // Hold the objects at their homes
  logic [PAY_W-1:0] store[Sectors];
  logic [PAY_W-1:0] store_next[Sectors];
  logic [PAY_W-1:0] kept_pay[Sectors];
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

  // Latch the object of a closing plateau as its home takes it, so that kept
  // objects leave the tracker from flops. The unit's outputs follow the lanes
  // through one more gate, and a home select in front left too little of the
  // output budget to share with a cut at the tracker.
  always_ff @(posedge clk) begin
    for (int s = 0; s < Sectors; s++) begin
      kept_pay[s] <= (!clear && taken && winner[s] && closing[s]) ? store_next[s] : '0;
    end
  end

  // Send the closed plateaus
  always_comb begin
    lane_valid = '0;
    lane_eta   = '0;
    lane_phi   = '0;
    lane_pay   = '0;
    for (int s = 0; s < Sectors; s++) begin
      lane_valid[s] = send_kept[s] || send_new[s];
      if (lane_valid[s]) begin
        {lane_eta[s], lane_phi[s]} = send_seed[s];
      end
      lane_pay[s] = kept_pay[s];
      if (send_new[s]) begin
        lane_pay[s] |= fresh[s];
      end
    end
  end

endmodule
