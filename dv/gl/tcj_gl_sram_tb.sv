// SRAM model check
`timescale 1ns / 1ps

module tcj_gl_sram_tb;

  localparam int Operations = 20000;
  localparam int NarrowDepth = 64;
  localparam int NarrowWidth = 100;
  localparam int WideDepth = 200;
  localparam int WideWidth = 64;
  localparam int ShallowDepth = 16;
  localparam int ShallowWidth = 150;
  localparam int NarrowAddrW = $clog2(NarrowDepth);
  localparam int WideAddrW = $clog2(WideDepth);
  localparam int ShallowAddrW = $clog2(ShallowDepth);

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
  logic [ShallowAddrW-1:0] shallow_addr;
  logic [ShallowWidth-1:0] shallow_wdata;
  logic [ShallowWidth-1:0] shallow_wmask;
  logic [ShallowWidth-1:0] shallow_rdata;
  logic [ShallowWidth-1:0] shallow_memory[ShallowDepth];
  logic [ShallowWidth-1:0] shallow_expected;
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

  // Three 64 x 64 macros of which 16 rows are used
  tcj_ram_sp #(
      .DEPTH  (ShallowDepth),
      .WIDTH  (ShallowWidth),
      .PARTIAL(1'b1)
  ) u_shallow (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(shallow_addr),
      .wdata(shallow_wdata),
      .wmask(shallow_wmask),
      .rdata(shallow_rdata)
  );

  // Compare every wrapper with a read-first array after every edge
  initial begin
    int seed;
    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    $display("sram: %0d random operations on %0dx%0d, %0dx%0d and %0dx%0d wrappers of the macro models",
             Operations, NarrowDepth, NarrowWidth, WideDepth, WideWidth, ShallowDepth, ShallowWidth);
    if ($bits(u_narrow.g_macro.dout) != 128 || $bits(u_wide.g_macro.dout) != 64 ||
        $bits(u_shallow.g_macro.dout) != 192 || $bits(u_shallow.g_macro.macro_addr) != 6) begin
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
      shallow_addr = $urandom % ShallowDepth;
      shallow_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom};
      shallow_wmask = (($urandom % 3) == 0) ? '1 : {$urandom, $urandom, $urandom, $urandom, $urandom};
      if (en && we) begin
        narrow_memory[narrow_addr] = (narrow_memory[narrow_addr] & ~narrow_wmask) | (narrow_wdata & narrow_wmask);
        wide_memory[wide_addr] = (wide_memory[wide_addr] & ~wide_wmask) | (wide_wdata & wide_wmask);
        shallow_memory[shallow_addr] = (shallow_memory[shallow_addr] & ~shallow_wmask) |
            (shallow_wdata & shallow_wmask);
        writes++;
      end else if (en) begin
        narrow_expected = narrow_memory[narrow_addr];
        wide_expected   = wide_memory[wide_addr];
        shallow_expected = shallow_memory[shallow_addr];
        reads++;
      end
      @(posedge clk);
      #1;
      if (narrow_rdata !== narrow_expected || wide_rdata !== wide_expected ||
          shallow_rdata !== shallow_expected) begin
        errors++;
        if (errors <= 8) begin
          $display("sram: operation %0d: expected %h, %h and %h, seen %h, %h and %h", op, narrow_expected,
                   wide_expected, shallow_expected, narrow_rdata, wide_rdata, shallow_rdata);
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
