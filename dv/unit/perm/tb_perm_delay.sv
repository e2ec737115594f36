// Reorderer delay line testbench

module tb_perm_delay;

  // Depths 1 to 12 are shift registers. The two deep lines fill half a
  // macro and take the RAM, one with an odd depth. Their 34 rows leave row
  // values out of range, which only the reset clears.
  localparam int Width = 1040;
  localparam int Depths = 12;
  localparam int RamDepth = 70;
  localparam int Lines = Depths + 2;
  localparam int Cycles = 400;
  localparam int Seed = 20262;

  logic clk;
  logic rst_n;
  logic clear;
  logic [Width-1:0] din;
  logic [Width-1:0] dout[Lines+1];
  int line_depth[Lines+1];
  logic [Width-1:0] sent[Cycles];
  int edge_count;
  int last_reset_edge;
  int errors;
  int checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // One delay line per depth
  for (genvar depth = 1; depth <= Depths; depth++) begin : g_depth
    tcj_perm_delay #(
        .DEPTH(depth),
        .WIDTH(Width)
    ) u_delay (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .din  (din),
        .dout (dout[depth])
    );
  end

  for (genvar extra = 1; extra <= 2; extra++) begin : g_ram_depth
    tcj_perm_delay #(
        .DEPTH(RamDepth + extra - 1),
        .WIDTH(Width)
    ) u_delay (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .din  (din),
        .dout (dout[Depths+extra])
    );
  end

  initial begin
    for (int line = 1; line <= Depths; line++) line_depth[line] = line;
    line_depth[Depths+1] = RamDepth;
    line_depth[Depths+2] = RamDepth + 1;
  end

  // Every word must come out exactly its depth later, unless a reset fell in between
  always @(posedge clk) begin
    sent[edge_count] <= din;
    edge_count <= edge_count + 1;
    if (!rst_n || clear) last_reset_edge <= edge_count;
    for (int line = 1; line <= Lines; line++) begin
      if (edge_count - line_depth[line] > last_reset_edge) begin
        checked++;
        if (dout[line] !== sent[edge_count-line_depth[line]]) begin
          errors++;
          if (errors < 5) begin
            $display("ERROR depth %0d edge %0d: wrong word", line_depth[line], edge_count);
          end
        end
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    edge_count = 0;
    last_reset_edge = 0;
    errors = 0;
    checked = 0;
    rst_n <= 1'b0;
    clear <= 1'b0;
    din   <= '0;
    @(posedge clk);
    rst_n <= 1'b1;

    // Random words, with a clear and a reset on the way
    for (int c = 2; c < Cycles - 1; c++) begin
      for (int w = 0; w < Width; w += 32) din[w+:32] <= $urandom;
      clear <= c == 150;
      rst_n <= c != 260;
      @(posedge clk);
      if (c % 100 == 0) $display("tb_perm_delay: edge %0d, %0d errors so far", c, errors);
    end

    if (errors == 0 && checked > Depths * (Cycles - 100)) begin
      $display(
          "PASS tb_perm_delay: depths 1 to %0d, %0d and %0d, %0d words checked from a random start",
          Depths, RamDepth, RamDepth + 1, checked);
      $finish;
    end else begin
      $display("FAIL tb_perm_delay: %0d errors, %0d words checked", errors, checked);
      $fatal(1);
    end
  end

endmodule
