// Tisdale-CJT top level

module tcj_top
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input lanes
    input logic [N_LANES*LANE_W-1:0] rx_data,
    input logic [N_LANES-1:0] rx_valid,
    input logic [N_LANES-1:0] rx_first,
    input logic [N_LANES*16-1:0] rx_crc,

    // Timing
    input logic bx_strobe,
    input logic orbit_marker,
    input logic resync,

    // APB4
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Output lanes
    output logic [OUT_W-1:0] tx_data,
    output logic tx_valid,
    output logic tx_first,
    output logic tx_last,

    output logic irq
);

  // Stop elaboration when the schedule misses the latency target
  if (TOTAL_LAT > LATENCY_LIMIT) begin : g_latency_check
    $error("latency schedule of %0d cycles exceeds D_MIN + 48 = %0d", TOTAL_LAT, LATENCY_LIMIT);
  end

  tcj_timing_if timing ();
  tcj_cfg_if cfg ();
  tcj_status_if status ();
  tcj_ram_if cal_ram ();
  tcj_ram_if jet_ram ();
  tcj_flag_if rx_flag ();
  tcj_flag_if cal_flag ();
  tcj_flag_if jet_flag ();

  tcj_arrival_if arrival ();
  tcj_raw_strip_if raw_strip ();
  tcj_cal_strip_if cal_strip ();
  tcj_cand_if #(.N_SLOT(N_JET_SLOTS)) jet_cand ();
  tcj_cand_if #(.N_SLOT(N_EG_SLOTS)) eg_cand ();
  tcj_cand_if #(.N_SLOT(N_TAU_SLOTS)) tau_cand ();
  tcj_list_if #(.N(N_JET)) jet_list ();
  tcj_list_if #(.N(N_EG)) eg_list ();
  tcj_list_if #(.N(N_TAU)) tau_list ();
  tcj_sums_if sums ();
  tcj_spy_bus_if spy_bus ();
  tcj_spy_lane_if spy_lane ();

  // Registers and configuration
  tcj_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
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
      .cfg(cfg.csr),
      .cal_ram(cal_ram.master),
      .jet_ram(jet_ram.master),
      .status(status.csr),
      .spy(spy_bus.master),
      .irq(irq)
  );

  // Timing, event schedule and records
  tcj_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .bx_strobe(bx_strobe),
      .orbit_marker(orbit_marker),
      .resync(resync),
      .cfg(cfg.ctl),
      .timing(timing.source),
      .status(status.ctl),
      .rx_flag(rx_flag.sink),
      .cal_flag(cal_flag.sink),
      .jet_flag(jet_flag.sink)
  );

  // Input lanes
  tcj_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_data(rx_data),
      .rx_valid(rx_valid),
      .rx_first(rx_first),
      .rx_crc(rx_crc),
      .timing(timing.sink),
      .cfg(cfg.unit),
      .arrival(arrival.source),
      .flag(rx_flag.source),
      .status(status.rx),
      .spy(spy_lane.rx)
  );

  // Reorder into eta strips
  tcj_perm #(
      .LINK_MAP(LINK_MAP)
  ) u_perm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .arrival(arrival.sink),
      .strip(raw_strip.source)
  );

  // Calibration
  tcj_cal u_cal (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.cal),
      .ram(cal_ram.slave),
      .raw(raw_strip.sink),
      .strip(cal_strip.source),
      .flag(cal_flag.source),
      .status(status.cal)
  );

  // Finders
  tcj_jet u_jet (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.jet),
      .ram(jet_ram.slave),
      .strip(cal_strip.sink),
      .cand(jet_cand.source),
      .flag(jet_flag.source),
      .status(status.jet)
  );

  tcj_egc u_egc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .strip(cal_strip.sink),
      .eg(eg_cand.source),
      .tau(tau_cand.source)
  );

  tcj_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .strip(cal_strip.sink),
      .jet(jet_cand.sink),
      .sums(sums.source)
  );

  // Sorters
  tcj_sort #(
      .N_SLOT(N_JET_SLOTS),
      .N_OUT (N_JET)
  ) u_sort_jet (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cand(jet_cand.sink),
      .list(jet_list.source)
  );

  tcj_sort #(
      .N_SLOT(N_EG_SLOTS),
      .N_OUT (N_EG)
  ) u_sort_eg (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cand(eg_cand.sink),
      .list(eg_list.source)
  );

  tcj_sort #(
      .N_SLOT(N_TAU_SLOTS),
      .N_OUT (N_TAU)
  ) u_sort_tau (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .cand(tau_cand.sink),
      .list(tau_list.source)
  );

  // Output framer
  tcj_tx u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .timing(timing.sink),
      .eg(eg_list.sink),
      .tau(tau_list.sink),
      .jet(jet_list.sink),
      .sums(sums.sink),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last)
  );

  // Spy buffers and playback
  tcj_spy u_spy (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .timing(timing.sink),
      .lane(spy_lane.spy),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_first(tx_first),
      .tx_last(tx_last),
      .bus(spy_bus.slave)
  );

endmodule
