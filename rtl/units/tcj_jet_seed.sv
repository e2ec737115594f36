// Jet seed test

module tcj_jet_seed
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_PHI-1:0][CET_W-1:0] et,
    input logic [N_PHI-1:0] sat,
    input logic [N_BANKS-1:0][15:0] seed_thr,
    // verilator lint_off UNUSEDSIGNAL
    // Only some ages of the strip record are read here
    input strip_ctl_t [CTL_DEPTH-1:0] ctl_next,
    // verilator lint_on UNUSEDSIGNAL
    output logic [N_PHI-1:0] seed,
    output logic [N_PHI-1:0] window_sat
);

  localparam int Span = 2 * HALF + 1;
  localparam int Copies = (N_PHI + SEED_COPY_COLS - 1) / SEED_COPY_COLS;

  typedef logic [CET_W-1:0] et_t;

  function automatic et_t max2(input et_t a, input et_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic owned(input strip_ctl_t record, input logic sel);
    // verilator lint_off UNUSEDSIGNAL
    // Ownership reads the valid and select fields only
    strip_ctl_t copy;
    // verilator lint_on UNUSEDSIGNAL
    copy = record;
    return copy.valid && (copy.sel == sel);
  endfunction

  // Decode the selects a cycle ahead
  // The threshold, the centre valid and the strip ownership are registered in one copy
  // per SEED_COPY_COLS columns to bound their fanout.
  typedef struct packed {
    logic [15:0] thr;
    logic centre_valid;
    logic [Span-1:0] strip_owned;
  } select_t;

  select_t next_select;
  select_t [Copies-1:0] select;

  always_comb begin
    next_select.thr = seed_thr[ctl_next[2].bank];
    next_select.centre_valid = ctl_next[3+HALF].valid;
    for (int j = 0; j < Span; j++) begin
      next_select.strip_owned[j] = owned(ctl_next[3+j], ctl_next[3+HALF].sel);
    end
  end

  tcj_copies #(
      .WIDTH ($bits(select_t)),
      .COPIES(Copies)
  ) u_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_select),
      .q  (select)
  );

  // Compare pairs and equal neighbours
  // A closed ring always has its lowest tower below phi h, so only those towers are compared
  // with the whole strip.
  et_t [N_PHI-1:0] max_2;
  et_t [N_PHI-1:0] et_0;
  logic [N_PHI-1:0] sat_0;
  logic [N_PHI-1:0] has_left;
  logic [HALF-1:0][N_PHI-1:0] same_as;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      logic left_tie;
      left_tie = 1'b0;
      for (int d = 1; d <= HALF; d++) left_tie |= (et[p] == et[wrap(p-d)]);
      max_2[p]    <= max2(et[p], et[wrap(p+1)]);
      has_left[p] <= left_tie;
      for (int i = 0; i < HALF; i++) same_as[i][p] <= (et[p] == et[i]);
    end
    et_0  <= et;
    sat_0 <= sat;
  end

  // Test the ring closure
  et_t  [N_PHI-1:0] max_4;
  et_t  [N_PHI-1:0] max_2_q;
  et_t  [N_PHI-1:0] et_1;
  logic [N_PHI-1:0] closure_1;
  logic [N_PHI-1:0] ring_sat_1;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      logic any_sat;
      any_sat = 1'b0;
      for (int d = -HALF; d <= HALF; d++) any_sat |= sat_0[wrap(p+d)];
      max_4[p] <= max2(max_2[p], max_2[wrap(p+2)]);
      ring_sat_1[p] <= any_sat;
    end
    closure_1 <= '0;
    for (int i = 0; i < HALF; i++) begin
      closure_1[i] <= &(~same_as[i] | has_left) && !(|(same_as[i] & N_PHI'((1 << i) - 1)));
    end
    max_2_q <= max_2;
    et_1 <= et_0;
  end

  // Take the side maxima
  // The left and right sides of every centre are runs of h towers, so one array of
  // run maxima serves both, shifted.
  et_t  [N_PHI-1:0] run_max;
  et_t  [N_PHI-1:0] left_max;
  et_t  [N_PHI-1:0] right_max;
  et_t  [N_PHI-1:0] max_8;
  et_t  [N_PHI-1:0] window_7;
  et_t  [N_PHI-1:0] et_2;
  logic [N_PHI-1:0] closure_2;
  logic [N_PHI-1:0] ring_sat_2;

  function automatic et_t side_max(input int start);
    case (HALF)
      3: return max2(max_2_q[wrap(start)], max_2_q[wrap(start+1)]);
      4: return max_4[wrap(start)];
      default: return max2(max_4[wrap(start)], max_4[wrap(start+1)]);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      run_max[p]  <= side_max(p);
      max_8[p]    <= max2(max_4[p], max_4[wrap(p+4)]);
      window_7[p] <= max2(max_4[wrap(p-3)], max_4[p]);
    end
    et_2 <= et_1;
    closure_2 <= closure_1;
    ring_sat_2 <= ring_sat_1;
  end

  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      left_max[p]  = run_max[wrap(p-HALF)];
      right_max[p] = run_max[wrap(p+1)];
    end
  end

  // Test within the strip
  et_t  [N_PHI-1:0] full_max;
  logic [N_PHI-1:0] own_ok;
  et_t  [N_PHI-1:0] et_3;
  logic [N_PHI-1:0] ring_sat_3;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      case (WIN)
        7: full_max[p] <= window_7[p];
        9: full_max[p] <= max2(max_8[wrap(p-4)], max_8[wrap(p-3)]);
        default: full_max[p] <= max2(max_8[wrap(p-5)], max_8[wrap(p-2)]);
      endcase
      own_ok[p] <= (et_2[p] >= right_max[p])
          && (closure_2[p] ? (et_2[p] >= left_max[p]) : (et_2[p] > left_max[p]))
          && (16'(et_2[p]) >= select[p/SEED_COPY_COLS].thr) && (et_2[p] != '0);
    end
    et_3 <= et_2;
    ring_sat_3 <= ring_sat_2;
  end

  // Delay the strip results
  et_t  [Span-1:1][N_PHI-1:0] full_max_q;
  logic [Span-1:1][N_PHI-1:0] ring_sat_q;
  et_t  [  HALF:1][N_PHI-1:0] et_q;
  logic [  HALF:1][N_PHI-1:0] own_ok_q;

  always_ff @(posedge clk) begin
    full_max_q[1] <= full_max;
    ring_sat_q[1] <= ring_sat_3;
    et_q[1] <= et_3;
    own_ok_q[1] <= own_ok;
    for (int j = 2; j < Span; j++) begin
      full_max_q[j] <= full_max_q[j-1];
      ring_sat_q[j] <= ring_sat_q[j-1];
    end
    for (int j = 2; j <= HALF; j++) begin
      et_q[j] <= et_q[j-1];
      own_ok_q[j] <= own_ok_q[j-1];
    end
  end

  // Test across the strips
  // Strips of another event count as zero.
  et_t  [Span-1:0][N_PHI-1:0] strip_max;
  logic [Span-1:0][N_PHI-1:0] strip_sat;

  always_comb begin
    strip_max[0] = full_max;
    strip_sat[0] = ring_sat_3;
    for (int j = 1; j < Span; j++) begin
      strip_max[j] = full_max_q[j];
      strip_sat[j] = ring_sat_q[j];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      logic [Span-1:0] strip_owned;
      logic beats;
      logic any_sat;
      strip_owned = select[p/SEED_COPY_COLS].strip_owned;
      beats = select[p/SEED_COPY_COLS].centre_valid && own_ok_q[HALF][p];
      any_sat = 1'b0;
      for (int j = 0; j < Span; j++) begin
        if (j < HALF) beats &= !strip_owned[j] || (et_q[HALF][p] >= strip_max[j][p]);
        if (j > HALF) beats &= !strip_owned[j] || (et_q[HALF][p] > strip_max[j][p]);
        any_sat |= strip_owned[j] && strip_sat[j][p];
      end
      seed[p] <= beats;
      window_sat[p] <= any_sat;
    end
  end

endmodule
