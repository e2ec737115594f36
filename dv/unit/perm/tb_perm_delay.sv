// Reorderer delay line testbench

module tb_perm_delay;

  // Wide enough that every depth from 4 on takes the RAM
  localparam int Width = 1040;
  localparam int Depths = 12;
  localparam int Cycles = 400;
  localparam int Seed = 20262;

  logic clk;
  logic rst_n;
  logic clear;
  logic [Width-1:0] din;
  logic [Width-1:0] dout[Depths+1];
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

  // Every word must come out exactly its depth later, unless a reset fell in between
  always @(posedge clk) begin
    sent[edge_count] <= din;
    edge_count <= edge_count + 1;
    if (!rst_n || clear) last_reset_edge <= edge_count;
    for (int depth = 1; depth <= Depths; depth++) begin
      if (edge_count - depth > last_reset_edge) begin
        checked++;
        if (dout[depth] !== sent[edge_count-depth]) begin
          errors++;
          if (errors < 5) $display("ERROR depth %0d edge %0d: wrong word", depth, edge_count);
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
      $display("PASS tb_perm_delay: depths 1 to %0d, %0d words checked from a random start",
               Depths, checked);
      $finish;
    end else begin
      $display("FAIL tb_perm_delay: %0d errors, %0d words checked", errors, checked);
      $fatal(1);
    end
  end

endmodule
