// Jet peak test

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
    output logic [N_PHI-1:0] peak,
    output logic [N_PHI-1:0] window_sat
);

  if (N_PHI % SLICE_COLS != 0) begin : g_slice_check
    $error("tcj_jet_seed: N_PHI must be a multiple of SLICE_COLS");
  end

  typedef logic [CET_W-1:0] et_t;

  // Decode the selects a cycle ahead
  // The threshold, the centre valid and the strip ownership are registered in one
  // copy per slice to bound their fanout.
  seed_select_t next_select;

  always_comb begin
    next_select.thr = seed_thr[ctl_next[2].bank];
    next_select.centre_valid = ctl_next[3+HALF].valid;
    for (int j = 0; j < WIN; j++) begin
      next_select.strip_owned[j] = owned(ctl_next[3+j], ctl_next[3+HALF].sel);
    end
  end

  // Gather the slice registers read by neighbours
  logic [N_PHI-1:0] sat_0;
  et_t  [N_PHI-1:0] max_2;
  et_t  [N_PHI-1:0] max_4;
  et_t  [N_PHI-1:0] run_max;
  et_t  [N_PHI-1:0] max_8;

  // Test the peaks per group of columns
  // A slice takes the towers and registers of its neighbours within the window
  // as inputs, so every column index stays outside it.
  for (genvar s = 0; s < N_SLICES; s++) begin : g_slice
    localparam int Base = s * SLICE_COLS;

    logic [HALF-1:0] sat_below;
    logic [HALF-1:0] sat_above;
    logic [1:0][CET_W-1:0] max_2_above;
    logic [2:0][CET_W-1:0] max_4_below;
    logic [3:0][CET_W-1:0] max_4_above;
    logic [HALF-1:0][CET_W-1:0] run_max_below;
    logic [HALF-1:0][CET_W-1:0] max_8_below;

    always_comb begin
      for (int j = 0; j < HALF; j++) begin
        sat_below[j] = sat_0[wrap(Base-HALF+j)];
        sat_above[j] = sat_0[wrap(Base+SLICE_COLS+j)];
        run_max_below[j] = run_max[wrap(Base-HALF+j)];
        max_8_below[j] = max_8[wrap(Base-HALF+j)];
      end
      for (int j = 0; j < 2; j++) max_2_above[j] = max_2[wrap(Base+SLICE_COLS+j)];
      for (int j = 0; j < 3; j++) max_4_below[j] = max_4[wrap(Base-3+j)];
      for (int j = 0; j < 4; j++) max_4_above[j] = max_4[wrap(Base+SLICE_COLS+j)];
    end

    tcj_jet_seed_slice u_slice (
        .clk(clk),
        .next_select(next_select),
        .et(et[Base+:SLICE_COLS]),
        .sat(sat[Base+:SLICE_COLS]),
        .et_above(et[wrap(Base+SLICE_COLS)]),
        .sat_below(sat_below),
        .sat_above(sat_above),
        .max_2_above(max_2_above),
        .max_4_below(max_4_below),
        .max_4_above(max_4_above),
        .run_max_below(run_max_below),
        .run_max_above(run_max[wrap(Base+SLICE_COLS)]),
        .max_8_below(max_8_below),
        .sat_0(sat_0[Base+:SLICE_COLS]),
        .max_2(max_2[Base+:SLICE_COLS]),
        .max_4(max_4[Base+:SLICE_COLS]),
        .run_max(run_max[Base+:SLICE_COLS]),
        .max_8(max_8[Base+:SLICE_COLS]),
        .peak(peak[Base+:SLICE_COLS]),
        .window_sat(window_sat[Base+:SLICE_COLS])
    );
  end

endmodule
