// Sorter testbench stimulus and reference model

package sort_tb_pkg;
  import tcj_pkg::*;

  typedef slot_t slot_q_t[$];

  // Tower index of a candidate
  function automatic int tower_index(input slot_t entry);
    return int'(entry.obj.eta) * N_PHI + int'(entry.obj.phi);
  endfunction

  // Reference list: full sort of every candidate, ET descending and then
  // tower index ascending, cut to n and padded with empty entries
  function automatic slot_q_t top_n(input slot_q_t candidates, input int n);
    slot_q_t sorted;
    slot_q_t result;
    sorted = candidates;
    sorted.rsort(entry) with ({entry.obj.et, 32'(N_ETA * N_PHI - tower_index(entry))});
    for (int p = 0; p < n; p++) begin
      result.push_back((p < sorted.size()) ? sorted[p] : slot_t'(0));
    end
    return result;
  endfunction

  // Small deterministic generator, one per bench
  class rng_t;
    longint unsigned state;

    function new(input longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // Uniform in lo..hi
    function int range(input int lo, input int hi);
      return lo + int'(next() % 64'(unsigned'(hi - lo + 1)));
    endfunction

    // True with probability num/den
    function bit chance(input int num, input int den);
      return range(0, den - 1) < num;
    endfunction
  endclass

  // One cycle of stimulus
  class beat_t;
    bit valid;
    bit first;
    bit last;
    bit [TAG_W-1:0] tag;
    bit [ETA_BITS-1:0] centre;
    slot_t slots[];
    bit soft_rst;
    bit hard_rst;

    function new(input int n_slot);
      slots = new[n_slot];
    endfunction
  endclass

  typedef enum int {
    EtWide,
    EtNarrow,
    EtSmall,
    EtPlateau,
    EtCentreEqual,
    EtSaturated
  } et_mode_e;

  // Event builder. Centres are taken in a random eta order so that ties
  // break both ways across centres. A candidate has any eta up to its centre
  // and any phi, and every index is used once in an event.
  class stimulus_t;
    rng_t rng;
    int n_slot;
    int tag_count;
    slot_t watch;
    beat_t plan[$];

    function new(input int slots, input longint unsigned seed);
      rng = new(seed);
      n_slot = slots;
      tag_count = 0;
      new_watch();
    endfunction

    function void shuffle(ref int values[$]);
      for (int i = values.size() - 1; i > 0; i--) begin
        int j;
        int swap;
        j = rng.range(0, i);
        swap = values[i];
        values[i] = values[j];
        values[j] = swap;
      end
    endfunction

    function slot_t any_slot();
      return slot_t'(rng.next());
    endfunction

    function logic [OBJ_ET_W-1:0] pick_et(input et_mode_e mode, input logic [OBJ_ET_W-1:0] level,
                                          input logic [OBJ_ET_W-1:0] centre_level);
      case (mode)
        EtNarrow: return OBJ_ET_W'(rng.range(0, 3));
        EtSmall: return OBJ_ET_W'(rng.range(0, 255));
        EtPlateau: return level;
        EtCentreEqual: return centre_level;
        EtSaturated: return rng.chance(1, 2) ? '1 : OBJ_ET_W'(rng.range(0, 65535));
        default: return OBJ_ET_W'(rng.range(0, 65535));
      endcase
    endfunction

    // Move value into the first count places of a shuffled list
    function void bring_forward(ref int values[$], input int value, input int count);
      foreach (values[k]) begin
        if (values[k] == value && k >= count) begin
          int target;
          target = rng.range(0, count - 1);
          values[k] = values[target];
          values[target] = value;
        end
      end
    endfunction

    // Pick a free index at or below the centre, half of them in the centre's
    // own strip. Give up after a few tries, so that a crowded event leaves
    // the slot empty.
    function bit pick_index(ref bit used[N_ETA][N_PHI], input int centre, output int eta,
                            output int phi);
      for (int attempt = 0; attempt < 8; attempt++) begin
        eta = rng.chance(1, 2) ? centre : rng.range(0, centre);
        phi = rng.range(0, N_PHI - 1);
        if (!used[eta][phi]) begin
          used[eta][phi] = 1'b1;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void add_event(input int centres, input int density, input et_mode_e mode,
                            input bit inject, input int max_gap);
      int etas[$];
      int watch_centre;
      int watch_slot;
      bit used[N_ETA][N_PHI];
      logic [OBJ_ET_W-1:0] level;
      logic [OBJ_ET_W-1:0] centre_levels[2];
      bit [TAG_W-1:0] tag;

      tag = TAG_W'(tag_count);
      tag_count++;
      level = OBJ_ET_W'(rng.range(0, 65535));
      centre_levels[0] = OBJ_ET_W'(rng.range(0, 65535));
      centre_levels[1] = rng.chance(1, 2) ? centre_levels[0] : OBJ_ET_W'(rng.range(0, 65535));

      for (int e = 0; e < N_ETA; e++) etas.push_back(e);
      shuffle(etas);

      // Reserve the watched index on a random centre at or above its eta
      watch_centre = -1;
      watch_slot   = -1;
      if (inject) begin
        int above[$];
        for (int c = 0; c < centres; c++) begin
          if (etas[c] >= int'(watch.obj.eta)) above.push_back(c);
        end
        if (above.size() == 0) begin
          bring_forward(etas, int'(watch.obj.eta), centres);
          for (int c = 0; c < centres; c++) begin
            if (etas[c] == int'(watch.obj.eta)) above.push_back(c);
          end
        end
        watch_centre = above[rng.range(0, above.size()-1)];
        watch_slot = rng.range(0, n_slot - 1);
        used[int'(watch.obj.eta)][int'(watch.obj.phi)] = 1'b1;
      end

      for (int c = 0; c < centres; c++) begin
        beat_t beat;
        logic [OBJ_ET_W-1:0] centre_level;

        centre_level = centre_levels[rng.range(0, 1)];
        beat = new(n_slot);
        beat.valid = 1'b1;
        beat.first = (c == 0);
        beat.last = (c == centres - 1);
        beat.tag = tag;
        beat.centre = ETA_BITS'(etas[c]);
        for (int s = 0; s < n_slot; s++) begin
          int eta;
          int phi;
          if (c == watch_centre && s == watch_slot) begin
            beat.slots[s] = watch;
          end else if (rng.chance(density, 8) && pick_index(used, etas[c], eta, phi)) begin
            beat.slots[s].valid = 1'b1;
            beat.slots[s].obj.et = pick_et(mode, level, centre_level);
            beat.slots[s].obj.eta = OBJ_ETA_W'(eta);
            beat.slots[s].obj.phi = OBJ_PHI_W'(phi);
            beat.slots[s].obj.quality = OBJ_QUAL_W'(rng.range(0, 7));
          end else begin
            // Empty slots carry junk, which the sorter must clear
            beat.slots[s] = any_slot();
            beat.slots[s].valid = 1'b0;
          end
        end
        plan.push_back(beat);
        if (max_gap > 0 && rng.chance(1, 4)) add_idle(rng.range(1, max_gap));
      end
    endfunction

    // Fill each centre with pairs of equal ET, one pair at one phi in two
    // strips and the next in one strip at two phis, so that the network
    // must break ties on eta and then on phi
    function void add_tie_event(input int centres);
      int etas[$];
      bit used[N_ETA][N_PHI];
      logic [OBJ_ET_W-1:0] levels[2];
      bit [TAG_W-1:0] tag;

      tag = TAG_W'(tag_count);
      tag_count++;
      levels[0] = OBJ_ET_W'(rng.range(0, 65535));
      levels[1] = OBJ_ET_W'(rng.range(0, 65535));
      for (int e = 0; e < N_ETA; e++) etas.push_back(e);
      shuffle(etas);

      for (int c = 0; c < centres; c++) begin
        beat_t beat;
        beat = new(n_slot);
        beat.valid = 1'b1;
        beat.first = (c == 0);
        beat.last = (c == centres - 1);
        beat.tag = tag;
        beat.centre = ETA_BITS'(etas[c]);
        for (int s = 0; s < n_slot; s++) begin
          beat.slots[s] = any_slot();
          beat.slots[s].valid = 1'b0;
        end
        for (int s = 0; s + 1 < n_slot; s += 2) begin
          int eta;
          int phi;
          int pair_eta;
          int pair_phi;
          if (!pick_index(used, etas[c], eta, phi)) continue;
          pair_eta = eta;
          pair_phi = phi;
          if ((s / 2) % 2 == 0 && etas[c] > 0) begin
            pair_eta = (eta + rng.range(1, etas[c])) % (etas[c] + 1);
          end else begin
            pair_phi = (phi + rng.range(1, N_PHI - 1)) % N_PHI;
          end
          beat.slots[s].valid = 1'b1;
          beat.slots[s].obj.et = levels[rng.range(0, 1)];
          beat.slots[s].obj.eta = OBJ_ETA_W'(eta);
          beat.slots[s].obj.phi = OBJ_PHI_W'(phi);
          beat.slots[s].obj.quality = OBJ_QUAL_W'(rng.range(0, 7));
          if (!used[pair_eta][pair_phi]) begin
            used[pair_eta][pair_phi] = 1'b1;
            beat.slots[s+1] = beat.slots[s];
            beat.slots[s+1].obj.eta = OBJ_ETA_W'(pair_eta);
            beat.slots[s+1].obj.phi = OBJ_PHI_W'(pair_phi);
          end
        end

        // Swap slots at random, so that the lower index comes on either wire
        for (int s = n_slot - 1; s > 0; s--) begin
          int j;
          slot_t swap;
          j = rng.range(0, s);
          swap = beat.slots[s];
          beat.slots[s] = beat.slots[j];
          beat.slots[j] = swap;
        end
        plan.push_back(beat);
      end
    endfunction

    // Idle cycles carry random markers and slots, which must be ignored
    function void add_idle(input int cycles);
      for (int i = 0; i < cycles; i++) begin
        beat_t beat;
        beat = new(n_slot);
        beat.first = rng.chance(1, 2);
        beat.last = rng.chance(1, 2);
        beat.tag = TAG_W'(rng.range(0, 7));
        beat.centre = ETA_BITS'(rng.range(0, N_ETA - 1));
        for (int s = 0; s < n_slot; s++) beat.slots[s] = any_slot();
        plan.push_back(beat);
      end
    endfunction

    function void add_random_event(input int max_gap);
      int density;
      et_mode_e mode;
      int centres;
      density = rng.chance(1, 8) ? 0 : rng.range(1, 8);
      mode = et_mode_e'(rng.range(0, 5));
      centres = rng.chance(1, 2) ? N_ETA : rng.range(1, N_ETA);
      add_event(centres, density, mode, rng.chance(1, 2), max_gap);
    endfunction

    // Pick a new watched candidate, only while nothing is in flight
    function void new_watch();
      watch.valid = 1'b1;
      case (rng.range(
          0, 3
      ))
        0: watch.obj.et = OBJ_ET_W'(rng.range(0, 3));
        1: watch.obj.et = OBJ_ET_W'(rng.range(60000, 65535));
        default: watch.obj.et = OBJ_ET_W'(rng.range(0, 65535));
      endcase
      watch.obj.eta = OBJ_ETA_W'(rng.range(0, N_ETA - 1));
      watch.obj.phi = OBJ_PHI_W'(rng.range(0, N_PHI - 1));
      watch.obj.quality = OBJ_QUAL_W'(rng.range(0, 7));
    endfunction

    // Put a soft reset on one beat at or after from, or hold rst_n low for
    // a few beats. With cut set, the rest of the interrupted event is
    // removed so that the next event starts right after the reset.
    function void add_reset(input int from, input bit hard, input bit cut);
      int at;
      int length;
      at = rng.range(from, plan.size() - 1);
      length = hard ? rng.range(1, 3) : 1;
      for (int i = at; i < at + length && i < plan.size(); i++) begin
        if (hard) plan[i].hard_rst = 1'b1;
        else plan[i].soft_rst = 1'b1;
      end
      if (cut) begin
        int next;
        next = at + length;
        while (next < plan.size() && !(plan[next].valid && plan[next].first)) plan.delete(next);
      end
    endfunction
  endclass

  // A list the model expects, and the edge it is due at
  class expect_t;
    longint due;
    bit [TAG_W-1:0] tag;
    slot_q_t entries;
    bit watch_in_event;
  endclass

  // Reference model and scoreboard, fed with what the ports carry at each edge
  class model_t;
    string name;
    int n_out;
    int latency;
    expect_t pending[$];
    slot_q_t candidates;
    bit open;
    bit watch_in_event;
    bit reset_seen;
    longint cycle;
    int errors;

    int lists_checked;
    int lists_full;
    int lists_partial;
    int lists_empty;
    int lists_with_ties;
    int lists_eta_ties;
    int lists_phi_ties;
    int centres_mixed;
    int centres_eta_ties;
    int lists_dropped;
    int events_cut;
    int watch_listed;
    int watch_left_out;

    function new(input string label, input int outs, input int lat);
      name = label;
      n_out = outs;
      latency = lat;
      open = 1'b0;
      reset_seen = 1'b0;
      cycle = 0;
      errors = 0;
      lists_checked = 0;
      lists_full = 0;
      lists_partial = 0;
      lists_empty = 0;
      lists_with_ties = 0;
      lists_eta_ties = 0;
      lists_phi_ties = 0;
      centres_mixed = 0;
      centres_eta_ties = 0;
      lists_dropped = 0;
      events_cut = 0;
      watch_listed = 0;
      watch_left_out = 0;
    endfunction

    function void fail(input string message);
      errors++;
      if (errors <= 10) $display("%s: ERROR at edge %0d: %s", name, cycle, message);
    endfunction

    // Compare the list on its edge. Outputs are known only after the
    // first edge that samples rst_n low.
    function void check_output(input logic list_valid, input logic [TAG_W-1:0] list_tag,
                               input slot_t entries[], input slot_t watch);
      cycle++;
      if (!reset_seen) return;
      if (pending.size() > 0 && pending[0].due == cycle) begin
        if (list_valid !== 1'b1) fail("list missing");
        else check_list(pending[0], list_tag, entries, watch);
        void'(pending.pop_front());
      end else if (list_valid !== 1'b0) begin
        fail($sformatf("list.valid is %b with no list due", list_valid));
      end
    endfunction

    function void check_list(input expect_t expected, input logic [TAG_W-1:0] list_tag,
                             input slot_t entries[], input slot_t watch);
      int valid_count;
      bit ties;
      bit eta_ties;
      bit phi_ties;
      bit listed;
      if (list_tag !== expected.tag)
        fail($sformatf("tag %0d, expected %0d", list_tag, expected.tag));
      valid_count = 0;
      ties = 1'b0;
      eta_ties = 1'b0;
      phi_ties = 1'b0;
      listed = 1'b0;
      for (int p = 0; p < n_out; p++) begin
        if (entries[p] !== expected.entries[p]) begin
          fail($sformatf("entry %0d is %h, expected %h", p, entries[p], expected.entries[p]));
        end
        if (expected.entries[p].valid) valid_count++;
        if (expected.entries[p] == watch) listed = 1'b1;
        if (p > 0 && expected.entries[p].valid
            && expected.entries[p].obj.et == expected.entries[p-1].obj.et) begin
          ties = 1'b1;
          if (expected.entries[p].obj.eta != expected.entries[p-1].obj.eta) eta_ties = 1'b1;
          else phi_ties = 1'b1;
        end
      end
      lists_checked++;
      if (valid_count == n_out) lists_full++;
      else if (valid_count == 0) lists_empty++;
      else lists_partial++;
      if (ties) lists_with_ties++;
      if (eta_ties) lists_eta_ties++;
      if (phi_ties) lists_phi_ties++;
      if (listed) watch_listed++;
      else if (expected.watch_in_event) watch_left_out++;
    endfunction

    // Follow the input. A reset empties the sorter, so every list still in
    // flight is dropped and a centre without an open event is ignored.
    function void follow_input(input logic clear, input logic valid, input logic first,
                               input logic last, input logic [TAG_W-1:0] tag, input slot_t slots[],
                               input slot_t watch);
      if (clear) begin
        reset_seen = 1'b1;
        if (open) events_cut++;
        lists_dropped += pending.size();
        pending.delete();
        open = 1'b0;
      end else if (valid) begin
        if (first) begin
          open = 1'b1;
          candidates.delete();
          watch_in_event = 1'b0;
        end
        if (open) begin
          bit mixed;
          bit eta_tie;
          int first_eta;
          int eta_of_et [int];
          mixed = 1'b0;
          eta_tie = 1'b0;
          first_eta = -1;
          foreach (slots[s]) begin
            if (slots[s] == watch) watch_in_event = 1'b1;
            if (slots[s].valid) begin
              int et;
              int eta;
              candidates.push_back(slots[s]);

              // Note candidates of two strips, and equal ET in two strips
              et  = int'(slots[s].obj.et);
              eta = int'(slots[s].obj.eta);
              if (first_eta < 0) first_eta = eta;
              else if (eta != first_eta) mixed = 1'b1;
              if (!eta_of_et.exists(et)) eta_of_et[et] = eta;
              else if (eta_of_et[et] != eta) eta_tie = 1'b1;
            end
          end
          if (mixed) centres_mixed++;
          if (eta_tie) centres_eta_ties++;
          if (last) begin
            expect_t expected;
            expected = new();
            expected.due = cycle + longint'(latency);
            expected.tag = tag;
            expected.entries = top_n(candidates, n_out);
            expected.watch_in_event = watch_in_event;
            pending.push_back(expected);
            open = 1'b0;
          end
        end
      end
    endfunction

    // Fail when a case never came up, so that a quiet run cannot pass
    function void finish();
      if (lists_full == 0) fail("no full list");
      if (lists_partial == 0) fail("no partly filled list");
      if (lists_empty == 0) fail("no empty list");
      if (lists_with_ties == 0) fail("no list with equal ET");
      if (lists_eta_ties == 0) fail("no list with equal ET in two strips");
      if (lists_phi_ties == 0) fail("no list with equal ET in one strip");
      if (centres_mixed == 0) fail("no centre with candidates of two strips");
      if (centres_eta_ties == 0) fail("no centre with equal ET in two strips");
      if (lists_dropped == 0) fail("no list dropped by a reset");
      if (events_cut == 0) fail("no event cut by a reset");
      if (watch_listed == 0) fail("watched candidate never listed");
      if (watch_left_out == 0) fail("watched candidate never left out");
      if (pending.size() != 0) fail("lists still pending at the end");
      $display("%s: %0d lists (%0d full, %0d partial, %0d empty, %0d with ties)", name,
               lists_checked, lists_full, lists_partial, lists_empty, lists_with_ties);
      $display("%s: %0d lists with equal ET in two strips, %0d in one strip", name, lists_eta_ties,
               lists_phi_ties);
      $display("%s: %0d centres of mixed strips, %0d of them with equal ET in two strips", name,
               centres_mixed, centres_eta_ties);
      $display("%s: %0d lists dropped and %0d events cut by resets", name, lists_dropped,
               events_cut);
      $display("%s: watched candidate listed %0d times and left out %0d times, %0d errors", name,
               watch_listed, watch_left_out, errors);
    endfunction
  endclass

endpackage
