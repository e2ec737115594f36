// Energy sums reference model

package sum_model_pkg;
  import tcj_pkg::*;
  import tb_xorshift_pkg::*;

  localparam int CordicIter = 11;
  localparam longint FieldMax = 64'(24'hFFFFFF);

  // One event as the unit sees it
  typedef struct {
    int tag;
    int bank;
    logic [CET_W-1:0] et[N_ETA][N_PHI];
    bit sat[N_ETA][N_PHI];
    bit jet_valid[N_ETA][N_JET_SLOTS];
    logic [OBJ_ET_W-1:0] jet_et[N_ETA][N_JET_SLOTS];
    int jet_phi[N_ETA][N_JET_SLOTS];
    int jet_eta[N_ETA][N_JET_SLOTS];
    bit jet_sat[N_ETA][N_JET_SLOTS];
  } event_t;

  typedef struct {
    int tag;
    longint et_total;
    bit et_sat;
    longint met;
    int met_phi;
    longint ht;
    bit ht_sat;
    longint mht;
    int mht_phi;
  } result_t;

  // Methods stay out of line in the generated model
  class sum_ref;
    // Round half away from zero
    static function longint round_away(input real value);
      if (value >= 0.0) return longint'($floor(value + 0.5));
      return -longint'($floor(-value + 0.5));
    endfunction

    static function real cordic_gain();
      real gain;
      gain = 1.0;
      for (int i = 0; i < CordicIter; i++) gain = gain * $sqrt(1.0 + $pow(2.0, -2.0 * i));
      return gain;
    endfunction

    static function longint cos_t(input int p);
      real angle;
      angle = (p + 0.5) * 2.0 * 3.14159265358979323846 / N_PHI;
      return round_away(32768.0 * $cos(angle) / cordic_gain());
    endfunction

    static function longint sin_t(input int p);
      real angle;
      angle = (p + 0.5) * 2.0 * 3.14159265358979323846 / N_PHI;
      return round_away(32768.0 * $sin(angle) / cordic_gain());
    endfunction

    static function longint atan_t(input int i);
      return round_away($atan($pow(2.0, -1.0 * i)) * 65536.0 / (2.0 * 3.14159265358979323846));
    endfunction

    // Vectoring CORDIC, step by step
    static function void cordic(input longint x_in, input longint y_in, output longint magnitude,
                                output int angle);
      longint ax, ay, largest, x, y, z, x_next, y_next, theta;
      int bits, shift;
      ax = (x_in < 0) ? -x_in : x_in;
      ay = (y_in < 0) ? -y_in : y_in;
      if (ax == 0 && ay == 0) begin
        magnitude = 0;
        angle = 0;
        return;
      end
      largest = (ax > ay) ? ax : ay;
      bits = 0;
      while ((largest >> bits) != 0) bits++;
      shift = (bits > 13) ? bits - 13 : 0;
      x = ax >> shift;
      y = ay >> shift;
      z = 0;
      for (int i = 0; i < CordicIter; i++) begin
        if (y >= 0) begin
          x_next = x + (y >>> i);
          y_next = y - (x >>> i);
          z = z + atan_t(i);
        end else begin
          x_next = x - (y >>> i);
          y_next = y + (x >>> i);
          z = z - atan_t(i);
        end
        x = x_next;
        y = y_next;
      end
      magnitude = x << shift;
      if (x_in >= 0 && y_in >= 0) theta = z;
      else if (x_in < 0 && y_in >= 0) theta = 32768 - z;
      else if (x_in < 0) theta = 32768 + z;
      else theta = 65536 - z;
      angle = int'(((theta + 32) >>> 6) & 1023);
    endfunction

    static function longint scaled(input longint magnitude, input int shift);
      longint value;
      value = (magnitude + (longint'(1) << (shift - 1))) >> shift;
      return (value > 65535) ? 65535 : value;
    endfunction

    static function result_t expect_sums(input event_t ev, input int ht_thr);
      result_t r;
      longint total, x, y, ht, hx, hy, magnitude;
      bit sat, ht_sat;
      total = 0;
      x = 0;
      y = 0;
      sat = 0;
      ht = 0;
      hx = 0;
      hy = 0;
      ht_sat = 0;
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          total += longint'(ev.et[e][p]);
          x -= longint'(ev.et[e][p]) * cos_t(p);
          y -= longint'(ev.et[e][p]) * sin_t(p);
          if (ev.sat[e][p]) sat = 1;
        end
        for (int s = 0; s < N_JET_SLOTS; s++) begin
          if (ev.jet_valid[e][s] && int'(ev.jet_et[e][s]) >= ht_thr) begin
            ht += longint'(ev.jet_et[e][s]);
            hx -= longint'(ev.jet_et[e][s]) * cos_t(ev.jet_phi[e][s]);
            hy -= longint'(ev.jet_et[e][s]) * sin_t(ev.jet_phi[e][s]);
            if (ev.jet_sat[e][s]) ht_sat = 1;
          end
        end
      end
      r.tag = ev.tag;
      r.et_sat = sat || total > FieldMax;
      r.et_total = (total > FieldMax) ? FieldMax : total;
      cordic(x, y, magnitude, r.met_phi);
      r.met = scaled(magnitude, 19);
      r.ht_sat = ht_sat || ht > FieldMax;
      r.ht = (ht > FieldMax) ? FieldMax : ht;
      cordic(hx, hy, magnitude, r.mht_phi);
      r.mht = scaled(magnitude, 15);
      return r;
    endfunction


  endclass

  // Stimulus generator, methods out of line
  class sum_gen extends tb_xorshift;
    function new();
      super.new(32'h1234_5678);
    endfunction

    function int unsigned below(input int unsigned limit);
      return rnd() % limit;
    endfunction

    function void clear_event(ref event_t ev);
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          ev.et[e][p]  = '0;
          ev.sat[e][p] = 1'b0;
        end
        for (int s = 0; s < N_JET_SLOTS; s++) begin
          ev.jet_valid[e][s] = 1'b0;
          ev.jet_et[e][s] = '0;
          ev.jet_phi[e][s] = 0;
          ev.jet_eta[e][s] = 0;
          ev.jet_sat[e][s] = 1'b0;
        end
      end
    endfunction

    // Put a jet of the given phi on slot s of centre e, with any eta up to e
    function void add_jet_at(ref event_t ev, input int e, input int s, input int et, input bit sat,
                             input int phi);
      ev.jet_valid[e][s] = 1'b1;
      ev.jet_et[e][s] = sat ? 16'hFFFF : OBJ_ET_W'(et);
      ev.jet_phi[e][s] = phi;
      ev.jet_eta[e][s] = int'(below(2)) == 0 ? e : int'(below(e + 1));
      ev.jet_sat[e][s] = sat;
    endfunction

    function void add_jet(ref event_t ev, input int e, input int s, input int et, input bit sat);
      add_jet_at(ev, e, s, et, sat, int'(below(N_PHI)));
    endfunction

    // Pile-up, showers, taus and jets
    function void fill_random(ref event_t ev);
      int e0, p0;
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          if (below(100) < 35) ev.et[e][p] = CET_W'(below(400));
        end
      end
      for (int n = 0; n < 1 + int'(below(4)); n++) begin
        e0 = int'(below(N_ETA));
        p0 = int'(below(N_PHI));
        for (int de = -1; de <= 1; de++) begin
          for (int dp = -2; dp <= 2; dp++) begin
            if (e0 + de >= 0 && e0 + de < N_ETA) begin
              ev.et[e0+de][(p0+dp+N_PHI)%N_PHI] =
                  CET_W'(below((de == 0 && dp == 0) ? 30000 : 6000));
            end
          end
        end
      end
      if (below(4) == 0) begin
        e0 = int'(below(N_ETA));
        p0 = int'(below(N_PHI));
        ev.et[e0][p0] = CET_W'(32000 + below(736));
        ev.sat[e0][p0] = 1'b1;
      end
      for (int e = 0; e < N_ETA; e++) begin
        for (int s = 0; s < N_JET_SLOTS; s++) begin
          if (below(100) < 12) begin
            add_jet(ev, e, s, (below(3) == 0) ? int'(below(65535)) : int'(below(3000)), below(60
                    ) == 0);
          end
        end
      end
    endfunction

    function void fill_saturated(ref event_t ev);
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI; p++) begin
          ev.et[e][p]  = CET_W'(32000 + below(736));
          ev.sat[e][p] = 1'b1;
        end
        for (int s = 0; s < N_JET_SLOTS; s++) add_jet(ev, e, s, 0, 1'b1);
      end
    endfunction

    // Every tower of one phi half at full scale drives MET into saturation,
    // and jets of the same half on random slots drive MHT there
    function void fill_half(ref event_t ev);
      int offset;
      offset = int'(below(N_PHI));
      for (int e = 0; e < N_ETA; e++) begin
        for (int p = 0; p < N_PHI / 2; p++) ev.et[e][(p+offset)%N_PHI] = CET_W'(32767 - below(3));
        for (int n = 0; n < N_JET_SLOTS / 2; n++) begin
          add_jet_at(ev, e, int'(below(N_JET_SLOTS)), 65534 - int'(below(3)), 1'b0,
                     (offset + int'(below(N_PHI / 2))) % N_PHI);
        end
      end
    endfunction

    // Every slot of every centre, with phis that step by one from slot to
    // slot and from centre to centre. Events with offsets 0, N_ETA, 2 N_ETA
    // and so on put every phi on every slot.
    function void fill_sweep(ref event_t ev, input int offset);
      for (int e = 0; e < N_ETA; e++) begin
        for (int s = 0; s < N_JET_SLOTS; s++) begin
          add_jet_at(ev, e, s, 2500 + int'(below(20000)), 1'b0, (s + e + offset) % N_PHI);
        end
      end
    endfunction

    // Jets of one phi on random slots, so that MHT points at that phi
    function void fill_one_phi(ref event_t ev);
      int phi;
      phi = int'(below(N_PHI));
      for (int e = 0; e < N_ETA; e++) begin
        for (int s = 0; s < N_JET_SLOTS; s++) begin
          if (below(4) == 0) add_jet_at(ev, e, s, 2500 + int'(below(40000)), 1'b0, phi);
        end
      end
    endfunction

    // One tower and one jet, or mirrored pairs that cancel x or y exactly
    function void fill_sparse(ref event_t ev);
      int e0, p0, value, choice;
      e0 = int'(below(N_ETA));
      p0 = int'(below(N_PHI));
      value = 1 + int'(below(32767));
      choice = int'(below(3));
      ev.et[e0][p0] = CET_W'(value);
      if (choice == 1) ev.et[(e0+1)%N_ETA][N_PHI/2-1-p0+((p0<N_PHI/2)?0 : N_PHI)] = CET_W'(value);
      if (choice == 2) ev.et[(e0+1)%N_ETA][N_PHI-1-p0] = CET_W'(value);
      add_jet(ev, int'(below(N_ETA)), int'(below(N_JET_SLOTS)), 1 + int'(below(65534)), 1'b0);
    endfunction

    // Large jets in the last centres only
    function void fill_late_jets(ref event_t ev);
      for (int p = 0; p < N_PHI; p++) ev.et[N_ETA-1][p] = CET_W'(below(2000));
      for (int s = 0; s < N_JET_SLOTS; s += 2) begin
        add_jet(ev, N_ETA - 1, s, 40000 + int'(below(25000)), 1'b0);
        add_jet(ev, N_ETA - 2, s + 1, 30000 + int'(below(25000)), 1'b0);
      end
    endfunction

    function void fill_early_jets(ref event_t ev);
      for (int p = 0; p < N_PHI; p++) ev.et[0][p] = CET_W'(below(3000));
      for (int s = 1; s < N_JET_SLOTS; s += 2) add_jet(ev, 0, s, 1000 + int'(below(5000)), 1'b0);
    endfunction


    function void fill(input string kind, ref event_t ev);
      clear_event(ev);
      if (kind.substr(0, 4) == "sweep") begin
        fill_sweep(ev, kind.substr(5, kind.len() - 1).atoi());
        return;
      end
      case (kind)
        "random": fill_random(ev);
        "saturated": fill_saturated(ev);
        "half": fill_half(ev);
        "sparse": fill_sparse(ev);
        "late_jets": fill_late_jets(ev);
        "early_jets": fill_early_jets(ev);
        "one_phi": fill_one_phi(ev);
        default: ;
      endcase
    endfunction

    function cal_tower_t [N_PHI-1:0] towers(input event_t ev, input int c);
      for (int p = 0; p < N_PHI; p++) begin
        towers[p] = '{
            sat: ev.sat[c][p],
            em: 1'(below(2)),
            hoe: HOE_W'(below(8)),
            et: ev.et[c][p]
        };
      end
    endfunction

    // Empty slots carry random fields, which the unit must ignore
    function slot_t [N_JET_SLOTS-1:0] slots(input event_t ev, input int c);
      for (int s = 0; s < N_JET_SLOTS; s++) begin
        slots[s].valid = ev.jet_valid[c][s];
        if (ev.jet_valid[c][s]) begin
          slots[s].obj.et = ev.jet_et[c][s];
          slots[s].obj.eta = OBJ_ETA_W'(ev.jet_eta[c][s]);
          slots[s].obj.phi = OBJ_PHI_W'(ev.jet_phi[c][s]);
          slots[s].obj.quality = {2'b00, ev.jet_sat[c][s]};
        end else begin
          slots[s].obj = obj_t'(rnd());
        end
      end
    endfunction
  endclass

endpackage
