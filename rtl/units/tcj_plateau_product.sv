// Plateau relation product

module tcj_plateau_product #(
    parameter int SECTORS = 3
) (
    input  logic [SECTORS-1:0] left   [SECTORS],
    input  logic [SECTORS-1:0] right  [SECTORS],
    output logic [SECTORS-1:0] product[SECTORS]
);

  // Join the rows of right that each row of left selects
  for (genvar s = 0; s < SECTORS; s++) begin : g_row
    always_comb begin
      product[s] = '0;
      for (int k = 0; k < SECTORS; k++) begin
        if (left[s][k]) product[s] |= right[k];
      end
    end
  end

endmodule
