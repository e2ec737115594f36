// Carry-save reduction tree

module tcj_sum_csa #(
    parameter int N_IN = 3,
    parameter int W = 16
) (
    input logic [N_IN-1:0][W-1:0] rows,
    output logic [W-1:0] sum,
    output logic [W-1:0] carry
);

  // Rows left after a number of 3:2 levels
  function automatic int rows_after(input int levels);
    int count;
    count = N_IN;
    for (int l = 0; l < levels; l++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int level_count();
    int count;
    int levels;
    count  = N_IN;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int Levels = level_count();

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int Count = rows_after(l);
    logic [Count-1:0][W-1:0] row;

    if (l == 0) begin : g_input
      assign row = rows;
    end else begin : g_compress
      localparam int Prev = rows_after(l - 1);
      localparam int Groups = Prev / 3;

      // Full adders on each group of three
      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] c;
        assign a = g_level[l-1].row[3*g];
        assign b = g_level[l-1].row[3*g+1];
        assign c = g_level[l-1].row[3*g+2];
        assign row[2*g] = a ^ b ^ c;
        assign row[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      // Pass the leftover rows
      for (genvar r = 0; r < Prev % 3; r++) begin : g_pass
        assign row[2*Groups+r] = g_level[l-1].row[3*Groups+r];
      end
    end
  end

  assign sum = g_level[Levels].row[0];
  if (rows_after(Levels) > 1) begin : g_two
    assign carry = g_level[Levels].row[1];
  end else begin : g_one
    assign carry = '0;
  end

endmodule
