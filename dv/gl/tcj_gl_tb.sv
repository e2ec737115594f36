// Netlist testbench
`timescale 1ns / 1ps

module tcj_gl_tb;

  parameter int LANES = 16;
  parameter int RESET_EDGES = 1;
  parameter int KNOWN_CYCLES = 1000;

  localparam real HalfPeriod = 6.25;
  localparam real SampleDelay = 5.0;
  localparam int ApbTimeout = 16;
  localparam int MaxCycles = 20000;

  // Register addresses and reset values of the specification
  localparam logic [15:0] AddrId = 16'h000;
  localparam logic [15:0] AddrBuild = 16'h004;
  localparam logic [15:0] AddrCtrl = 16'h008;
  localparam logic [15:0] AddrStatus = 16'h00C;
  localparam logic [15:0] AddrOrbitLength = 16'h010;
  localparam logic [15:0] AddrSlot = 16'h014;
  localparam logic [15:0] AddrIrqStatus = 16'h028;
  localparam logic [15:0] AddrIrqEnable = 16'h02C;
  localparam logic [15:0] AddrLaneLocked = 16'h030;
  localparam logic [15:0] AddrTiming = 16'h03C;
  localparam logic [15:0] AddrCntFrames = 16'h058;
  localparam logic [15:0] AddrCntTmr = 16'h05C;
  localparam logic [15:0] AddrThrIdle = 16'h200;
  localparam logic [15:0] AddrThrLive = 16'h240;
  localparam logic [31:0] IdValue = 32'h5443_4A01;
  localparam logic [31:0] OrbitLengthReset = 32'd3564;
  localparam logic [31:0] IrqTmr = 32'h100;
  localparam logic [31:0] IrqAll = 32'h7FF;

  // Threshold reset values, by word
  function automatic logic [31:0] thr_reset(input int word);
    case (word)
      0: return 32'd320;
      1: return 32'd120;
      2: return 32'd128;
      3: return 32'd32;
      4: return 32'd2;
      5: return {8'd0, 8'd26, 16'd256};
      6: return 32'd32;
      default: return {8'd0, 8'd26, 16'd512};
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n;
  logic [64*LANES-1:0] rx_data;
  logic [LANES-1:0] rx_valid;
  logic [LANES-1:0] rx_first;
  logic [16*LANES-1:0] rx_crc;
  logic bx_strobe;
  logic orbit_marker;
  logic resync;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [255:0] tx_data;
  logic tx_valid;
  logic tx_first;
  logic tx_last;
  logic irq;

  string test_name;
  int errors = 0;
  int cycle = 0;
  int reset_edge = -1;
  int release_edge = -1;
  int checked_cycles = 0;
  int frames_seen = 0;
  bit strobes_on = 1'b0;
  bit checking = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  tcj_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_data(rx_data),
      .rx_valid(rx_valid),
      .rx_first(rx_first),
      .rx_crc(rx_crc),
      .bx_strobe(bx_strobe),
      .orbit_marker(orbit_marker),
      .resync(resync),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last),
      .irq(irq)
  );

  // Test for x or z by reduction, because Icarus misreports $isunknown of a concatenation of nets
  function automatic bit unknown(input logic [31:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 12) begin
      $display("CHECK FAILED test=%s edge=%0d: %s", test_name, cycle, what);
    end
  endtask

  // Count edges and run the crossing strobe every second cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("CHECK FAILED test=%s: no end after %0d edges", test_name, MaxCycles);
      $display("FAIL %s", test_name);
      $finish;
    end
  end

  always @(negedge clk) begin
    if (strobes_on) begin
      bx_strobe <= ~bx_strobe;
    end
  end

  // Check the control outputs just before every edge from the reset edge on
  always begin
    @(negedge clk);
    #(SampleDelay);
    if (checking) begin
      checked_cycles++;
      if (unknown({pready, pslverr, tx_valid, tx_first, tx_last, irq})) begin
        fail($sformatf(
             "unknown control output: pready %b pslverr %b tx_valid %b tx_first %b tx_last %b irq %b",
             pready,
             pslverr,
             tx_valid,
             tx_first,
             tx_last,
             irq
             ));
      end
      if (!rst_n && {pready, pslverr, tx_valid, irq} !== 4'b0000) begin
        fail($sformatf(
             "output asserted in reset: pready %b pslverr %b tx_valid %b irq %b", pready, pslverr, tx_valid, irq));
      end
      if (tx_valid === 1'b1 && tx_first === 1'b1) begin
        frames_seen++;
      end
    end
  end

  // Drive one APB transfer from the next falling edge; the setup phase is at the edge after it
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata, output logic [31:0] rdata,
                     output logic error);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #(SampleDelay);
      if (unknown(pready)) begin
        fail($sformatf("pready unknown in the access phase of 0x%03h", addr));
      end
      if (pready === 1'b1) begin
        break;
      end
      waits++;
      if (waits > ApbTimeout) begin
        fail($sformatf("no pready for 0x%03h after %0d wait states", addr, ApbTimeout));
        break;
      end
      @(negedge clk);
    end
    rdata = prdata;
    error = pslverr;
    if (!write && unknown(prdata)) begin
      fail($sformatf("read of 0x%03h returned unknown bits %h", addr, prdata));
    end
    if (unknown(pslverr)) begin
      fail($sformatf("pslverr unknown for 0x%03h", addr));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, addr, 32'h0, rdata, error);
    if (error !== 1'b0) begin
      fail($sformatf("read of 0x%03h answered PSLVERR", addr));
    end else if ((rdata & mask) !== (value & mask)) begin
      fail($sformatf("read of 0x%03h: expected 0x%08h, seen 0x%08h (mask 0x%08h)", addr, value, rdata, mask));
    end
  endtask

  task automatic read_known(input logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    apb(1'b0, addr, 32'h0, rdata, error);
    if (error !== 1'b0) begin
      fail($sformatf("read of 0x%03h answered PSLVERR", addr));
    end
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, value, rdata, error);
    if (error !== 1'b0) begin
      fail($sformatf("write of 0x%08h to 0x%03h answered PSLVERR", value, addr));
    end
  endtask

  // Hold rst_n low from time zero with every register unknown, and release it at a falling edge
  task automatic reset_from_unknown(input bit unknown_inputs);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
    bx_strobe = 1'b0;
    orbit_marker = 1'b0;
    resync = 1'b0;
    rx_valid = '0;
    rx_first = '0;
    rx_data = '0;
    rx_crc = '0;
    if (unknown_inputs) begin
      // The specification ignores lanes and timing inputs in reset, so drive them unknown
      rx_valid = 'x;
      rx_first = 'x;
      rx_data = 'x;
      rx_crc = 'x;
      bx_strobe = 1'bx;
      orbit_marker = 1'bx;
      resync = 1'bx;
      pwrite = 1'bx;
      paddr = 'x;
      pwdata = 'x;
      pstrb = 'x;
      pprot = 'x;
    end
    @(posedge clk);
    reset_edge = cycle;
    checking   = 1'b1;
    repeat (RESET_EDGES - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_edge = cycle + 1;
    bx_strobe = 1'b0;
    orbit_marker = 1'b0;
    resync = 1'b0;
    rx_valid = '0;
    rx_first = '0;
    rx_data = '0;
    rx_crc = '0;
    pwrite = 1'b0;
    paddr = 16'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
    $display("[%s edge %0d] rst_n low at %0d edge(s) from unknown state, released", test_name, cycle, RESET_EDGES);
  endtask

  // Reset known: outputs known through reset, an access at edge R, reset values, then strobes and events
  task automatic test_reset_known();
    logic [31:0] build;
    logic [31:0] timing;
    logic [31:0] frames;
    reset_from_unknown(1'b1);

    // Set up a read of ID at edge R, the first edge with rst_n high
    $display("[%s edge %0d] reading the registers from edge R on", test_name, cycle);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = AddrId;
    @(negedge clk);
    penable = 1'b1;
    #(SampleDelay);
    if (pready !== 1'b1 || prdata !== IdValue || pslverr !== 1'b0) begin
      fail($sformatf("read of ID set up at edge R: pready %b pslverr %b prdata %h", pready, pslverr, prdata));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // Read the reset values
    read_known(AddrBuild, build);
    read_known(AddrTiming, timing);
    $display("[%s edge %0d] BUILD 0x%08h TIMING 0x%08h", test_name, cycle, build, timing);
    expect_read(AddrCtrl, 32'h0);
    expect_read(AddrStatus, 32'h0);
    expect_read(AddrOrbitLength, OrbitLengthReset);
    expect_read(AddrSlot, 32'h0);
    expect_read(AddrIrqStatus, 32'h0);
    expect_read(AddrIrqEnable, 32'h0);
    expect_read(AddrLaneLocked, 32'h0);
    expect_read(AddrCntFrames, 32'h0);
    expect_read(AddrCntTmr, 32'h0);
    for (int i = 0; i < 8; i++) begin
      expect_read(AddrThrIdle + 16'(4 * i), thr_reset(i));
      expect_read(AddrThrLive + 16'(4 * i), thr_reset(i));
    end

    // Run the strobe with idle lanes, so events start and frames leave on unwritten RAM contents
    $display("[%s edge %0d] strobes on, lanes idle, checking outputs for %0d cycles after R", test_name, cycle,
             KNOWN_CYCLES);
    strobes_on = 1'b1;
    while (cycle < release_edge + KNOWN_CYCLES) begin
      @(negedge clk);
      if ((cycle - release_edge) % 250 == 0) begin
        $display("[%s edge %0d] %0d cycles checked, %0d frames seen, %0d errors", test_name, cycle, checked_cycles,
                 frames_seen, errors);
      end
    end

    // Stop the strobe, let the last frame leave and compare the frame count
    strobes_on = 1'b0;
    @(negedge clk);
    bx_strobe = 1'b0;
    repeat (200) @(negedge clk);
    read_known(AddrCntFrames, frames);
    expect_read(AddrStatus, 32'h0);
    $display("[%s edge %0d] CNT_FRAMES %0d, frames seen %0d", test_name, cycle, frames, frames_seen);
    if (frames_seen == 0 || frames !== frames_seen) begin
      fail($sformatf("CNT_FRAMES %0d and %0d frames seen", frames, frames_seen));
    end
    if (checked_cycles < KNOWN_CYCLES) begin
      fail($sformatf("only %0d cycles checked", checked_cycles));
    end
  endtask

  // Upset one copy between edges t and t + 1 by forcing the q net that its flip-flops drive. The force is
  // released after edge t + 1, because a released net takes the flip-flops' value at once, and they load the
  // vote through their D pins at t + 1. The copies therefore differ at edge t + 1 only.
  int upsets = 0;

  `define TCJ_GL_UPSET(COPY, OTHER, VALUE, NAME) \
    begin \
      @(negedge clk); \
      force COPY = VALUE; \
      #(SampleDelay); \
      if (COPY === OTHER) fail({NAME, ": the forced copy equals the others"}); \
      @(negedge clk); \
      release COPY; \
      #(SampleDelay); \
      if (COPY !== OTHER) fail({NAME, ": the copy was not restored at the next edge"}); \
      upsets++; \
      $display("[%s edge %0d] %s: one copy upset for one edge", test_name, cycle, NAME); \
    end

  task automatic expect_tmr_count(input int count, input string name);
    logic [31:0] status;
    repeat (3) @(negedge clk);
    expect_read(AddrCntTmr, 32'(count));
    read_known(AddrIrqStatus, status);
    if (status !== IrqTmr) begin
      fail($sformatf("%s: IRQ_STATUS 0x%08h, expected TMR alone", name, status));
    end
    if (irq !== 1'b1) begin
      fail($sformatf("%s: irq %b with IRQ_STATUS.TMR and IRQ_ENABLE.TMR set", name, irq));
    end
  endtask

  // Triplicated upset: vote, CNT_TMR and IRQ_STATUS.TMR after one copy of three registers is forced
  task automatic test_tmr_upset();
    logic [31:0] status;
    reset_from_unknown(1'b0);
    @(negedge clk);
    expect_read(AddrCntTmr, 32'h0);
    expect_read(AddrIrqStatus, 32'h0);
    expect_read(AddrStatus, 32'h0, 32'h1);
    write_reg(AddrIrqEnable, IrqTmr);
    expect_read(AddrIrqEnable, IrqTmr);
    if (irq !== 1'b0) fail("irq raised before any upset");

    // IRQ_ENABLE, copy 1 inverted
    `TCJ_GL_UPSET(dut.u_csr.u_cfg.u_tmr_irq_enable.\g_copy[1].u_copy .q,
                  dut.u_csr.u_cfg.u_tmr_irq_enable.\g_copy[0].u_copy .q, 11'h6FF, "IRQ_ENABLE copy 1")
    expect_read(AddrIrqEnable, IrqTmr);
    expect_tmr_count(1, "IRQ_ENABLE");

    // Thresholds of the idle bank 1, copy 0 inverted
    write_reg(AddrThrIdle, 32'h1234);
    `TCJ_GL_UPSET(dut.u_csr.u_cfg.\g_bank[1].u_tmr_thr .\g_copy[0].u_copy .q,
                  dut.u_csr.u_cfg.\g_bank[1].u_tmr_thr .\g_copy[2].u_copy .q,
                  ~dut.u_csr.u_cfg.\g_bank[1].u_tmr_thr .\g_copy[2].u_copy .q, "bank 1 thresholds copy 0")
    expect_read(AddrThrIdle, 32'h1234);
    for (int i = 1; i < 8; i++) begin
      expect_read(AddrThrIdle + 16'(4 * i), thr_reset(i));
    end
    expect_read(AddrThrLive, thr_reset(0));
    expect_tmr_count(2, "thresholds");

    // ORBIT_LENGTH, copy 2 inverted, and the live SLOT copy in the timing unit
    `TCJ_GL_UPSET(dut.u_csr.u_cfg.u_tmr_orbit_length.\g_copy[2].u_copy .q,
                  dut.u_csr.u_cfg.u_tmr_orbit_length.\g_copy[1].u_copy .q, ~12'(OrbitLengthReset),
                  "ORBIT_LENGTH copy 2")
    expect_read(AddrOrbitLength, OrbitLengthReset);
    expect_tmr_count(3, "ORBIT_LENGTH");
    `TCJ_GL_UPSET(dut.u_ctl.u_tmr_slot.\g_copy[0].u_copy .q, dut.u_ctl.u_tmr_slot.\g_copy[1].u_copy .q,
                  ~dut.u_ctl.u_tmr_slot.\g_copy[1].u_copy .q, "live SLOT copy 0")
    expect_tmr_count(4, "live SLOT");

    // Clear TMR and see irq fall
    write_reg(AddrIrqStatus, IrqTmr);
    repeat (2) @(negedge clk);
    read_known(AddrIrqStatus, status);
    if (status !== 32'h0 || irq !== 1'b0) begin
      fail($sformatf("IRQ_STATUS 0x%08h and irq %b after the TMR bit was cleared", status, irq));
    end
    expect_read(AddrCntTmr, 32'd4);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "none";
    end
    $display("[%s] netlist testbench, %0d lanes", test_name, LANES);
    if (test_name == "reset_known") begin
      test_reset_known();
    end else if (test_name == "tmr_upset") begin
      test_tmr_upset();
    end else begin
      $display("usage: +test=reset_known or +test=tmr_upset");
      fail("unknown test");
    end
    $display("[%s edge %0d] %0d cycles checked from the reset edge, %0d errors", test_name, cycle, checked_cycles,
             errors);
    $display("%s %s", errors == 0 ? "PASS" : "FAIL", test_name);
    $finish;
  end

endmodule
