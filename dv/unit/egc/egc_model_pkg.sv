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

  typedef slot_t eg_slots_t[N_EG_SLOTS];
  typedef slot_t tau_slots_t[N_TAU_SLOTS];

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

    // The centre beats a tower that is lower, or equal and following it
    static function bit beats(input int v, input int u, input int de, input int dp);
      return v > u || (v == u && (de > 0 || (de == 0 && dp > 0)));
    endfunction

    // Every tower of value v has another of value v at offset -1
    static function bit ring_closed(input event_t ev, input int e, input int v);
      for (int p = 0; p < N_PHI; p++) begin
        if (value(ev, e, p) == v && value(ev, e, p - 1) != v) return 0;
      end
      return 1;
    endfunction

    static function int lowest_phi(input event_t ev, input int e, input int v);
      for (int p = 0; p < N_PHI; p++) if (value(ev, e, p) == v) return p;
      return -1;
    endfunction

    static function bit is_seed(input event_t ev, input thr_t thr, input int ce, input int cp);
      int v;
      int u;
      bit closure;
      v = value(ev, ce, cp);
      if (v < 1 || v < int'(thr.eg_seed_thr)) return 0;
      closure = ring_closed(ev, ce, v) && lowest_phi(ev, ce, v) == cp;
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++) begin
          if (de == 0 && dp == 0) continue;
          u = value(ev, ce + de, cp + dp);
          if (beats(v, u, de, dp)) continue;
          if (closure && de == 0 && dp < 0 && u == v) continue;
          return 0;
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

    // Slots of one centre
    static function void centre(input event_t ev, input thr_t thr, input int ce,
                                output eg_slots_t eg, output tau_slots_t tau);
      for (int j = 0; j < N_EG_SLOTS; j++) begin
        eg[j]  = '0;
        tau[j] = '0;
      end
      for (int cp = 0; cp < N_PHI; cp++) begin
        if (!is_seed(ev, thr, ce, cp)) continue;
        if (tau[cp/2].valid) $fatal(1, "model: two seeds in slot %0d", cp / 2);
        tau[cp/2] = make_object(ev, ce, cp, int'(thr.tau_clus_thr), 1, int'(thr.tau_iso_base),
                                int'(thr.tau_iso_slope));
        if (ev.hoe[ce][cp] <= int'(thr.eg_hoe_max) && (ev.em[ce][cp] || !thr.eg_shape_en)) begin
          eg[cp/2] = make_object(ev, ce, cp, int'(thr.eg_clus_thr), 0, int'(thr.eg_iso_base),
                                 int'(thr.eg_iso_slope));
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

    // Equal towers across phi zero, whole equal strips and equal neighbours in eta
    function void fill_plateau(ref event_t ev);
      int e0;
      int value;
      value = 500 + below(3000);
      e0 = below(N_ETA);
      put(ev, e0, N_PHI - 2, value);
      put(ev, e0, N_PHI - 1, value);
      put(ev, e0, 0, value);
      e0 = below(N_ETA);
      for (int p = 0; p < N_PHI; p++) ev.et[e0][p] = value;
      e0 = below(N_ETA);
      put(ev, e0, 5, value + 7);
      put(ev, e0 + 1, 5, value + 7);
      put(ev, e0 + 1, 6, value + 7);
      e0 = below(N_ETA);
      for (int p = 0; p < N_PHI; p++) ev.et[e0][p] = (p % 3 == 0) ? value : value - 1;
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
