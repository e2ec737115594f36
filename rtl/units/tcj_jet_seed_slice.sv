// Jet peak test of a group of phi columns

module tcj_jet_seed_slice
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input seed_select_t next_select,
    input logic [SLICE_COLS-1:0][CET_W-1:0] et,
    input logic [SLICE_COLS-1:0] sat,
    input logic [CET_W-1:0] et_above,
    input logic [HALF-1:0] sat_below,
    input logic [HALF-1:0] sat_above,
    input logic [1:0][CET_W-1:0] max_2_above,
    input logic [2:0][CET_W-1:0] max_4_below,
    // verilator lint_off UNUSEDSIGNAL
    // The window of seven reads no run of eight
    input logic [3:0][CET_W-1:0] max_4_above,
    // verilator lint_on UNUSEDSIGNAL
    input logic [HALF-1:0][CET_W-1:0] run_max_below,
    input logic [CET_W-1:0] run_max_above,
    // verilator lint_off UNUSEDSIGNAL
    // The window of seven reads no run of eight
    input logic [HALF-1:0][CET_W-1:0] max_8_below,
    // verilator lint_on UNUSEDSIGNAL
    output logic [SLICE_COLS-1:0] sat_0,
    output logic [SLICE_COLS-1:0][CET_W-1:0] max_2,
    output logic [SLICE_COLS-1:0][CET_W-1:0] max_4,
    output logic [SLICE_COLS-1:0][CET_W-1:0] run_max,
    output logic [SLICE_COLS-1:0][CET_W-1:0] max_8,
    output logic [SLICE_COLS-1:0] peak,
    output logic [SLICE_COLS-1:0] window_sat
);

  localparam int Span = 2 * HALF + 1;

  typedef logic [CET_W-1:0] et_t;

  function automatic et_t max2(input et_t a, input et_t b);
    return (a > b) ? a : b;
  endfunction

  // Register the slice copy of the selects
  seed_select_t select;

  tcj_copy #(
      .WIDTH($bits(seed_select_t))
  ) u_copy (
      .clk  (clk),
      .clear(1'b0),
      .d    (next_select),
      .q    (select)
  );

  // Join the columns and their neighbours
  // Column k of the slice sits at index k of the tower array, k + h of the
  // saturation array, k + 3 of the runs of four and k + h of the runs of h and eight.
  et_t [SLICE_COLS:0] et_ext;
  logic [2*HALF+SLICE_COLS-1:0] sat_ext;
  et_t [SLICE_COLS+1:0] max_2_ext;
  et_t [SLICE_COLS+6:0] max_4_ext;
  et_t [HALF+SLICE_COLS:0] run_ext;
  et_t [HALF+SLICE_COLS-1:0] max_8_ext;

  assign et_ext = {et_above, et};
  assign sat_ext = {sat_above, sat_0, sat_below};
  assign max_2_ext = {max_2_above, max_2};
  assign max_4_ext = {max_4_above, max_4, max_4_below};
  assign run_ext = {run_max_above, run_max, run_max_below};
  assign max_8_ext = {max_8, max_8_below};

  // Compare pairs
  et_t [SLICE_COLS-1:0] et_0;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLICE_COLS; k++) max_2[k] <= max2(et_ext[k], et_ext[k+1]);
    et_0  <= et;
    sat_0 <= sat;
  end

  // Take the runs of four and the ring saturation
  et_t  [  SLICE_COLS:0] max_2_q;
  et_t  [SLICE_COLS-1:0] et_1;
  logic [SLICE_COLS-1:0] ring_sat_1;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLICE_COLS; k++) begin
      logic any_sat;
      any_sat = 1'b0;
      for (int d = -HALF; d <= HALF; d++) any_sat |= sat_ext[HALF+k+d];
      max_4[k] <= max2(max_2_ext[k], max_2_ext[k+2]);
      ring_sat_1[k] <= any_sat;
    end
    max_2_q <= max_2_ext[SLICE_COLS:0];
    et_1 <= et_0;
  end

  // Take the side maxima
  // The left and right sides of every centre are runs of h towers, so one array of
  // run maxima serves both, shifted.
  et_t  [SLICE_COLS-1:0] left_max;
  et_t  [SLICE_COLS-1:0] right_max;
  et_t  [SLICE_COLS-1:0] window_7;
  et_t  [SLICE_COLS-1:0] et_2;
  logic [SLICE_COLS-1:0] ring_sat_2;

  function automatic et_t side_max(input int start);
    case (HALF)
      3: return max2(max_2_q[start], max_2_q[start+1]);
      4: return max_4_ext[start+3];
      default: return max2(max_4_ext[start+3], max_4_ext[start+4]);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLICE_COLS; k++) begin
      run_max[k]  <= side_max(k);
      window_7[k] <= max2(max_4_ext[k], max_4_ext[k+3]);
    end
    et_2 <= et_1;
    ring_sat_2 <= ring_sat_1;
  end

  // Take the runs of eight for the wider windows
  // The window of seven reads none, and the output is tied off because a kept
  // slice would otherwise keep these registers for a neighbour that never reads them.
  if (WIN > 7) begin : g_run_8
    always_ff @(posedge clk) begin
      for (int k = 0; k < SLICE_COLS; k++) max_8[k] <= max2(max_4_ext[k+3], max_4_ext[k+7]);
    end
  end else begin : g_no_run_8
    assign max_8 = '0;
  end

  always_comb begin
    for (int k = 0; k < SLICE_COLS; k++) begin
      left_max[k]  = run_ext[k];
      right_max[k] = run_ext[HALF+k+1];
    end
  end

  // Test within the strip
  et_t  [SLICE_COLS-1:0] full_max;
  logic [SLICE_COLS-1:0] own_ok;
  et_t  [SLICE_COLS-1:0] et_3;
  logic [SLICE_COLS-1:0] ring_sat_3;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLICE_COLS; k++) begin
      case (WIN)
        7: full_max[k] <= window_7[k];
        9: full_max[k] <= max2(max_8_ext[HALF+k-4], max_8_ext[HALF+k-3]);
        default: full_max[k] <= max2(max_8_ext[HALF+k-5], max_8_ext[HALF+k-2]);
      endcase
      own_ok[k] <= (et_2[k] >= right_max[k]) && (et_2[k] >= left_max[k])
          && (16'(et_2[k]) >= select.thr) && (et_2[k] != '0);
    end
    et_3 <= et_2;
    ring_sat_3 <= ring_sat_2;
  end

  // Delay the strip results
  et_t  [Span-1:1][SLICE_COLS-1:0] full_max_q;
  logic [Span-1:1][SLICE_COLS-1:0] ring_sat_q;
  et_t  [  HALF:1][SLICE_COLS-1:0] et_q;
  logic [  HALF:1][SLICE_COLS-1:0] own_ok_q;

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
  et_t  [Span-1:0][SLICE_COLS-1:0] strip_max;
  logic [Span-1:0][SLICE_COLS-1:0] strip_sat;

  always_comb begin
    strip_max[0] = full_max;
    strip_sat[0] = ring_sat_3;
    for (int j = 1; j < Span; j++) begin
      strip_max[j] = full_max_q[j];
      strip_sat[j] = ring_sat_q[j];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SLICE_COLS; k++) begin
      logic beats;
      logic any_sat;
      beats   = select.centre_valid && own_ok_q[HALF][k];
      any_sat = 1'b0;
      for (int j = 0; j < Span; j++) begin
        if (j < HALF) beats &= !select.strip_owned[j] || (et_q[HALF][k] >= strip_max[j][k]);
        if (j > HALF) beats &= !select.strip_owned[j] || (et_q[HALF][k] >= strip_max[j][k]);
        any_sat |= select.strip_owned[j] && strip_sat[j][k];
      end
      peak[k] <= beats;
      window_sat[k] <= any_sat;
    end
  end

endmodule
