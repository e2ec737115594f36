// Plateau relation squaring

module tcj_plateau_square #(
    parameter int SECTORS = 3
) (
    input  logic [SECTORS-1:0] from[SECTORS],
    output logic [SECTORS-1:0] to  [SECTORS]
);

  // Extend each row by the rows it reaches
  for (genvar s = 0; s < SECTORS; s++) begin : g_row
    always_comb begin
      to[s] = from[s];
      for (int k = 0; k < SECTORS; k++) begin
        if (from[s][k]) to[s] |= from[k];
      end
    end
  end

endmodule
