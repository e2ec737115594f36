// Reorderer buffer delay line

module tcj_perm_delay
  import tcj_perm_pkg::RAM_MIN_BITS, tcj_perm_pkg::RAM_MIN_ROWS;
#(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  // The RAM holds two words per row, in DEPTH / 2 - 1 rows
  localparam bit UseRam = (DEPTH * WIDTH > RAM_MIN_BITS) && (DEPTH / 2 - 1 >= RAM_MIN_ROWS);

  if (!UseRam) begin : g_flops
    // A shift register needs no pointer and no read mux, and no reset can
    // move its delay. It is packed so that synthesis never takes it for a
    // memory.
    logic [DEPTH-1:0][WIDTH-1:0] entry_q;

    if (DEPTH == 1) begin : g_one
      always_ff @(posedge clk) begin
        entry_q <= din;
      end
    end else begin : g_shift
      always_ff @(posedge clk) begin
        entry_q <= {entry_q[DEPTH-2:0], din};
      end
    end

    assign dout = entry_q[DEPTH-1];

    // Reset only steers the RAM rows
    logic unused_reset;

    assign unused_reset = rst_n ^ clear;

  end else begin : g_ram
    // The single-port RAM alternates a read and a write of two-word rows, so
    // it covers an even delay. An odd depth takes its last cycle in a flop.
    localparam int RamDelay = DEPTH - DEPTH % 2;
    localparam int Rows = RamDelay / 2 - 1;
    localparam int RowBits = (Rows > 1) ? $clog2(Rows) : 1;

    logic [WIDTH-1:0] ram_in;
    logic write_phase;
    logic [RowBits-1:0] row;
    logic [WIDTH-1:0] hold_q;
    logic [2*WIDTH-1:0] rdata;
    logic [2*WIDTH-1:0] pair_q;

    // Skew an odd depth
    if (DEPTH % 2 == 1) begin : g_skew
      logic [WIDTH-1:0] skew_q;

      always_ff @(posedge clk) begin
        skew_q <= din;
      end

      assign ram_in = skew_q;
    end else begin : g_direct
      assign ram_in = din;
    end

    // Read a row, then overwrite it in the next cycle
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        write_phase <= 1'b0;
        row <= '0;
      end else begin
        write_phase <= !write_phase;
        if (write_phase) row <= (row == RowBits'(Rows - 1)) ? '0 : row + 1'b1;
      end
    end

    // Pair words for the write, unpack the read
    always_ff @(posedge clk) begin
      if (!write_phase) hold_q <= ram_in;
      if (write_phase) pair_q <= rdata;
    end

    tcj_ram_sp #(
        .DEPTH(Rows),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .clk(clk),
        .en(1'b1),
        .we(write_phase),
        .addr(row),
        .wdata({ram_in, hold_q}),
        .wmask({(2 * WIDTH) {1'b1}}),
        .rdata(rdata)
    );

    assign dout = write_phase ? pair_q[2*WIDTH-1:WIDTH] : pair_q[WIDTH-1:0];
  end

endmodule
