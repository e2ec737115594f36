// Reorderer bit-exchange plan

package tcj_perm_pkg;
  import tcj_pkg::*;

  localparam int TOWER_W = $bits(raw_tower_t);
  localparam int WORD_W = N_PHI * TOWER_W;

  // One cycle of towers, word position r in bits [TOWER_W*r +: TOWER_W]
  typedef logic [WORD_W-1:0] word_t;

  // Every exchange moves each of its two bits at least one weight level, so a
  // bit takes at most ETA_BITS moves.
  localparam int MAX_EXCHANGES = (IDX_BITS * ETA_BITS + 1) / 2 + 1;

  // A stage keeps its buffer in the RAM wrapper only when it is larger than
  // RAM_MIN_BITS and its rows fill at least half of a 64-row macro. Wide,
  // shallow buffers are shift registers, because a macro costs the area of
  // several hundred flops.
  localparam int RAM_MIN_BITS = 4096;
  localparam int RAM_MIN_ROWS = 32;

  // Every exchange select is a registered copy per group of towers, so that
  // no select flop drives more than 52 mux inputs: two position pairs of a
  // serial-parallel exchange, or two positions of a serial-serial one.
  localparam int PAIRS_PER_SELECT = 2;
  localparam int POSITIONS_PER_SELECT = 2;
  localparam int SP_COPIES = N_PHI / 2 / PAIRS_PER_SELECT;
  localparam int SS_COPIES = N_PHI / POSITIONS_PER_SELECT;

  typedef logic [7:0] slot_index_t;

  // Serial-parallel: serial slot high with parallel slot low.
  // Serial-serial: serial slot high with the lighter serial slot low.
  typedef struct packed {
    logic serial_serial;
    slot_index_t high;
    slot_index_t low;
  } exchange_t;

  typedef exchange_t [MAX_EXCHANGES-1:0] exchange_list_t;
  typedef slot_index_t [PHI_BITS-1:0] parallel_bits_t;

  typedef struct packed {
    logic complete;
    logic [7:0] count;
    logic [15:0] delay;
    exchange_list_t exchange;
    parallel_bits_t parallel_bit;
  } plan_t;

  // Target level of an index bit: 0 on a parallel slot, s + 1 on serial slot s
  function automatic int target_level(input int index_bit);
    return (index_bit >= PHI_BITS) ? index_bit - PHI_BITS + 1 : 0;
  endfunction

  function automatic int exchange_delay(input exchange_t exchange);
    if (exchange.serial_serial) begin
      return (1 << int'(exchange.high)) - (1 << int'(exchange.low));
    end
    return 1 << int'(exchange.high);
  endfunction

  // Decompose the link map into elementary bit exchanges after the method of
  // "Partially Parallel Encoder Architecture for Polar Codes based on
  // Bit-dimension Permutations", sections 2.2 and 2.3, which follows Garrido,
  // Grajal and Gustafsson, "Optimum circuits for bit-dimension permutations",
  // IEEE Trans. VLSI Systems 27(5), 2019. An exchange is taken only when it
  // moves both of its bits toward their target weights and never past them,
  // so every stage delay is paid out of D_MIN exactly once. Among the legal
  // exchanges the one that finishes the most bits wins, to keep the stage
  // count low.
  function automatic plan_t decompose(input link_map_t map);
    plan_t plan;
    int serial_bit[ETA_BITS];
    int parallel_bit[PHI_BITS];
    exchange_t best;
    int best_score;
    int score;
    int high_target;
    int other_target;
    int temp;
    bit finished;

    plan = '0;
    if (!map_is_bijection(map)) return plan;

    // Load the arrival layout
    for (int p = 0; p < PHI_BITS; p++) parallel_bit[p] = int'(map[p]);
    for (int s = 0; s < ETA_BITS; s++) serial_bit[s] = int'(map[POS_CYCLE0+s]);

    for (int step = 0; step <= MAX_EXCHANGES; step++) begin
      finished = 1'b1;
      for (int s = 0; s < ETA_BITS; s++) begin
        if (target_level(serial_bit[s]) != s + 1) finished = 1'b0;
      end
      if (finished) begin
        plan.complete = 1'b1;
        break;
      end
      if (step == MAX_EXCHANGES) break;

      // Score every legal exchange
      best_score = 0;
      best = '0;
      for (int high = ETA_BITS - 1; high >= 0; high--) begin
        high_target = target_level(serial_bit[high]);
        for (int q = 0; q < PHI_BITS; q++) begin
          other_target = target_level(parallel_bit[q]);
          if (high_target == 0 && other_target >= high + 1) begin
            score = 2 + int'(other_target == high + 1);
            if (score > best_score) begin
              best_score = score;
              best = '{serial_serial: 1'b0, high: slot_index_t'(high), low: slot_index_t'(q)};
            end
          end
        end
        for (int low = high - 1; low >= 0; low--) begin
          other_target = target_level(serial_bit[low]);
          if (high_target <= low + 1 && other_target >= high + 1) begin
            score = 1 + int'(high_target == low + 1) + int'(other_target == high + 1);
            if (score > best_score) begin
              best_score = score;
              best = '{serial_serial: 1'b1, high: slot_index_t'(high), low: slot_index_t'(low)};
            end
          end
        end
      end
      if (best_score == 0) break;

      // Apply it
      plan.exchange[step] = best;
      plan.count = 8'(step + 1);
      plan.delay += 16'(exchange_delay(best));
      temp = serial_bit[int'(best.high)];
      if (best.serial_serial) begin
        serial_bit[int'(best.high)] = serial_bit[int'(best.low)];
        serial_bit[int'(best.low)]  = temp;
      end else begin
        serial_bit[int'(best.high)]  = parallel_bit[int'(best.low)];
        parallel_bit[int'(best.low)] = temp;
      end
    end

    for (int p = 0; p < PHI_BITS; p++) plan.parallel_bit[p] = slot_index_t'(parallel_bit[p]);
    return plan;
  endfunction

  // Cycles from the reorderer input to the input of stage n
  function automatic int stage_offset(input exchange_list_t exchange, input int n);
    int offset;
    offset = 0;
    for (int s = 0; s < n; s++) offset += exchange_delay(exchange[s]);
    return offset;
  endfunction

  // Towers whose word position has the given values of two position bits
  function automatic word_t position_mask(input int bit_a, input bit value_a, input int bit_b,
                                          input bit value_b);
    word_t mask;
    mask = '0;
    for (int r = 0; r < N_PHI; r++) begin
      if (((r >> bit_a) & 1) == int'(value_a) && ((r >> bit_b) & 1) == int'(value_b)) begin
        mask[TOWER_W*r+:TOWER_W] = '1;
      end
    end
    return mask;
  endfunction

  // Parallel bit swaps that bring the parallel bits into phi order. Entry k
  // swaps position bits pair_low[k] and pair_high[k].
  typedef struct packed {
    logic [7:0] count;
    slot_index_t [PHI_BITS-1:0] pair_low;
    slot_index_t [PHI_BITS-1:0] pair_high;
  } wiring_t;

  function automatic wiring_t phi_wiring(input parallel_bits_t parallel_bit);
    wiring_t wiring;
    int held[PHI_BITS];
    int temp;
    wiring = '0;
    for (int q = 0; q < PHI_BITS; q++) held[q] = int'(parallel_bit[q]);
    for (int q = 0; q < PHI_BITS; q++) begin
      for (int other = q + 1; other < PHI_BITS; other++) begin
        if (held[q] != q && held[other] == q) begin
          wiring.pair_low[wiring.count]  = slot_index_t'(q);
          wiring.pair_high[wiring.count] = slot_index_t'(other);
          wiring.count++;
          temp = held[q];
          held[q] = held[other];
          held[other] = temp;
        end
      end
    end
    return wiring;
  endfunction

  // Sideband carried along the stages
  typedef struct packed {
    logic first;
    logic last;
    logic [ETA_BITS-1:0] index;
    logic [TAG_W-1:0] tag;
    logic bank;
  } side_t;

endpackage
