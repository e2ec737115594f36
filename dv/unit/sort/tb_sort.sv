// Sorter unit testbench

module tb_sort;

  logic clk = 1'b0;

  always #5 clk = !clk;

  // Every pair of slot count and list length that a build in range uses
  localparam int NBenches = 11;
  localparam int Slots[NBenches] = '{16, 32, 32, 8, 8, 8, 16, 16, 64, 64, 32};
  localparam int Outs[NBenches] = '{12, 12, 8, 6, 12, 16, 6, 16, 12, 8, 16};

  logic [NBenches-1:0] done;
  int errors[NBenches];

  for (genvar b = 0; b < NBenches; b++) begin : g_bench
    sort_bench #(
        .N_SLOT(Slots[b]),
        .N_OUT (Outs[b]),
        .SEED  (64'd1000 + 64'(b))
    ) u_bench (
        .clk(clk),
        .done(done[b]),
        .errors(errors[b])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[b]) total += errors[b];
    if (total == 0) begin
      $display("tb_sort: PASS, %0d parameter pairs", NBenches);
      $finish;
    end else begin
      $display("tb_sort: FAIL, %0d errors", total);
      $fatal(1, "tb_sort failed");
    end
  end

  // Stop a hung run
  initial begin
    #50ms;
    $fatal(1, "tb_sort: timeout");
  end

endmodule
