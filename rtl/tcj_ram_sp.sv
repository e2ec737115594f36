// Single-port RAM wrapper with bit mask

module tcj_ram_sp #(
    parameter  int DEPTH   = 32,
    parameter  int WIDTH   = 64,
    parameter  bit OUT_REG = 1'b0,
    // verilator lint_off UNUSEDPARAM
    // Only the macro mapping reads PARTIAL
    parameter  bit PARTIAL = 1'b0,
    // verilator lint_on UNUSEDPARAM
    localparam int AddrW   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask,
    output logic [WIDTH-1:0] rdata
);

  // Bits only decides the macro mapping, which the simulation build leaves out
  /* verilator lint_off UNUSEDPARAM */
  localparam int Bits = DEPTH * WIDTH;
  localparam int PartialBits = 2048;
  /* verilator lint_on UNUSEDPARAM */
  localparam int MacroW = 64;
  localparam int MacroDepth = (DEPTH <= 64) ? 64 : 256;
  localparam int MacroAddrW = $clog2(MacroDepth);
  localparam int Columns = (WIDTH + MacroW - 1) / MacroW;

  // A macro costs the area of several hundred flops, so an array takes
  // macros only when it fills at least half of their rows. Shallower arrays
  // stay in flops, which the synthesis memory limit must allow for. With
  // PARTIAL set, an array of more than PartialBits takes the smallest macro
  // that holds its depth however few rows it fills, because its flops, bit
  // masks and row selects would cost more than the macro.
`ifdef TCJ_SRAM_IHP
  localparam bit FillsHalf = (Bits > 4096) && (2 * DEPTH >= MacroDepth);
  localparam bit UseMacro = (DEPTH <= 256) && (FillsHalf || (PARTIAL && Bits > PartialBits));
`else
  localparam bit UseMacro = 1'b0;
`endif

  logic [WIDTH-1:0] array_rdata;

  if (UseMacro) begin : g_macro
    logic [Columns*MacroW-1:0] din;
    logic [Columns*MacroW-1:0] mask;
    logic [Columns*MacroW-1:0] dout;
    logic [MacroAddrW-1:0] macro_addr;

    assign din = (Columns * MacroW)'(wdata);
    assign mask = (Columns * MacroW)'(wmask);
    assign macro_addr = MacroAddrW'(addr);
    assign array_rdata = dout[WIDTH-1:0];

    // Tile the width over 64-bit macros; the BIST port is tied off
    for (genvar c = 0; c < Columns; c++) begin : g_col
      if (MacroDepth == 64) begin : g_64
        RM_IHPSG13_1P_64x64_c2_bm_bist u_ram (
            .A_CLK(clk),
            .A_MEN(en),
            .A_WEN(en & we),
            .A_REN(en & ~we),
            .A_ADDR(macro_addr),
            .A_DIN(din[c*MacroW+:MacroW]),
            .A_DLY(1'b1),
            .A_DOUT(dout[c*MacroW+:MacroW]),
            .A_BM(mask[c*MacroW+:MacroW]),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0)
        );
      end else begin : g_256
        RM_IHPSG13_1P_256x64_c2_bm_bist u_ram (
            .A_CLK(clk),
            .A_MEN(en),
            .A_WEN(en & we),
            .A_REN(en & ~we),
            .A_ADDR(macro_addr),
            .A_DIN(din[c*MacroW+:MacroW]),
            .A_DLY(1'b1),
            .A_DOUT(dout[c*MacroW+:MacroW]),
            .A_BM(mask[c*MacroW+:MacroW]),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0)
        );
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    // Read-first model: a write returns no data
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
        end else begin
          array_rdata <= mem[addr];
        end
      end
    end
  end

  // Register the read data after a read
  // The macro takes about 5 ns from clock to data at the slow corner, so with
  // OUT_REG set only a flop sees its output. Data then comes two cycles after
  // the read, in the macro and in the model alike.
  if (OUT_REG) begin : g_out_reg
    logic read_done;

    always_ff @(posedge clk) begin
      read_done <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (read_done) rdata <= array_rdata;
    end
  end else begin : g_out_wire
    assign rdata = array_rdata;
  end

endmodule
