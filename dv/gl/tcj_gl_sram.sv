// Single-port SRAM macro model

module tcj_gl_sram #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input logic clk,
    input logic men,
    input logic wen,
    input logic ren,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] din,
    input logic [WIDTH-1:0] bm,
    input logic dly,
    input logic bist_en,
    output logic [WIDTH-1:0] dout
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] merged;
  logic idle;
  logic write;
  logic read;
  logic port_ok;

  // Decode the access; every unknown control counts as neither idle nor a known access
  assign merged = (memory[addr] & ~bm) | (din & bm);
  assign port_ok = (dly === 1'b1) && (bist_en === 1'b0);
  assign idle = (bist_en === 1'b0) && ((men === 1'b0) || ((wen === 1'b0) && (ren === 1'b0)));
  assign write = port_ok && (men === 1'b1) && (wen === 1'b1) && ((ren === 1'b0) || (ren === 1'b1)) && (^addr !== 1'bx);
  assign read = port_ok && (men === 1'b1) && (wen === 1'b0) && (ren === 1'b1);

  // Write through the bit mask, or read; a plain write leaves the output as it was
  always @(posedge clk) begin
    if (idle) begin
    end else if (write) begin
      memory[addr] <= merged;
      if (ren === 1'b1) begin
        dout <= merged;
      end
    end else if (read) begin
      dout <= memory[addr];
    end else begin
      // Treat an unknown enable, address, A_DLY or BIST select as a lost access that may have written
      dout <= 'x;
      if (wen !== 1'b0) begin
        if (^addr === 1'bx) begin
          for (int row = 0; row < DEPTH; row++) begin
            memory[row] <= 'x;
          end
        end else begin
          memory[addr] <= 'x;
        end
      end
    end
  end

endmodule
