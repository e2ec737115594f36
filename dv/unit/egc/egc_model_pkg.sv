// e/gamma and tau clusterer reference model

package egc_model_pkg;
  import tcj_pkg::*;
  import tb_xorshift_pkg::*;

  typedef struct {
    int tag;
    int bank;
    int et[N_ETA][N_PHI];
    bit sat[N_ETA][N_PHI];
    bit em[N_ETA][N_PHI];
    int hoe[N_ETA][N_PHI];
    int plateau[N_ETA][N_PHI];
    int plateaus;
  } event_t;

  // One plateau's seed objects, the centre that emits them, and what the
  // plateau looked like
  typedef struct {
    int centre;
    int peaks;
    int rows;
    bit split;
    bit wraps;
    bit ring;
    slot_t eg;
    slot_t tau;
  } cand_t;

  // Methods stay out of line in the generated model
  class egc_ref;
    static function int value(input event_t ev, input int e, input int p);
      if (e < 0 || e >= N_ETA) return 0;
      return ev.et[e][(p%N_PHI+N_PHI)%N_PHI];
    endfunction

    static function bit saturated(input event_t ev, input int e, input int p);
      if (e < 0 || e >= N_ETA) return 0;
      return ev.sat[e][(p%N_PHI+N_PHI)%N_PHI];
    endfunction

    static function int wrap(input int p);
      return (p % N_PHI + N_PHI) % N_PHI;
    endfunction

    // A peak is at least 1 and the seed threshold, and no tower of its 3 x 3
    // window is above it
    static function bit is_peak(input event_t ev, input thr_t thr, input int ce, input int cp);
      int v;
      v = value(ev, ce, cp);
      if (v < 1 || v < int'(thr.eg_seed_thr)) return 0;
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++) begin
          if (value(ev, ce + de, cp + dp) > v) return 0;
        end
      end
      return 1;
    endfunction

    // Cluster membership over rows -2..2 and offsets -3..3
    static function void cluster(input event_t ev, input int ce, input int cp, input int thr,
                                 input bit grow_all_rows, output bit member[5][7]);
      for (int r = 0; r < 5; r++) for (int d = 0; d < 7; d++) member[r][d] = 0;
      member[2][3] = 1;
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++) begin
          if (!(de == 0 && dp == 0)) member[de+2][dp+3] = value(ev, ce + de, cp + dp) >= thr;
        end
      end
      for (int de = -1; de <= 1; de++) begin
        if (de != 0 && !grow_all_rows) continue;
        for (int side = -1; side <= 1; side += 2) begin
          if (member[de+2][3+side] && value(ev, ce + de, cp + 2 * side) >= thr) begin
            member[de+2][3+2*side] = 1;
          end
        end
      end
    endfunction

    static function slot_t make_object(input event_t ev, input int ce, input int cp, input int thr,
                                       input bit tau, input int base, input int slope);
      slot_t s;
      bit member[5][7];
      int energy;
      int window;
      int reach;
      bit sat;
      cluster(ev, ce, cp, thr, tau, member);
      energy = 0;
      window = 0;
      sat = 0;
      reach = tau ? 3 : 2;
      for (int de = -2; de <= 2; de++) begin
        for (int dp = -reach; dp <= reach; dp++) begin
          window += value(ev, ce + de, cp + dp);
          if (member[de+2][dp+3]) begin
            energy += value(ev, ce + de, cp + dp);
            if (saturated(ev, ce + de, cp + dp)) sat = 1;
          end
        end
      end
      s = '0;
      s.valid = 1;
      s.obj.et = sat ? 16'hFFFF : 16'((energy + 8) >> 4 > 65535 ? 65535 : (energy + 8) >> 4);
      s.obj.eta = OBJ_ETA_W'(ce);
      s.obj.phi = OBJ_PHI_W'(cp);
      s.obj.quality[0] = (window - energy) <= base + ((energy * slope) >> 8);
      s.obj.quality[1] = tau ? 1'b0 : ev.em[ce][cp];
      s.obj.quality[2] = sat;
      return s;
    endfunction

    // Count the pieces of one strip of a plateau, linked through phi neighbours
    static function int pieces(input bit member[N_PHI]);
      int count;
      count = 0;
      for (int p = 0; p < N_PHI; p++) if (member[p] && !member[wrap(p-1)]) count++;
      if (count == 0 && member[0]) count = 1;
      return count;
    endfunction

    // Find every plateau of linked peaks and its seed, the peak of lowest index.
    // Towers are visited in index order, so the first peak of a plateau is its seed.
    static function void plateaus(input event_t ev, input thr_t thr, output cand_t found[$]);
      bit peak[N_ETA][N_PHI];
      bit seen[N_ETA][N_PHI];
      bit first_row[N_PHI];
      int row_peaks[N_ETA];
      int pending[$];
      cand_t cand;
      int e;
      int p;
      int last;
      found.delete();
      for (int ce = 0; ce < N_ETA; ce++) begin
        for (int cp = 0; cp < N_PHI; cp++) begin
          peak[ce][cp] = is_peak(ev, thr, ce, cp);
          seen[ce][cp] = 0;
        end
      end
      for (int se = 0; se < N_ETA; se++) begin
        for (int sp = 0; sp < N_PHI; sp++) begin
          if (!peak[se][sp] || seen[se][sp]) continue;
          cand = '{default: 0};
          for (int k = 0; k < N_PHI; k++) first_row[k] = 0;
          for (int k = 0; k < N_ETA; k++) row_peaks[k] = 0;
          last = se;
          seen[se][sp] = 1;
          pending.push_back(se * N_PHI + sp);
          while (pending.size() != 0) begin
            e = pending[$] / N_PHI;
            p = pending[$] % N_PHI;
            void'(pending.pop_back());
            cand.peaks++;
            row_peaks[e]++;
            if (e > last) last = e;
            if (e == se) first_row[p] = 1;
            for (int de = -1; de <= 1; de++) begin
              for (int dp = -1; dp <= 1; dp++) begin
                if (e + de < 0 || e + de >= N_ETA) continue;
                if (!peak[e+de][wrap(p+dp)]) continue;
                if ((p == N_PHI - 1 && dp == 1) || (p == 0 && dp == -1)) cand.wraps = 1;
                if (seen[e+de][wrap(p+dp)]) continue;
                seen[e+de][wrap(p+dp)] = 1;
                pending.push_back((e + de) * N_PHI + wrap(p + dp));
              end
            end
          end

          // Emit at the strip after the last peak, or at the event's last strip
          cand.centre = (last == N_ETA - 1) ? last : last + 1;
          cand.rows   = last - se + 1;
          cand.split  = pieces(first_row) > 1;
          for (int k = 0; k < N_ETA; k++) if (row_peaks[k] == N_PHI) cand.ring = 1;
          cand.tau = make_object(ev, se, sp, int'(thr.tau_clus_thr), 1, int'(thr.tau_iso_base),
                                 int'(thr.tau_iso_slope));
          cand.eg = '0;
          if (ev.hoe[se][sp] <= int'(thr.eg_hoe_max) && (ev.em[se][sp] || !thr.eg_shape_en)) begin
            cand.eg = make_object(ev, se, sp, int'(thr.eg_clus_thr), 0, int'(thr.eg_iso_base),
                                  int'(thr.eg_iso_slope));
          end
          found.push_back(cand);
        end
      end
    endfunction
  endclass

  // Stimulus generator, methods out of line
  class egc_gen extends tb_xorshift;
    function new();
      super.new(32'h2468_ace1);
    endfunction

    function int below(input int limit);
      return int'(rnd() % limit);
    endfunction

    function void clear_event(ref event_t ev);
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          ev.et[e][p] = 0;
          ev.sat[e][p] = 0;
          ev.em[e][p] = below(2) == 0;
          ev.hoe[e][p] = below(8);
          ev.plateau[e][p] = 0;
        end
      end
      ev.plateaus = 0;
    endfunction

    function void put(ref event_t ev, input int e, input int p, input int value);
      if (e < 0 || e >= N_ETA) return;
      ev.et[e][(p+N_PHI)%N_PHI] = value;
    endfunction

    // Pile-up, electron-like and tau-like showers, a saturated tower
    function void fill_random(ref event_t ev);
      int e0;
      int p0;
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          if (below(100) < 40) ev.et[e][p] = below(300);
        end
      end
      repeat (2 + below(
          4
      )) begin
        e0 = below(N_ETA);
        p0 = below(N_PHI);
        put(ev, e0, p0, 2000 + below(20000));
        put(ev, e0, p0 + 1, below(4000));
        put(ev, e0 + 1, p0, below(1500));
        put(ev, e0, p0 + 2, below(600));
        ev.em[e0][p0]  = 1;
        ev.hoe[e0][p0] = below(4);
      end
      repeat (1 + below(
          3
      )) begin
        e0 = below(N_ETA);
        p0 = below(N_PHI);
        for (int de = -1; de <= 1; de++) begin
          for (int dp = -2; dp <= 2; dp++) put(ev, e0 + de, p0 + dp, below(3000));
        end
        put(ev, e0, p0, 5000 + below(10000));
      end
      if (below(3) == 0) begin
        e0 = below(N_ETA);
        p0 = below(N_PHI);
        put(ev, e0, p0, 32000 + below(700));
        ev.sat[e0][p0] = 1;
      end
    endfunction

    // Equal towers in shapes that test the plateau rule, each shape with its own
    // value. Shapes may overlap, which the reference follows like any other event.
    function void fill_plateau(ref event_t ev);
      int e0;
      int p0;
      int value;
      int arm;

      // Open U, two pieces in its first strip joined one strip later
      repeat (2) begin
        value = 1600 + below(3000);
        e0 = below(N_ETA - 1);
        p0 = below(N_PHI);
        put(ev, e0, p0, value);
        put(ev, e0, p0 + 2, value);
        for (int dp = 0; dp <= 2; dp++) put(ev, e0 + 1, p0 + dp, value);
      end

      // Equal towers across phi zero, in one strip and on a diagonal
      value = 1600 + below(3000);
      e0 = below(N_ETA);
      put(ev, e0, N_PHI - 1, value);
      put(ev, e0, 0, value);
      value = 1600 + below(3000);
      e0 = below(N_ETA - 1);
      put(ev, e0, N_PHI - 1, value);
      put(ev, e0 + 1, 0, value);

      // V of two diagonals that meet, the right arm one strip ahead, so the
      // merged plateau keeps the right arm's seed
      value = 1600 + below(3000);
      arm = 2 + below(4);
      e0 = below(N_ETA - arm - 1);
      p0 = below(N_PHI);
      for (int k = 0; k <= arm; k++) begin
        put(ev, e0 + k, p0 + 2 * arm - k, value);
        if (k > 0) put(ev, e0 + k, p0 + k, value);
      end

      // Staircase from the first strip to the last
      value = 1600 + below(3000);
      p0 = below(N_PHI);
      if (below(2) == 0) begin
        for (int e = 0; e < N_ETA; e++) put(ev, e, p0 + e, value);
      end

      // Plateaus in the first strip and in the last two strips
      value = 1600 + below(3000);
      p0 = below(N_PHI);
      put(ev, 0, p0, value);
      put(ev, 0, p0 + 1, value);
      put(ev, 1, p0 + 1, value);
      value = 1600 + below(3000);
      p0 = below(N_PHI);
      put(ev, N_ETA - 1, p0, value);
      put(ev, N_ETA - 1, p0 + 1, value);
      value = 1600 + below(3000);
      p0 = below(N_PHI);
      put(ev, N_ETA - 2, p0, value);
      put(ev, N_ETA - 1, p0 + 1, value);

      // Equal towers beside a higher one, which only the far tower survives
      value = 1600 + below(3000);
      e0 = below(N_ETA);
      p0 = below(N_PHI);
      put(ev, e0, p0, value + 1);
      put(ev, e0, p0 + 1, value);
      put(ev, e0, p0 + 2, value);

      // Whole strips of equal towers, one alone and one pair, placed last and
      // above every other shape, so that each ring stays whole
      if (below(2) == 0) begin
        value = 4700 + below(300);
        e0 = below(N_ETA - 1);
        for (int p = 0; p < N_PHI; p++) begin
          ev.et[e0][p]   = value;
          ev.et[e0+1][p] = value;
        end
      end
      value = 4700 + below(300);
      e0 = below(N_ETA);
      for (int p = 0; p < N_PHI; p++) ev.et[e0][p] = value;

      // Every second tower a peak, the most plateaus one strip can close, above
      // everything else
      value = 5200 + below(300);
      e0 = (below(2) == 0) ? N_ETA - 1 : below(N_ETA);
      for (int p = 0; p < N_PHI; p++) ev.et[e0][p] = (p % 2 == 0) ? value : value - 1;
    endfunction

    // Few distinct values at the seed threshold, so that equal peaks form
    // plateaus of random shape that split, merge and wrap
    function void fill_noisy(ref event_t ev, input thr_t thr);
      int base;
      base = int'(thr.eg_seed_thr) > 1 ? int'(thr.eg_seed_thr) : 1;
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          if (below(100) < 75) ev.et[e][p] = base + below(2);
          else ev.et[e][p] = below(base);
        end
      end
    endfunction

    // Place plateaus that fit in one window, as random subsets of 2 x 2 boxes over a
    // lower background, each with its own value. The boxes are two towers apart, so no
    // plateau tower sees another plateau. Towers carry their plateau's number, from 1.
    function void fill_compact(ref event_t ev);
      int eta_offset;
      int phi_offset;
      int value;
      int count;
      bit full;
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          if (below(100) < 40) ev.et[e][p] = below(300);
        end
      end
      eta_offset = below(4) - 1;
      phi_offset = below(N_PHI);
      for (int e0 = eta_offset; e0 < N_ETA; e0 += 4) begin
        for (int b = 0; b < N_PHI; b += 4) begin
          if (below(3) == 0) continue;
          value = 1600 + 16 * (ev.plateaus + 1) + below(16);
          full  = below(4) == 0;
          count = 0;
          ev.plateaus++;
          for (int e = e0; e <= e0 + 1; e++) begin
            for (int d = 0; d <= 1; d++) begin
              if (e < 0 || e >= N_ETA || !(full || below(2) == 0)) continue;
              ev.et[e][(phi_offset+b+d)%N_PHI] = value;
              ev.plateau[e][(phi_offset+b+d)%N_PHI] = ev.plateaus;
              count++;
            end
          end
          if (count == 0) begin
            if (e0 < 0) begin
              ev.et[0][(phi_offset+b)%N_PHI] = value;
              ev.plateau[0][(phi_offset+b)%N_PHI] = ev.plateaus;
            end else begin
              ev.et[e0][(phi_offset+b)%N_PHI] = value;
              ev.plateau[e0][(phi_offset+b)%N_PHI] = ev.plateaus;
            end
          end
        end
      end
    endfunction

    // A lone cluster with one annulus tower at the isolation threshold or one above
    function void fill_isolation(ref event_t ev, input thr_t thr);
      int e0;
      int p0;
      int energy;
      int limit;
      bit tau;
      e0 = 2 + below(N_ETA - 4);
      p0 = below(N_PHI);
      tau = below(2) == 0;
      energy = 600 + below(20000);
      put(ev, e0, p0, energy);
      ev.em[e0][p0]  = 1;
      ev.hoe[e0][p0] = 0;
      if (tau) limit = int'(thr.tau_iso_base) + ((energy * int'(thr.tau_iso_slope)) >> 8);
      else limit = int'(thr.eg_iso_base) + ((energy * int'(thr.eg_iso_slope)) >> 8);
      put(ev, e0 + 2, p0 + (tau ? 3 : 2), limit + below(2));
    endfunction

    function void fill(input string kind, input thr_t thr, ref event_t ev);
      clear_event(ev);
      case (kind)
        "random": fill_random(ev);
        "plateau": fill_plateau(ev);
        "noisy": fill_noisy(ev, thr);
        "compact": fill_compact(ev);
        "isolation": fill_isolation(ev, thr);
        "saturated": begin
          for (int e = 0; e < N_ETA; e++) begin
            for (int p = 0; p < N_PHI; p++) begin
              ev.et[e][p]  = 32767;
              ev.sat[e][p] = 1;
            end
          end
        end
        default: ;
      endcase
    endfunction

    function cal_tower_t [N_PHI-1:0] towers(input event_t ev, input int c);
      for (int p = 0; p < N_PHI; p++) begin
        towers[p] = '{
            sat: ev.sat[c][p],
            em: ev.em[c][p],
            hoe: HOE_W'(ev.hoe[c][p]),
            et: CET_W'(ev.et[c][p])
        };
      end
    endfunction
  endclass

endpackage
