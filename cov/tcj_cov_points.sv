// Spy, timing and triplication cover points

// Upset of each triplicated register, in the order of the specification's table
module tcj_cov_tmr (
    input logic clk,
    input logic rst_n,
    input logic [20:0] mismatch
);

  default clocking @(posedge clk);
  endclocking

  c_tmr_parity_test :
  cover property (rst_n && mismatch[0]);
  c_tmr_orbit_length :
  cover property (rst_n && mismatch[1]);
  c_tmr_slot :
  cover property (rst_n && mismatch[2]);
  c_tmr_irq_enable :
  cover property (rst_n && mismatch[3]);
  c_tmr_thr_bank0 :
  cover property (rst_n && mismatch[4]);
  c_tmr_thr_bank1 :
  cover property (rst_n && mismatch[5]);
  c_tmr_live_bank :
  cover property (rst_n && mismatch[6]);
  c_tmr_bank_state :
  cover property (rst_n && mismatch[7]);
  c_tmr_arm_orbit :
  cover property (rst_n && mismatch[8]);
  c_tmr_refill_seen :
  cover property (rst_n && mismatch[9]);
  c_tmr_soft_reset :
  cover property (rst_n && mismatch[10]);
  c_tmr_last_bunch :
  cover property (rst_n && mismatch[11]);
  c_tmr_half_bunch :
  cover property (rst_n && mismatch[12]);
  c_tmr_live_slot :
  cover property (rst_n && mismatch[13]);
  c_tmr_spy_lane :
  cover property (rst_n && mismatch[14]);
  c_tmr_spy_cond :
  cover property (rst_n && mismatch[15]);
  c_tmr_spy_cond_orbit :
  cover property (rst_n && mismatch[16]);
  c_tmr_spy_flag_mask :
  cover property (rst_n && mismatch[17]);
  c_tmr_play_cfg :
  cover property (rst_n && mismatch[18]);
  c_tmr_schedule_armed :
  cover property (rst_n && mismatch[19]);
  c_tmr_refill_req :
  cover property (rst_n && mismatch[20]);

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

// Timing pins around rst_n and the strobe
module tcj_cov_timing (
    input logic clk,
    input logic rst_n,
    input logic bx_strobe,
    input logic orbit_marker,
    input logic resync,
    input logic psel,
    input logic penable,
    input logic pready
);

  logic rst_n_before;
  logic released;
  logic done;

  // Mark the first edge with rst_n high and completed transfers
  always_ff @(posedge clk) rst_n_before <= rst_n;
  assign released = rst_n && !rst_n_before;
  assign done = rst_n && psel && penable && pready;

  default clocking @(posedge clk);
  endclocking

  // Pins at the last edge with rst_n low, which the input flops drop
  c_pin_strobe_in_reset :
  cover property (released && $past(bx_strobe));
  c_pin_marker_in_reset :
  cover property (released && $past(bx_strobe && orbit_marker));
  c_pin_resync_in_reset :
  cover property (released && $past(resync));

  // Pins at the first edge with rst_n high, and an access set up there
  c_pin_marker_at_release :
  cover property (released && bx_strobe && orbit_marker);
  c_pin_resync_at_release :
  cover property (released && resync);
  c_apb_after_release :
  cover property (done && $past(released));

  // Resync and marker pins next to the strobe pin
  c_resync_before_strobe :
  cover property (rst_n && bx_strobe && $past(rst_n && resync && !bx_strobe));
  c_resync_with_strobe :
  cover property (rst_n && resync && bx_strobe);
  c_resync_after_strobe :
  cover property (rst_n && resync && !bx_strobe && $past(rst_n && bx_strobe));
  c_marker_off_strobe :
  cover property (rst_n && orbit_marker && !bx_strobe);

endmodule

// Reach each register's mismatch by its path in the specification
bind tcj_top tcj_cov_tmr cov_tmr (
    .clk(clk),
    .rst_n(rst_n),
    .mismatch({
        u_csr.u_cfg.u_tmr_refill_req.mismatch,
        u_csr.u_cfg.u_tmr_schedule_armed.mismatch,
        u_spy.u_play_cfg.mismatch,
        u_spy.u_flag_mask.mismatch,
        u_spy.u_cond_orbit.mismatch,
        u_spy.u_cond.mismatch,
        u_spy.u_lane_select.mismatch,
        u_ctl.u_tmr_slot.mismatch,
        u_ctl.u_tmr_half_bunch.mismatch,
        u_ctl.u_tmr_last_bunch.mismatch,
        u_csr.u_tmr_soft_reset.mismatch,
        u_csr.u_cfg.u_tmr_refill_seen.mismatch,
        u_csr.u_cfg.u_tmr_arm_orbit.mismatch,
        u_csr.u_cfg.u_tmr_bank_state.mismatch,
        u_csr.u_cfg.u_tmr_live_bank.mismatch,
        u_csr.u_cfg.g_bank[1].u_tmr_thr.mismatch,
        u_csr.u_cfg.g_bank[0].u_tmr_thr.mismatch,
        u_csr.u_cfg.u_tmr_irq_enable.mismatch,
        u_csr.u_cfg.u_tmr_slot.mismatch,
        u_csr.u_cfg.u_tmr_orbit_length.mismatch,
        u_csr.u_cfg.u_tmr_parity_test.mismatch
    })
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

bind tcj_top tcj_cov_timing cov_timing (
    .clk(clk),
    .rst_n(rst_n),
    .bx_strobe(bx_strobe),
    .orbit_marker(orbit_marker),
    .resync(resync),
    .psel(psel),
    .penable(penable),
    .pready(pready)
);
