// Rank merge of a sorted centre into the running list

module tcj_sort_merge
  import tcj_pkg::*;
#(
    parameter int N_RUN = 12,
    parameter int N_ADD = 12
) (
    input logic clk,
    input slot_t run[N_RUN],
    input slot_t add[N_ADD],
    input slot_t next[N_ADD],
    input slot_t ahead[N_ADD],
    input logic keep_run,
    input logic keep_add,
    input logic keep_run_previous,
    input logic keep_add_previous,
    output slot_t merged[N_RUN]
);

  // Bit m of a rank vector is set when at least m entries of the other
  // list rank above this one. Both lists are sorted, so every vector is a
  // thermometer code and the count is where its ones end. A tie keeps the
  // running entry first, which only happens between empty slots.
  logic [N_ADD+1:0] run_rank[N_RUN];
  logic [N_RUN+1:0] add_rank[N_ADD];

  // Compare the centre two merges ahead with the running list and with both
  // centres merged before it. The list it meets is the top N_RUN of the kept
  // entries of those three, so the number of its entries above a candidate
  // is the sum of the three kept counts, capped.
  logic above_run[N_ADD][N_RUN];
  logic above_add[N_ADD][N_ADD];
  logic above_next[N_ADD][N_ADD];

  always_ff @(posedge clk) begin
    for (int j = 0; j < N_ADD; j++) begin
      for (int i = 0; i < N_RUN; i++) begin
        above_run[j][i] <= tcj_sort_pkg::ranks_above(run[i], ahead[j]);
      end
      for (int k = 0; k < N_ADD; k++) begin
        above_add[j][k]  <= tcj_sort_pkg::ranks_above(add[k], ahead[j]);
        above_next[j][k] <= tcj_sort_pkg::ranks_above(next[k], ahead[j]);
      end
    end
  end

  // Add a count to a second, shorter count, capped at N_RUN. Bit m of the sum
  // is set when some split of m is covered by both thermometer codes.
  function automatic logic [N_RUN:0] add_counts(input logic [N_RUN:0] a, input logic [N_ADD:0] b);
    add_counts = '0;
    for (int m = 0; m <= N_RUN; m++) begin
      for (int i = 0; i <= m; i++) begin
        if (m - i <= N_ADD) add_counts[m] = add_counts[m] | (a[i] & b[m-i]);
      end
    end
  endfunction

  // Count the kept entries above each candidate
  logic [N_RUN:0] next_count[N_ADD];
  logic add_above_q[N_RUN][N_ADD];

  always_comb begin
    for (int j = 0; j < N_ADD; j++) begin
      logic [N_RUN:0] run_count;
      logic [N_ADD:0] add_count;
      logic [N_ADD:0] near_count;

      run_count = '0;
      run_count[0] = 1'b1;
      for (int i = 0; i < N_RUN; i++) begin
        run_count[i+1] = keep_run_previous && keep_run && above_run[j][i];
      end
      add_count = '0;
      add_count[0] = 1'b1;
      near_count = '0;
      near_count[0] = 1'b1;
      for (int k = 0; k < N_ADD; k++) begin
        add_count[k+1]  = keep_add_previous && keep_run && above_add[j][k];
        near_count[k+1] = keep_add && above_next[j][k];
      end

      // Add the running list and the older centre, then the newer centre
      next_count[j] = add_counts(add_counts(run_count, add_count), near_count);
    end
  end

  // An empty candidate never ranks above, as in a direct compare
  always_ff @(posedge clk) begin
    for (int i = 0; i < N_RUN; i++) begin
      for (int j = 0; j < N_ADD; j++) add_above_q[i][j] <= next[j].valid && !next_count[j][i+1];
    end
  end

  always_comb begin
    for (int i = 0; i < N_RUN; i++) begin
      run_rank[i] = '0;
      run_rank[i][0] = 1'b1;
    end
    for (int j = 0; j < N_ADD; j++) begin
      add_rank[j] = '0;
      add_rank[j][0] = 1'b1;
    end

    // Spread the precomputed pairs
    for (int i = 0; i < N_RUN; i++) begin
      for (int j = 0; j < N_ADD; j++) begin
        run_rank[i][j+1] = add_above_q[i][j];
        add_rank[j][i+1] = !add_above_q[i][j];
      end
    end
  end

  // Place each entry where its own index plus its count puts it
  always_comb begin
    for (int p = 0; p < N_RUN; p++) begin
      merged[p] = '0;
      for (int i = 0; i <= p; i++) begin
        if (p - i <= N_ADD && run_rank[i][p-i] && !run_rank[i][p-i+1]) begin
          merged[p] = merged[p] | run[i];
        end
      end
      for (int j = 0; j <= p && j < N_ADD; j++) begin
        if (add_rank[j][p-j] && !add_rank[j][p-j+1]) begin
          merged[p] = merged[p] | add[j];
        end
      end
    end
  end

endmodule
