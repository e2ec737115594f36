// Streaming tower reorderer

module tcj_perm
  import tcj_pkg::*;
#(
    // The parameter takes the package map's name on purpose
    /* verilator lint_off VARHIDDEN */
    parameter link_map_t LINK_MAP = tcj_pkg::LINK_MAP
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_arrival_if.sink arrival,
    tcj_raw_strip_if.source strip
);

  import tcj_perm_pkg::*;

  localparam plan_t Plan = decompose(LINK_MAP);
  localparam int Stages = int'(Plan.count);
  localparam int Delay = int'(Plan.delay);

  // Refuse a map the exchanges cannot build at minimum delay
  if (!map_is_bijection(LINK_MAP)) begin : g_not_bijection
    $fatal(1, "tcj_perm: LINK_MAP is not a bijection of the index bits");
  end else if (!Plan.complete) begin : g_no_plan
    $fatal(1, "tcj_perm: no bit-exchange sequence found for LINK_MAP");
  end else if (Delay != d_min(LINK_MAP)) begin : g_delay_mismatch
    $fatal(1, "tcj_perm: exchange delays sum to %0d, D_MIN is %0d", Delay, d_min(LINK_MAP));
  end

  logic open_q;
  logic accept;
  logic strip_valid;
  side_t side_in;
  logic [Delay:0] valid_tap;
  side_t [Delay:0] side_tap;
  word_t arrival_word;
  word_t sorted_word;

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Take only whole events, from their first item on
  assign accept = !clear && arrival.valid && (arrival.first || open_q);

  always_ff @(posedge clk) begin
    if (clear) begin
      open_q <= 1'b0;
    end else if (accept) begin
      open_q <= !arrival.last;
    end
  end

  // Carry markers and the word index along the stages
  assign side_in = '{
          first: arrival.first,
          last: arrival.last,
          index: arrival.index,
          tag: arrival.tag,
          bank: arrival.bank
      };

  if (Delay > 0) begin : g_side
    logic  [Delay:1] valid_q;
    side_t [Delay:1] side_q;

    always_ff @(posedge clk) begin
      if (clear) begin
        valid_q <= '0;
      end else begin
        valid_q <= valid_tap[Delay-1:0];
      end
    end

    always_ff @(posedge clk) begin
      side_q <= side_tap[Delay-1:0];
    end

    assign valid_tap = {valid_q, accept};
    assign side_tap  = {side_q, side_in};
  end else begin : g_no_side
    assign valid_tap = accept;
    assign side_tap  = side_in;
  end

  // Lane and slot already form the word position
  assign arrival_word = arrival.tower;

  // Selects of every stage and the taps they stand for, read by the checker
  localparam int Checked = (Stages > 0) ? Stages : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [Checked-1:0][SS_COPIES-1:0] stage_select;
  logic [Checked-1:0] stage_live;
  /* verilator lint_on UNUSEDSIGNAL */

  // Look one edge ahead of each stage input. Past the first stage this is
  // the previous tap. At the reorderer input an open event steps its index,
  // and anything else (a new event, idle, reset) steers like index zero.
  logic ahead_valid;
  logic [ETA_BITS-1:0] ahead_index;

  assign ahead_valid = accept && !arrival.last;
  assign ahead_index = arrival.index + ETA_BITS'(1);

  // Exchange stages, each steered by selects registered one edge before its
  // item arrives, so that no input reaches a select. An idle cycle steers
  // like index zero, which is what the tail of the last event needs to leave
  // the buffers.
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    localparam exchange_t Exchange = Plan.exchange[s];
    localparam int Offset = stage_offset(Plan.exchange, s);
    localparam int High = int'(Exchange.high);
    localparam int Low = int'(Exchange.low);

    word_t stage_in;
    word_t stage_out;
    logic next_valid;
    logic [ETA_BITS-1:0] next_index;

    if (s == 0) begin : g_first
      assign stage_in = arrival_word;
    end else begin : g_next
      assign stage_in = g_stage[s-1].stage_out;
    end

    if (Offset == 0) begin : g_at_input
      assign next_valid = ahead_valid;
      assign next_index = ahead_index;
    end else begin : g_at_tap
      assign next_valid = valid_tap[Offset-1];
      assign next_index = side_tap[Offset-1].index;
    end

    if (Exchange.serial_serial) begin : g_serial
      logic [SS_COPIES-1:0] bypass;

      assign stage_select[s] = bypass;
      assign stage_live[s] = valid_tap[Offset] && side_tap[Offset].index[High] &&
          !side_tap[Offset].index[Low];

      tcj_copies #(
          .COPIES(SS_COPIES),
          .CLEAR (1'b1)
      ) u_bypass (
          .clk(clk),
          .clear(clear),
          .d(next_valid && next_index[High] && !next_index[Low]),
          .q(bypass)
      );

      tcj_perm_ss #(
          .HIGH_BIT(High),
          .LOW_BIT (Low)
      ) u_exchange (
          .clk(clk),
          .rst_n(rst_n),
          .clear(cfg.soft_rst),
          .bypass(bypass),
          .in_word(stage_in),
          .out_word(stage_out)
      );
    end else begin : g_parallel
      logic [SP_COPIES-1:0] swap;

      for (genvar c = 0; c < SS_COPIES; c++) begin : g_select
        assign stage_select[s][c] = swap[c%SP_COPIES];
      end
      assign stage_live[s] = valid_tap[Offset] && side_tap[Offset].index[High];

      tcj_copies #(
          .COPIES(SP_COPIES),
          .CLEAR (1'b1)
      ) u_swap (
          .clk(clk),
          .clear(clear),
          .d(next_valid && next_index[High]),
          .q(swap)
      );

      tcj_perm_sp #(
          .SERIAL_BIT  (High),
          .PARALLEL_BIT(Low)
      ) u_exchange (
          .clk(clk),
          .rst_n(rst_n),
          .clear(cfg.soft_rst),
          .swap(swap),
          .in_word(stage_in),
          .out_word(stage_out)
      );
    end
  end

  if (Stages == 0) begin : g_wired
    assign sorted_word  = arrival_word;
    assign stage_select = '0;
    assign stage_live   = '0;
  end else begin : g_staged
    assign sorted_word = g_stage[Stages-1].stage_out;
  end

  // Swap parallel bits into phi order
  localparam wiring_t Wiring = phi_wiring(Plan.parallel_bit);
  localparam int Swaps = int'(Wiring.count);

  for (genvar k = 0; k < Swaps; k++) begin : g_wire
    localparam int Low = int'(Wiring.pair_low[k]);
    localparam int High = int'(Wiring.pair_high[k]);
    localparam int Shift = TOWER_W * ((1 << High) - (1 << Low));
    localparam word_t Rising = position_mask(Low, 1'b1, High, 1'b0);
    localparam word_t Falling = position_mask(Low, 1'b0, High, 1'b1);

    word_t wire_in;
    word_t wire_out;

    if (k == 0) begin : g_first
      assign wire_in = sorted_word;
    end else begin : g_next
      assign wire_in = g_wire[k-1].wire_out;
    end

    // Move the towers whose two bits differ, which is wiring only
    assign wire_out = (wire_in & ~(Rising | Falling)) | (wire_in & Rising) << Shift |
        (wire_in & Falling) >> Shift;
  end

  if (Swaps == 0) begin : g_in_order
    assign strip.tower = sorted_word;
  end else begin : g_swapped
    assign strip.tower = g_wire[Swaps-1].wire_out;
  end

  // Drive the markers from the last tap's flops. A reset clears them at its
  // first edge, and cal ignores its input while it is held in reset itself.
  // A map with no exchange has no flop, so its markers are the accepted ones.
  assign strip_valid = valid_tap[Delay];

  assign strip.valid = strip_valid;
  assign strip.first = strip_valid && side_tap[Delay].first;
  assign strip.last  = strip_valid && side_tap[Delay].last;
  assign strip.eta   = side_tap[Delay].index;
  assign strip.tag   = side_tap[Delay].tag;
  assign strip.bank  = side_tap[Delay].bank;

endmodule
