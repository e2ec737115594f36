// Reorderer checker

module tcj_perm_chk
  import tcj_pkg::*;
(
    input logic clk,
    input link_map_t link_map,
    input logic [IDX_BITS-1:0] track_pick,
    input logic track_enable,
    input logic rst_n,
    input logic soft_rst,
    input logic arrival_valid,
    input logic arrival_first,
    input logic arrival_last,
    input logic [ETA_BITS-1:0] arrival_index,
    input logic [TAG_W-1:0] arrival_tag,
    input logic arrival_bank,
    input raw_tower_t [N_PHI-1:0] arrival_tower,
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [ETA_BITS-1:0] strip_eta,
    input logic [TAG_W-1:0] strip_tag,
    input logic strip_bank,
    input raw_tower_t [N_PHI-1:0] strip_tower
);

  // The map comes in on a port, so one checker module serves every map
  localparam int Depth = 2 * N_ETA;
  localparam int LastIndex = N_ETA - 1;
  localparam int CountW = $clog2(Depth) + 1;

  logic armed;
  logic in_reset;
  logic open_q;
  logic accept;
  logic [CountW-1:0] delay;
  logic [CountW-1:0] settle_q;
  logic [CountW-1:0] gap_q;
  logic [Depth-1:0] accept_q;
  logic accept_then;
  logic [ETA_BITS-1:0] index_q;
  logic [TAG_W-1:0] tag_q;
  logic bank_q;
  logic [ETA_BITS-1:0] strip_eta_q;
  logic [TAG_W-1:0] strip_tag_q;
  logic strip_bank_q;

  // Tracked tower
  logic [IDX_BITS-1:0] track_choice;
  logic track_arm;
  logic [IDX_BITS-1:0] track_index;
  logic [IDX_BITS-1:0] track_index_q;
  logic [IDX_BITS-1:0] arrival_position;
  logic track_start;
  logic track_busy_q;
  logic [CountW-1:0] track_count_q;
  logic [CountW-1:0] track_delay;
  raw_tower_t track_value_q;
  logic [TAG_W-1:0] track_tag_q;
  logic track_due;
  logic track_now;
  raw_tower_t arrival_at_track;
  raw_tower_t strip_at_track;

  assign in_reset = !rst_n || soft_rst;
  assign delay = CountW'(d_min(link_map));

  // Check nothing before the first reset
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Take whole events from their first item, as the reorderer does
  assign accept = !in_reset && arrival_valid && (arrival_first || open_q);

  always @(posedge clk) begin
    if (in_reset) begin
      open_q <= 1'b0;
    end else if (accept) begin
      open_q <= !arrival_last;
    end
  end

  always @(posedge clk) begin
    accept_q <= {accept_q[Depth-2:0], accept};
  end

  // Item taken D_MIN edges ago
  assign accept_then = accept_q[$clog2(Depth)'(delay-1'b1)];

  // Count edges since the last reset and idle edges since the last event
  always @(posedge clk) begin
    if (in_reset) begin
      settle_q <= '0;
      gap_q <= CountW'(Depth);
    end else begin
      if (settle_q < delay) settle_q <= settle_q + 1'b1;
      if (accept && arrival_last) gap_q <= '0;
      else if (!open_q && !accept && gap_q < CountW'(Depth)) gap_q <= gap_q + 1'b1;
    end
  end

  // Remember the previous edge
  always @(posedge clk) begin
    index_q <= arrival_index;
    tag_q <= arrival_tag;
    bank_q <= arrival_bank;
    strip_eta_q <= strip_eta;
    strip_tag_q <= strip_tag;
    strip_bank_q <= strip_bank;
  end

  // Pick a tower and an event to follow. A simulation walks every index in
  // turn, and a formal tool adds its own free pick.
  localparam int Towers = N_ETA * N_PHI;

  logic [IDX_BITS-1:0] walk_q;

  always @(posedge clk) begin
    if (accept && arrival_first) walk_q <= walk_q + IDX_BITS'(Towers / 2 + 1);
  end

  assign track_choice = walk_q ^ track_pick;
  assign track_arm = track_enable;

  // Arrival position of a tower index
  always_comb begin
    arrival_position = '0;
    for (int p = 0; p < IDX_BITS; p++) begin
      arrival_position[p] = track_index[$clog2(IDX_BITS)'(link_map[p])];
    end
  end

  assign track_index = track_busy_q ? track_index_q : track_choice;
  assign track_start = !track_busy_q && track_arm && accept &&
      arrival_index == arrival_position[IDX_BITS-1:PHI_BITS];
  assign track_delay = delay + CountW'(track_index[IDX_BITS-1:PHI_BITS]) - CountW'(arrival_index);

  always @(posedge clk) begin
    if (in_reset) begin
      track_busy_q <= 1'b0;
    end else if (track_start && track_delay != '0) begin
      track_busy_q <= 1'b1;
    end else if (track_due) begin
      track_busy_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (track_start) begin
      track_index_q <= track_choice;
      track_value_q <= arrival_at_track;
      track_tag_q   <= arrival_tag;
      track_count_q <= track_delay - 1'b1;
    end else if (track_busy_q) begin
      track_count_q <= track_count_q - 1'b1;
    end
  end

  // Shift rather than index, which keeps the simulation model small. Only
  // the bottom tower of each shifted word is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$bits(arrival_tower)-1:0] arrival_shifted;
  logic [  $bits(strip_tower)-1:0] strip_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign arrival_shifted = arrival_tower >> ($bits(raw_tower_t) * arrival_position[PHI_BITS-1:0]);
  assign strip_shifted = strip_tower >> ($bits(raw_tower_t) * track_index[PHI_BITS-1:0]);
  assign arrival_at_track = arrival_shifted[$bits(raw_tower_t)-1:0];
  assign strip_at_track = strip_shifted[$bits(raw_tower_t)-1:0];

  // The tower leaves at its processing slot D_MIN after its strip's item
  assign track_due = track_busy_q && track_count_q == '0;
  assign track_now = track_start && track_delay == '0;

`ifdef FORMAL
  logic continue_q;
  logic strip_continue_q;

  // Edges that must continue an event
  always @(posedge clk) begin
    continue_q <= accept && !arrival_last;
    strip_continue_q <= !in_reset && strip_valid && !strip_last;
  end

  always @(posedge clk) begin
    if (armed) begin
      // Arrival stream protocol
      a_first_index : assert (in_reset || !(arrival_valid && arrival_first) || arrival_index == '0);
      a_last_index :
      assert (in_reset || !(arrival_valid && arrival_last) || arrival_index == ETA_BITS'(LastIndex));
      a_event_contiguous :
      assert (in_reset || !continue_q || (arrival_valid && arrival_index == index_q + 1'b1 &&
                                          arrival_tag == tag_q && arrival_bank == bank_q));
      a_event_spacing :
      assert (in_reset || !(arrival_valid && arrival_first && !open_q) || gap_q == '0 ||
              gap_q >= delay);

      // Strips follow accepted items by exactly D_MIN. A reset clears them
      // from its first edge on, so a strip may still leave in its first cycle.
      a_strip_timing :
      assert (strip_valid == (delay == '0 ? accept : settle_q >= delay && accept_then));
      a_strip_markers :
      assert (!strip_valid || (strip_first == (strip_eta == '0) &&
                               strip_last == (strip_eta == ETA_BITS'(LastIndex))));
      a_strip_sequence :
      assert (in_reset || !strip_continue_q ||
              (strip_valid && strip_eta == strip_eta_q + 1'b1 && strip_tag == strip_tag_q &&
               strip_bank == strip_bank_q));

      // Every tower leaves once, at its processing slot
      a_tower_slot :
      assert (!(track_due || track_now) || in_reset ||
              (strip_valid && strip_eta == track_index[IDX_BITS-1:PHI_BITS] &&
               strip_tag == (track_now ? arrival_tag : track_tag_q) &&
               strip_at_track == (track_now ? arrival_at_track : track_value_q)));

      // Reach a checked tower, also right after the previous event
      c_tower_slot : cover (track_due && strip_valid);
      c_back_to_back : cover (track_due && strip_valid && gap_q == '0 && strip_eta == '0);
    end
  end

`else

  // Arrival stream protocol
  a_first_index :
  assert property (@(posedge clk) disable iff (!armed || in_reset)
    arrival_valid && arrival_first |-> arrival_index == '0);

  a_last_index :
  assert property (@(posedge clk) disable iff (!armed || in_reset)
    arrival_valid && arrival_last |-> arrival_index == ETA_BITS'(LastIndex));

  a_event_contiguous :
  assert property (@(posedge clk) disable iff (!armed)
    accept && !arrival_last |=> in_reset || (arrival_valid && arrival_index == index_q + 1'b1 &&
      arrival_tag == tag_q && arrival_bank == bank_q));

  // A new event follows the last one directly or after the buffers drained
  a_event_spacing :
  assert property (@(posedge clk) disable iff (!armed || in_reset)
    arrival_valid && arrival_first && !open_q |-> gap_q == '0 || gap_q >= delay);

  // Strips follow accepted items by exactly D_MIN. A reset clears them from
  // its first edge on, so a strip may still leave in its first cycle.
  a_strip_timing :
  assert property (@(posedge clk) disable iff (!armed)
    strip_valid == (delay == '0 ? accept : settle_q >= delay && accept_then));

  // Markers agree with the strip index
  a_strip_markers :
  assert property (@(posedge clk) disable iff (!armed)
    strip_valid |-> strip_first == (strip_eta == '0) &&
      strip_last == (strip_eta == ETA_BITS'(LastIndex)));

  a_strip_sequence :
  assert property (@(posedge clk) disable iff (!armed)
    !in_reset && strip_valid && !strip_last |=> in_reset || (strip_valid &&
      strip_eta == strip_eta_q + 1'b1 && strip_tag == strip_tag_q && strip_bank == strip_bank_q));

  // Every tower leaves once, at its processing slot
  a_tower_slot :
  assert property (@(posedge clk) disable iff (!armed || in_reset)
    track_due || track_now |-> strip_valid &&
      strip_eta == track_index[IDX_BITS-1:PHI_BITS] &&
      strip_tag == (track_now ? arrival_tag : track_tag_q) &&
      strip_at_track == (track_now ? arrival_at_track : track_value_q));

`endif

endmodule

// The formal harness connects its own checker with a free pick
`ifndef FORMAL
bind tcj_perm tcj_perm_chk u_perm_chk (
    .clk(clk),
    .link_map(LINK_MAP),
    .track_pick('0),
    .track_enable(1'b1),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .arrival_valid(arrival.valid),
    .arrival_first(arrival.first),
    .arrival_last(arrival.last),
    .arrival_index(arrival.index),
    .arrival_tag(arrival.tag),
    .arrival_bank(arrival.bank),
    .arrival_tower(arrival.tower),
    .strip_valid(strip.valid),
    .strip_first(strip.first),
    .strip_last(strip.last),
    .strip_eta(strip.eta),
    .strip_tag(strip.tag),
    .strip_bank(strip.bank),
    .strip_tower(strip.tower)
);
`endif
