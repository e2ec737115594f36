// Spy and triplication cover points

// Upset of one triplicated register, one point per instance
module tcj_cov_tmr (
    input logic clk,
    input logic rst_n,
    input logic mismatch
);

  c_tmr_upset :
  cover property (@(posedge clk) rst_n && mismatch);

endmodule

// Spy commands, states and triplication reports as seen on the APB pins
module tcj_cov_spy (
    input logic clk,
    input logic rst_n,
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  localparam logic [15:0] AddrIrqStatus = 16'h0028;
  localparam logic [15:0] AddrCntTmr = 16'h005C;
  localparam logic [15:0] AddrSpyCtrl = 16'h3000;
  localparam logic [15:0] AddrSpyStatus = 16'h3004;
  localparam logic [15:0] AddrPlayCtrl = 16'h3018;

  logic done;
  logic served;
  logic refused;

  // Decode completed transfers
  assign done = rst_n && psel && penable && pready;
  assign served = done && !pslverr;
  assign refused = done && pslverr;

  default clocking @(posedge clk);
  endclocking

  // Arming
  c_spy_arm :
  cover property (served && pwrite && paddr == AddrSpyCtrl && pwdata[2:0] == 3'b001);
  c_spy_arm_frame :
  cover property (served && pwrite && paddr == AddrSpyCtrl && pwdata[2:0] == 3'b100);
  c_spy_arm_refused :
  cover property (refused && pwrite && paddr == AddrSpyCtrl && pwdata[0]);
  c_spy_arm_frame_refused :
  cover property (refused && pwrite && paddr == AddrSpyCtrl && pwdata[2:0] == 3'b100);
  c_spy_read_armed :
  cover property (served && !pwrite && paddr == AddrSpyStatus && prdata[0]);
  c_spy_read_frame_only_armed :
  cover property (served && !pwrite && paddr == AddrSpyStatus && prdata[0] && prdata[4]);

  // Freeze
  c_spy_freeze_request :
  cover property (served && pwrite && paddr == AddrSpyCtrl && pwdata[2:0] == 3'b010);
  c_spy_freeze_refused :
  cover property (refused && pwrite && paddr == AddrSpyCtrl && pwdata[2:0] == 3'b010);
  c_spy_read_frozen_held :
  cover property (served && !pwrite && paddr == AddrSpyStatus && prdata[1] && prdata[2]);
  c_irq_spy_frozen :
  cover property (served && !pwrite && paddr == AddrIrqStatus && prdata[9]);

  // Playback
  c_play_start :
  cover property (served && pwrite && paddr == AddrPlayCtrl && pwdata[1:0] == 2'b01);
  c_play_stop :
  cover property (served && pwrite && paddr == AddrPlayCtrl && pwdata[1:0] == 2'b10);
  c_play_start_refused :
  cover property (refused && pwrite && paddr == AddrPlayCtrl && pwdata[1:0] == 2'b01);
  c_spy_read_playing :
  cover property (served && !pwrite && paddr == AddrSpyStatus && prdata[3]);
  c_irq_play_done :
  cover property (served && !pwrite && paddr == AddrIrqStatus && prdata[10]);

  // Triplication reports
  c_cnt_tmr_read :
  cover property (served && !pwrite && paddr == AddrCntTmr && prdata != '0);
  c_irq_tmr :
  cover property (served && !pwrite && paddr == AddrIrqStatus && prdata[8]);

endmodule

bind tcj_tmr tcj_cov_tmr cov_tmr (
    .clk(clk),
    .rst_n(rst_n),
    .mismatch(mismatch)
);

bind tcj_top tcj_cov_spy cov_spy (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
);
