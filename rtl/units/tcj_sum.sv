// Energy sums

module tcj_sum
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_cal_strip_if.sink strip,
    tcj_cand_if.sink jet,
    tcj_sums_if.source sums
);

  localparam int VecW = 44;
  localparam int MetShift = 19;
  localparam int MhtShift = 15;

  // Cycles from the strip or centre sample edge to the CORDIC entry edge
  localparam int MetFeed = SUM_MET_FEED;
  localparam int MhtFeed = SUM_MHT_FEED;
  localparam int MhtEntry = JET_LAT + MhtFeed;
  localparam int MetPadNeed = MhtEntry - MetFeed - N_ETA + 1;
  localparam int MetPad = (MetPadNeed > 0) ? MetPadNeed : 0;
  localparam int MetEntry = MetFeed + MetPad;

  // MHT leaves through the CORDIC and one output register
  if (MhtFeed + CORDIC_LAT + 1 != MHT_LAT) begin : g_check_mht_lat
    $error("tcj_sum MHT latency %0d differs from MHT_LAT", MhtFeed + CORDIC_LAT + 1);
  end

  // Both requests of one event, and those of neighbouring events, enter
  // the shared CORDIC on different edges
  if (MhtEntry - MetEntry <= 0 || MhtEntry - MetEntry >= N_ETA) begin : g_check_entry
    $error("tcj_sum CORDIC entries %0d and %0d collide", MetEntry, MhtEntry);
  end

  // Held sums must outlive the next event's request
  if (MetEntry + CORDIC_LAT > N_ETA + MetFeed - 1 || MhtFeed + CORDIC_LAT >= N_ETA + MhtFeed - 1)
  begin : g_check_hold
    $error("tcj_sum holding registers are too shallow for N_ETA %0d", N_ETA);
  end

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Total ET and the missing ET vector
  logic met_req;
  logic [TAG_W-1:0] met_req_tag;
  logic [VecW-1:0] met_ax;
  logic [VecW-1:0] met_ay;
  logic met_xneg;
  logic met_yneg;
  logic [SUM_ET_W-1:0] et_total;
  logic et_sat;

  tcj_sum_met #(
      .VEC_W(VecW)
  ) u_met (
      .clk        (clk),
      .clear      (clear),
      .strip_valid(strip.valid),
      .strip_first(strip.first),
      .strip_last (strip.last),
      .strip_tag  (strip.tag),
      .strip_tower(strip.tower),
      .req_valid  (met_req),
      .req_tag    (met_req_tag),
      .req_ax     (met_ax),
      .req_ay     (met_ay),
      .req_xneg   (met_xneg),
      .req_yneg   (met_yneg),
      .et_total   (et_total),
      .et_sat     (et_sat)
  );

  // HT and the missing HT vector
  logic mht_req;
  logic [1:0] mht_pick;
  logic [TAG_W-1:0] mht_req_tag;
  logic [VecW-1:0] mht_ax;
  logic [VecW-1:0] mht_ay;
  logic mht_xneg;
  logic mht_yneg;
  logic [SUM_HT_W-1:0] ht;
  logic ht_sat;

  tcj_sum_mht #(
      .VEC_W(VecW)
  ) u_mht (
      .clk      (clk),
      .clear    (clear),
      .thr      (cfg.thr),
      .jet_valid(jet.valid),
      .jet_first(jet.first),
      .jet_last (jet.last),
      .jet_tag  (jet.tag),
      .jet_bank (jet.bank),
      .jet_slot (jet.slot),
      .req_valid(mht_req),
      .req_pick (mht_pick),
      .req_tag  (mht_req_tag),
      .req_ax   (mht_ax),
      .req_ay   (mht_ay),
      .req_xneg (mht_xneg),
      .req_yneg (mht_yneg),
      .ht       (ht),
      .ht_sat   (ht_sat)
  );

  // Delay the MET request where the entries would otherwise collide
  logic met_go;

  if (MetPad == 0) begin : g_no_pad
    assign met_go = met_req;
  end else begin : g_pad
    logic [MetPad-1:0] delay;

    always_ff @(posedge clk) begin
      if (clear) begin
        delay <= '0;
      end else begin
        delay <= {delay[MetPad-2:0], met_req};
      end
    end

    assign met_go = delay[MetPad-1];
  end

  // Shared CORDIC. It takes both requests and selects between them in its
  // first stage, because a select here would put a path from u_mht through
  // this logic into u_cordic in one cycle.
  logic cordic_valid;
  logic cordic_kind;
  logic [TAG_W-1:0] cordic_tag;
  logic [MISS_W-1:0] cordic_mag;
  logic [ANGLE_W-1:0] cordic_angle;

  tcj_cordic #(
      .IN_W     (VecW),
      .MET_SHIFT(MetShift),
      .MHT_SHIFT(MhtShift)
  ) u_cordic (
      .clk      (clk),
      .clear    (clear),
      .met_valid(met_go),
      .met_tag  (met_req_tag),
      .met_ax   (met_ax),
      .met_ay   (met_ay),
      .met_xneg (met_xneg),
      .met_yneg (met_yneg),
      .mht_valid(mht_req),
      .mht_pick (mht_pick),
      .mht_tag  (mht_req_tag),
      .mht_ax   (mht_ax),
      .mht_ay   (mht_ay),
      .mht_xneg (mht_xneg),
      .mht_yneg (mht_yneg),
      .out_valid(cordic_valid),
      .out_kind (cordic_kind),
      .out_tag  (cordic_tag),
      .out_mag  (cordic_mag),
      .out_angle(cordic_angle)
  );

  // Output groups
  logic met_valid;
  logic mht_valid;

  always_ff @(posedge clk) begin
    if (clear) begin
      met_valid <= 1'b0;
      mht_valid <= 1'b0;
    end else begin
      met_valid <= cordic_valid && !cordic_kind;
      mht_valid <= cordic_valid && cordic_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (cordic_valid && !cordic_kind) begin
      sums.met_tag <= cordic_tag;
      sums.et_total <= et_total;
      sums.et_sat <= et_sat;
      sums.met <= cordic_mag;
      sums.met_phi <= cordic_angle;
    end
    if (cordic_valid && cordic_kind) begin
      sums.mht_tag <= cordic_tag;
      sums.ht <= ht;
      sums.ht_sat <= ht_sat;
      sums.mht <= cordic_mag;
      sums.mht_phi <= cordic_angle;
    end
  end

  assign sums.met_valid = met_valid;
  assign sums.mht_valid = mht_valid;

endmodule
