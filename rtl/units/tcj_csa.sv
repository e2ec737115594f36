// Carry-save reduction tree

module tcj_csa
  import tcj_pkg::csa_levels;
  import tcj_pkg::csa_rows_after;
#(
    parameter  int N_IN         = 3,
    parameter  int WIDTH        = 16,
    parameter  int LEVELS       = csa_levels(N_IN),
    parameter  int STAGE_LEVELS = 0,
    parameter  int FIRST_LEVELS = STAGE_LEVELS,
    localparam int N_OUT        = csa_rows_after(N_IN, LEVELS)
) (
    input logic clk = 1'b0,
    input logic en = 1'b1,
    input logic [N_IN-1:0][WIDTH-1:0] rows,
    output logic [N_OUT-1:0][WIDTH-1:0] reduced
);

  if (STAGE_LEVELS < 0 || FIRST_LEVELS < 0 || FIRST_LEVELS > STAGE_LEVELS) begin : g_check_stage
    $error("tcj_csa stage levels %0d and %0d are out of range", FIRST_LEVELS, STAGE_LEVELS);
  end

  // Sink the clock and enable of a purely combinational tree
  if (STAGE_LEVELS == 0 || LEVELS < FIRST_LEVELS || FIRST_LEVELS == 0) begin : g_comb
    logic unused;
    assign unused = &{1'b0, clk, en};
  end

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int Count = csa_rows_after(N_IN, l);
    logic [Count-1:0][WIDTH-1:0] row;

    if (l == 0) begin : g_input
      assign row = rows;
    end else begin : g_compress
      localparam int Prev = csa_rows_after(N_IN, l - 1);
      localparam int Groups = Prev / 3;
      logic [Count-1:0][WIDTH-1:0] level_out;

      // Add each group of three
      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;

        assign a = g_level[l-1].row[3*g];
        assign b = g_level[l-1].row[3*g+1];
        assign c = g_level[l-1].row[3*g+2];
        assign level_out[2*g] = a ^ b ^ c;
        assign level_out[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      // Pass the leftover rows
      for (genvar r = 0; r < Prev % 3; r++) begin : g_pass
        assign level_out[2*Groups+r] = g_level[l-1].row[3*Groups+r];
      end

      // Register level FIRST_LEVELS and every STAGE_LEVELS-th level after it
      if (FIRST_LEVELS > 0 && l >= FIRST_LEVELS && (l - FIRST_LEVELS) % STAGE_LEVELS == 0)
      begin : g_stage
        always_ff @(posedge clk) begin
          if (en) row <= level_out;
        end
      end else begin : g_wire
        assign row = level_out;
      end
    end
  end

  assign reduced = g_level[LEVELS].row;

endmodule
