// Jet eta running sums

module tcj_jet_eta
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic [N_PHI-1:0][CET_W-1:0] et,
    input lo_t [N_PHI-1:0] ring_lo,
    input hi_t [N_PHI-1:0] ring_hi,
    // verilator lint_off UNUSEDSIGNAL
    // Only some ages of the strip record are read here
    input strip_ctl_t [CTL_DEPTH-1:0] ctl_next,
    // verilator lint_on UNUSEDSIGNAL
    output lo_t [N_PHI-1:0] sum_lo,
    output hi_t [N_PHI-1:0] sum_hi,
    output lo_t [N_PHI-1:0] annulus_lo,
    output hi_t [N_PHI-1:0] annulus_hi
);

  localparam int PairLine = WIN + 3;
  localparam int Copies = (N_PHI + SUM_COPY_COLS - 1) / SUM_COPY_COLS;

  // Selects, grouped by the registers that read them
  typedef struct packed {
    logic [1:0] enter;
    logic [1:0] leave;
  } side_select_t;

  typedef struct packed {
    logic [1:0] lo;
    logic [1:0] hi;
  } clear_select_t;

  typedef struct packed {
    logic centre_lo;
    logic centre_hi;
    logic lower_lo;
    logic lower_hi;
    logic upper_lo;
    logic upper_hi;
  } annulus_select_t;

  typedef struct packed {
    logic [1:0] enter_lo;
    logic [1:0] leave_lo;
    logic [1:0] enter_hi;
    logic [1:0] leave_hi;
  } window_select_t;

  typedef struct packed {
    logic lo;
    logic hi;
  } out_select_t;

  function automatic logic owned(input strip_ctl_t record, input logic sel);
    // verilator lint_off UNUSEDSIGNAL
    // Ownership reads the valid and select fields only
    strip_ctl_t copy;
    // verilator lint_on UNUSEDSIGNAL
    copy = record;
    return copy.valid && (copy.sel == sel);
  endfunction

  function automatic logic clears(input strip_ctl_t record, input logic sel);
    // verilator lint_off UNUSEDSIGNAL
    // Clearing reads the valid, first and select fields only
    strip_ctl_t copy;
    // verilator lint_on UNUSEDSIGNAL
    copy = record;
    return copy.valid && copy.first && (copy.sel == sel);
  endfunction

  // Decode the selects a cycle ahead
  // Each group of selects is decoded from the strip record one age younger and
  // registered in one copy per SUM_COPY_COLS columns. A copy then feeds one group
  // of registers of its columns, about 50 flops, where one shared copy of every
  // select drove about 500.
  side_select_t next_side;
  clear_select_t next_side_clear;
  annulus_select_t next_annulus;
  window_select_t next_window;
  clear_select_t next_window_clear;
  out_select_t next_out;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      next_side.enter[a] = owned(ctl_next[0], 1'(a));
      next_side.leave[a] = owned(ctl_next[1+WIN], 1'(a));
      next_side_clear.lo[a] = clears(ctl_next[1], 1'(a));
      next_side_clear.hi[a] = clears(ctl_next[2], 1'(a));
      next_window.enter_lo[a] = owned(ctl_next[3], 1'(a));
      next_window.leave_lo[a] = owned(ctl_next[3+WIN], 1'(a));
      next_window.enter_hi[a] = owned(ctl_next[4], 1'(a));
      next_window.leave_hi[a] = owned(ctl_next[4+WIN], 1'(a));
      next_window_clear.lo[a] = clears(ctl_next[4], 1'(a));
      next_window_clear.hi[a] = clears(ctl_next[5], 1'(a));
    end
    next_annulus.centre_lo = ctl_next[3+HALF].sel;
    next_annulus.centre_hi = ctl_next[4+HALF].sel;
    next_annulus.lower_lo = owned(ctl_next[3+WIN], ctl_next[3+HALF].sel);
    next_annulus.lower_hi = owned(ctl_next[4+WIN], ctl_next[4+HALF].sel);
    next_annulus.upper_lo = owned(ctl_next[3], ctl_next[4+HALF].sel);
    next_annulus.upper_hi = owned(ctl_next[4], ctl_next[5+HALF].sel);
    next_out.lo = ctl_next[5+HALF].sel;
    next_out.hi = ctl_next[6+HALF].sel;
  end

  side_select_t [Copies-1:0] side_select;
  clear_select_t [Copies-1:0] side_clear;
  annulus_select_t [Copies-1:0] annulus_select;
  window_select_t [Copies-1:0] window_select;
  clear_select_t [Copies-1:0] window_clear;
  out_select_t [Copies-1:0] out_select;

  tcj_copies #(
      .WIDTH ($bits(side_select_t)),
      .COPIES(Copies)
  ) u_side_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_side),
      .q  (side_select)
  );

  tcj_copies #(
      .WIDTH ($bits(clear_select_t)),
      .COPIES(Copies)
  ) u_side_clear_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_side_clear),
      .q  (side_clear)
  );

  tcj_copies #(
      .WIDTH ($bits(annulus_select_t)),
      .COPIES(Copies)
  ) u_annulus_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_annulus),
      .q  (annulus_select)
  );

  tcj_copies #(
      .WIDTH ($bits(window_select_t)),
      .COPIES(Copies)
  ) u_window_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_window),
      .q  (window_select)
  );

  tcj_copies #(
      .WIDTH ($bits(clear_select_t)),
      .COPIES(Copies)
  ) u_window_clear_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_window_clear),
      .q  (window_clear)
  );

  tcj_copies #(
      .WIDTH ($bits(out_select_t)),
      .COPIES(Copies)
  ) u_out_copies (
      .clk(clk),
      .clear(1'b0),
      .d  (next_out),
      .q  (out_select)
  );

  // Form the side pairs and delay lines
  lo_t [PairLine-1:0][N_PHI-1:0] side;
  lo_t [WIN:1][N_PHI-1:0] ring_lo_q;
  hi_t [WIN:1][N_PHI-1:0] ring_hi_q;
  lo_t [WIN:0][N_PHI-1:0] ring_lo_at;
  hi_t [WIN:0][N_PHI-1:0] ring_hi_at;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      side[0][p] <= LO_W'(et[wrap(p-HALF-1)]) + LO_W'(et[wrap(p+HALF+1)]);
    end
    for (int j = 1; j < PairLine; j++) side[j] <= side[j-1];
    ring_lo_q[1] <= ring_lo;
    ring_hi_q[1] <= ring_hi;
    for (int j = 2; j <= WIN; j++) begin
      ring_lo_q[j] <= ring_lo_q[j-1];
      ring_hi_q[j] <= ring_hi_q[j-1];
    end
  end

  always_comb begin
    ring_lo_at[0] = ring_lo;
    ring_hi_at[0] = ring_hi;
    for (int j = 1; j <= WIN; j++) begin
      ring_lo_at[j] = ring_lo_q[j];
      ring_hi_at[j] = ring_hi_q[j];
    end
  end

  // Form side terms per accumulator
  // The side pairs enter one strip before the window's ring sums, so the side
  // accumulator also holds the pair of the upper outer strip.
  lo_t  [1:0][N_PHI-1:0] side_term_lo;
  logic [1:0][N_PHI-1:0] side_term_carry;
  hi_t  [1:0][N_PHI-1:0] side_term_hi;

  lo_t  [1:0][N_PHI-1:0] side_enter;
  lo_t  [1:0][N_PHI-1:0] side_leave;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        side_enter[a][p] = side_select[p/SUM_COPY_COLS].enter[a] ? side[0][p] : '0;
        side_leave[a][p] = side_select[p/SUM_COPY_COLS].leave[a] ? side[WIN+1][p] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        {side_term_carry[a][p], side_term_lo[a][p]} <=
            (LO_W + 1)'(side_enter[a][p]) + {1'b0, ~side_leave[a][p]} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        side_term_hi[a][p] <= HI_W'('1) + HI_W'(side_term_carry[a][p]);
      end
    end
  end

  // Accumulate the sides
  lo_t  [1:0][N_PHI-1:0] side_acc_lo;
  logic [1:0][N_PHI-1:0] side_acc_carry;
  hi_t  [1:0][N_PHI-1:0] side_acc_hi;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        {side_acc_carry[a][p], side_acc_lo[a][p]} <= (LO_W + 1)'(side_clear[p/SUM_COPY_COLS].lo[a]
            ? '0 : side_acc_lo[a][p]) + (LO_W + 1)'(side_term_lo[a][p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        side_acc_hi[a][p] <= (side_clear[p/SUM_COPY_COLS].hi[a] ? '0 : side_acc_hi[a][p])
            + side_term_hi[a][p] + HI_W'(side_acc_carry[a][p]);
      end
    end
  end

  // Widen the lower outer strip
  // The lower outer strip is rebuilt from its ring sum and side pair to avoid a third delay line.
  lo_t  [N_PHI-1:0] lower_lo;
  logic [N_PHI-1:0] lower_carry;
  hi_t  [N_PHI-1:0] lower_hi;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      {lower_carry[p], lower_lo[p]} <= (LO_W + 1)'(ring_lo_at[WIN-1][p]) + (LO_W + 1)'(side[WIN+2][p]);
      lower_hi[p] <= ring_hi_at[WIN-1][p] + HI_W'(lower_carry[p]);
    end
  end

  // Add the lower outer strip
  lo_t  [N_PHI-1:0] base_lo;
  logic [N_PHI-1:0] base_carry;
  hi_t  [N_PHI-1:0] base_hi;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      {base_carry[p], base_lo[p]} <= (LO_W + 1)'(side_acc_lo[annulus_select[p/SUM_COPY_COLS].centre_lo][p])
          + (LO_W + 1)'(annulus_select[p/SUM_COPY_COLS].lower_lo ? lower_lo[p] : '0);
      base_hi[p] <= side_acc_hi[annulus_select[p/SUM_COPY_COLS].centre_hi][p] + (annulus_select[p/SUM_COPY_COLS].lower_hi ? lower_hi[p] : '0)
          + HI_W'(base_carry[p]);
    end
  end

  // Add the upper outer strip
  // The upper outer strip is sampled one cycle after the window, so its ring sum is read
  // directly, and its side pair is already in the side accumulator.
  logic [N_PHI-1:0] annulus_carry;

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      {annulus_carry[p], annulus_lo[p]} <= (LO_W + 1)'(base_lo[p])
          + (LO_W + 1)'(annulus_select[p/SUM_COPY_COLS].upper_lo ? ring_lo[p] : '0);
      annulus_hi[p] <= base_hi[p] + (annulus_select[p/SUM_COPY_COLS].upper_hi ? ring_hi[p] : '0) + HI_W'(annulus_carry[p]);
    end
  end

  // Form window terms per accumulator
  lo_t  [1:0][N_PHI-1:0] term_lo;
  logic [1:0][N_PHI-1:0] term_carry;
  hi_t  [1:0][N_PHI-1:0] term_hi;

  lo_t  [1:0][N_PHI-1:0] enter_lo;
  lo_t  [1:0][N_PHI-1:0] leave_lo;
  hi_t  [1:0][N_PHI-1:0] enter_hi;
  hi_t  [1:0][N_PHI-1:0] leave_hi;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        enter_lo[a][p] = window_select[p/SUM_COPY_COLS].enter_lo[a] ? ring_lo_at[0][p] : '0;
        leave_lo[a][p] = window_select[p/SUM_COPY_COLS].leave_lo[a] ? ring_lo_at[WIN][p] : '0;
        enter_hi[a][p] = window_select[p/SUM_COPY_COLS].enter_hi[a] ? ring_hi_at[0][p] : '0;
        leave_hi[a][p] = window_select[p/SUM_COPY_COLS].leave_hi[a] ? ring_hi_at[WIN][p] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        {term_carry[a][p], term_lo[a][p]} <=
            (LO_W + 1)'(enter_lo[a][p]) + {1'b0, ~leave_lo[a][p]} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        term_hi[a][p] <= enter_hi[a][p] + ~leave_hi[a][p] + HI_W'(term_carry[a][p]);
      end
    end
  end

  // Accumulate the window
  lo_t  [1:0][N_PHI-1:0] acc_lo;
  logic [1:0][N_PHI-1:0] acc_carry;
  hi_t  [1:0][N_PHI-1:0] acc_hi;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        {acc_carry[a][p], acc_lo[a][p]} <= (LO_W + 1)'(window_clear[p/SUM_COPY_COLS].lo[a]
            ? '0 : acc_lo[a][p]) + (LO_W + 1)'(term_lo[a][p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int p = 0; p < N_PHI; p++) begin
        acc_hi[a][p] <= (window_clear[p/SUM_COPY_COLS].hi[a] ? '0 : acc_hi[a][p]) + term_hi[a][p]
            + HI_W'(acc_carry[a][p]);
      end
    end
  end

  // Select the centre's accumulator
  always_comb begin
    for (int p = 0; p < N_PHI; p++) begin
      sum_lo[p] = acc_lo[out_select[p/SUM_COPY_COLS].lo][p];
      sum_hi[p] = acc_hi[out_select[p/SUM_COPY_COLS].hi][p];
    end
  end

endmodule
