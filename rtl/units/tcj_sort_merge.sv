// Rank merge of a sorted centre into the running list

module tcj_sort_merge
  import tcj_pkg::*;
#(
    parameter int N_RUN = 12,
    parameter int N_ADD = 12
) (
    input slot_t run[N_RUN],
    input slot_t add[N_ADD],
    output slot_t merged[N_RUN]
);

  // Bit m of a rank vector is set when at least m entries of the other
  // list rank above this one. Both lists are sorted, so every vector is a
  // thermometer code and the count is where its ones end. A tie keeps the
  // running entry first, which only happens between empty slots.
  logic [N_ADD+1:0] run_rank[N_RUN];
  logic [N_RUN+1:0] add_rank[N_ADD];

  always_comb begin
    for (int i = 0; i < N_RUN; i++) begin
      run_rank[i] = '0;
      run_rank[i][0] = 1'b1;
    end
    for (int j = 0; j < N_ADD; j++) begin
      add_rank[j] = '0;
      add_rank[j][0] = 1'b1;
    end

    // Compare every pair
    for (int i = 0; i < N_RUN; i++) begin
      for (int j = 0; j < N_ADD; j++) begin
        logic add_above;
        add_above = tcj_sort_pkg::ranks_above(add[j], run[i]);
        run_rank[i][j+1] = add_above;
        add_rank[j][i+1] = !add_above;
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
