// SRAM model check
`timescale 1ns / 1ps

module tcj_gl_sram_tb;

  localparam int Operations = 20000;
  localparam int NarrowDepth = 64;
  localparam int NarrowWidth = 100;
  localparam int WideDepth = 200;
  localparam int WideWidth = 64;
  localparam int NarrowAddrW = $clog2(NarrowDepth);
  localparam int WideAddrW = $clog2(WideDepth);

  logic clk = 1'b0;
  logic en;
  logic we;
  logic [NarrowAddrW-1:0] narrow_addr;
  logic [WideAddrW-1:0] wide_addr;
  logic [NarrowWidth-1:0] narrow_wdata;
  logic [NarrowWidth-1:0] narrow_wmask;
  logic [NarrowWidth-1:0] narrow_rdata;
  logic [WideWidth-1:0] wide_wdata;
  logic [WideWidth-1:0] wide_wmask;
  logic [WideWidth-1:0] wide_rdata;
  logic [NarrowWidth-1:0] narrow_memory[NarrowDepth];
  logic [WideWidth-1:0] wide_memory[WideDepth];
  logic [NarrowWidth-1:0] narrow_expected;
  logic [WideWidth-1:0] wide_expected;
  int errors = 0;
  int reads = 0;
  int writes = 0;

  always #6.25 clk = ~clk;

  // Two 64 x 64 macros side by side, and one 256 x 64 macro with unused rows
  tcj_ram_sp #(
      .DEPTH(NarrowDepth),
      .WIDTH(NarrowWidth)
  ) u_narrow (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(narrow_addr),
      .wdata(narrow_wdata),
      .wmask(narrow_wmask),
      .rdata(narrow_rdata)
  );

  tcj_ram_sp #(
      .DEPTH(WideDepth),
      .WIDTH(WideWidth)
  ) u_wide (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(wide_addr),
      .wdata(wide_wdata),
      .wmask(wide_wmask),
      .rdata(wide_rdata)
  );

  // Compare both wrappers with a read-first array after every edge
  initial begin
    int seed;
    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    $display("sram: %0d random operations on %0dx%0d and %0dx%0d wrappers of the macro models", Operations,
             NarrowDepth, NarrowWidth, WideDepth, WideWidth);
    if ($bits(u_narrow.g_macro.dout) != 128 || $bits(u_wide.g_macro.dout) != 64) begin
      $display("sram: the wrappers did not map to the macros");
      errors++;
    end
    void'($urandom(seed));
    en = 1'b0;
    we = 1'b0;
    for (int op = 0; op < Operations; op++) begin
      @(negedge clk);
      en = ($urandom % 4) != 0;
      we = $urandom % 2;
      narrow_addr = $urandom % NarrowDepth;
      wide_addr = $urandom % WideDepth;
      narrow_wdata = {$urandom, $urandom, $urandom, $urandom};
      narrow_wmask = {$urandom, $urandom, $urandom, $urandom};
      wide_wdata = {$urandom, $urandom};
      wide_wmask = (($urandom % 3) == 0) ? '1 : {$urandom, $urandom};
      if (en && we) begin
        narrow_memory[narrow_addr] = (narrow_memory[narrow_addr] & ~narrow_wmask) | (narrow_wdata & narrow_wmask);
        wide_memory[wide_addr] = (wide_memory[wide_addr] & ~wide_wmask) | (wide_wdata & wide_wmask);
        writes++;
      end else if (en) begin
        narrow_expected = narrow_memory[narrow_addr];
        wide_expected   = wide_memory[wide_addr];
        reads++;
      end
      @(posedge clk);
      #1;
      if (narrow_rdata !== narrow_expected || wide_rdata !== wide_expected) begin
        errors++;
        if (errors <= 8) begin
          $display("sram: operation %0d: expected %h and %h, seen %h and %h", op, narrow_expected, wide_expected,
                   narrow_rdata, wide_rdata);
        end
      end
    end
    $display("sram: %0d writes, %0d reads, %0d mismatches", writes, reads, errors);
    if (errors == 0 && reads > Operations / 4) begin
      $display("PASS sram_models");
    end else begin
      $display("FAIL sram_models");
    end
    $finish;
  end

endmodule
