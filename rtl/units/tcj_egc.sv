// e/gamma and tau clusterer

module tcj_egc
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tcj_cfg_if.unit cfg,
    tcj_cal_strip_if.sink strip,
    tcj_cand_if.source eg,
    tcj_cand_if.source tau
);

  localparam int Slots = N_PHI / 2;
  localparam int Centre = 2;
  localparam int Depth = Centre + 4;

  // Strip sampled at S, window of centre c complete when strip c+2 is in,
  // one stage of seeds, one of cluster members, two of cluster trees, three of
  // margin and rounding, one of output
  localparam int Latency = Centre + 9;
  localparam int IsoStage = Centre + 4;

  if (Latency != EGC_LAT) begin : g_check_lat
    $error("tcj_egc latency %0d differs from EGC_LAT", Latency);
  end

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Strip markers from the input to the output, newest strip in entry 0
  logic [Latency-1:0] mark_valid;
  logic [Latency-1:0] mark_first;
  logic [Latency-1:0] mark_last;
  logic [Latency-1:0][ETA_BITS-1:0] mark_eta;
  logic [Latency-1:0][TAG_W-1:0] mark_tag;
  logic [Latency-1:0] mark_bank;

  always_ff @(posedge clk) begin
    if (clear) begin
      mark_valid <= '0;
    end else begin
      mark_valid <= {mark_valid[Latency-2:0], strip.valid};
    end
  end

  always_ff @(posedge clk) begin
    mark_first <= {mark_first[Latency-2:0], strip.first};
    mark_last  <= {mark_last[Latency-2:0], strip.last};
    mark_eta   <= {mark_eta[Latency-2:0], strip.eta};
    mark_tag   <= {mark_tag[Latency-2:0], strip.tag};
    mark_bank  <= {mark_bank[Latency-2:0], strip.bank};
  end

  // Tower shift register. Entries 0..4 hold the centre's window at the seed
  // stage, entries 3..5 its cluster rows two edges later.
  logic [Depth-1:0][N_PHI-1:0][CET_W-1:0] sr_et;
  logic [Depth-1:0][N_PHI-1:0] sr_sat;
  logic [Centre+1:0][N_PHI-1:0] sr_em;
  logic [N_PHI-1:0][HOE_W-1:0] sr_hoe;

  always_ff @(posedge clk) begin
    for (int k = Depth - 1; k > 0; k--) begin
      sr_et[k]  <= sr_et[k-1];
      sr_sat[k] <= sr_sat[k-1];
    end
    for (int k = Centre + 1; k > 0; k--) sr_em[k] <= sr_em[k-1];
    for (int p = 0; p < N_PHI; p++) begin
      sr_et[0][p]  <= strip.tower[p].et;
      sr_sat[0][p] <= strip.tower[p].sat;
      sr_em[0][p]  <= strip.tower[p].em;
      sr_hoe[p]    <= strip.tower[p].hoe;
    end
  end

  // Test each tower once, as its strip leaves entry 0, against its own bank.
  // Rows of another event are masked later, so the bank always matches. The
  // bank's thresholds are registered with the strip, so that no bank select
  // sits ahead of the compares.
  logic [15:0] eg_clus_thr;
  logic [15:0] tau_clus_thr;
  logic [HOE_W-1:0] hoe_max;
  logic shape_en;
  logic [Centre+1:1][N_PHI-1:0] sr_in_eg;
  logic [Centre+1:1][N_PHI-1:0] sr_in_tau;
  logic [Centre+1:1][N_PHI-1:0] sr_eg_pass;

  always_ff @(posedge clk) begin
    eg_clus_thr <= cfg.thr[strip.bank].eg_clus_thr;
    tau_clus_thr <= cfg.thr[strip.bank].tau_clus_thr;
    hoe_max <= cfg.thr[strip.bank].eg_hoe_max;
    shape_en <= cfg.thr[strip.bank].eg_shape_en;
  end

  always_ff @(posedge clk) begin
    for (int k = Centre + 1; k > 1; k--) begin
      sr_in_eg[k]   <= sr_in_eg[k-1];
      sr_in_tau[k]  <= sr_in_tau[k-1];
      sr_eg_pass[k] <= sr_eg_pass[k-1];
    end
    for (int p = 0; p < N_PHI; p++) begin
      sr_in_eg[1][p]   <= 16'(sr_et[0][p]) >= eg_clus_thr;
      sr_in_tau[1][p]  <= 16'(sr_et[0][p]) >= tau_clus_thr;
      sr_eg_pass[1][p] <= sr_hoe[p] <= hoe_max && (sr_em[0][p] || !shape_en);
    end
  end

  // Rows -2..2 of the centre that belong to its event. The masks are formed one
  // edge ahead and registered, because each drives a whole strip of towers. The
  // lower rows' sums start one edge before the seed stage.
  logic [4:0] row_live_next;
  logic [3:0] lower_live_next;
  logic [4:0] row_live;
  logic [3:0] lower_live;

  assign row_live_next[2]   = mark_valid[Centre-1];
  assign row_live_next[3]   = row_live_next[2] && mark_valid[Centre-2] && !mark_last[Centre-1];
  assign row_live_next[4]   = row_live_next[3] && strip.valid && !mark_last[Centre-2];
  assign row_live_next[1]   = row_live_next[2] && mark_valid[Centre] && !mark_first[Centre-1];
  assign row_live_next[0]   = row_live_next[1] && mark_valid[Centre+1] && !mark_first[Centre];

  assign lower_live_next[2] = mark_valid[Centre-2];
  assign lower_live_next[3] = lower_live_next[2] && strip.valid && !mark_last[Centre-2];
  assign lower_live_next[1] = lower_live_next[2] && mark_valid[Centre-1] && !mark_first[Centre-2];
  assign lower_live_next[0] = lower_live_next[1] && mark_valid[Centre] && !mark_first[Centre-1];

  always_ff @(posedge clk) begin
    if (clear) begin
      row_live   <= '0;
      lower_live <= '0;
    end else begin
      row_live   <= row_live_next;
      lower_live <= lower_live_next;
    end
  end

  // Window rows for the box sums
  logic [3:0][N_PHI-1:0][CET_W-1:0] box_lower;
  logic [N_PHI-1:0][CET_W-1:0] box_upper;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      box_lower[r] = lower_live[r] ? sr_et[Centre+1-r] : '0;
    end
    box_upper = row_live[4] ? sr_et[0] : '0;
  end

  // Compare each centre tower, one edge before its seed stage, with its
  // right neighbour, with the three towers above it in eta and with the seed
  // threshold. Every pair is compared once, for order and for equality, so
  // that both sides of the pair can take a non-strict test from one compare.
  // The centre after this one reads the second set, delayed, as its lower row.
  logic [15:0] seed_thr;
  logic [N_PHI-1:0] right_ge;
  logic [N_PHI-1:0] right_eq;
  logic [N_PHI-1:0][2:0] upper_ge;
  logic [N_PHI-1:0][2:0] upper_eq;
  logic [N_PHI-1:0][2:0] lower_above;
  logic [N_PHI-1:0] above_thr;

  // Select the seed threshold one edge ahead of the compares
  always_ff @(posedge clk) begin
    seed_thr <= cfg.thr[mark_bank[Centre-2]].eg_seed_thr;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < N_PHI; p++) begin
      right_ge[p]  <= sr_et[Centre-1][p] >= sr_et[Centre-1][(p+1)%N_PHI];
      right_eq[p]  <= sr_et[Centre-1][p] == sr_et[Centre-1][(p+1)%N_PHI];
      above_thr[p] <= (sr_et[Centre-1][p] != '0) && (16'(sr_et[Centre-1][p]) >= seed_thr);
      for (int d = 0; d < 3; d++) begin
        upper_ge[p][d] <= sr_et[Centre-1][p] >= sr_et[Centre-2][(p+N_PHI+d-1)%N_PHI];
        upper_eq[p][d] <= sr_et[Centre-1][p] == sr_et[Centre-2][(p+N_PHI+d-1)%N_PHI];
      end
    end
    lower_above <= upper_ge & ~upper_eq;
  end

  // Find the peaks, at least every tower of their 3 x 3 window
  logic [N_PHI-1:0] peak;

  always_comb begin
    int left;
    int right;
    for (int p = 0; p < N_PHI; p++) begin
      left = (p + N_PHI - 1) % N_PHI;
      right = (p + 1) % N_PHI;
      peak[p] = row_live[2] && above_thr[p]
          && right_ge[p] && (!right_ge[left] || right_eq[left])
          && (!row_live[3] || &upper_ge[p])
          && (!row_live[1]
              || !(lower_above[left][2] || lower_above[p][1] || lower_above[right][0]));
    end
  end

  // Give each slot one peak, the even phi when both are peaks
  logic [Slots-1:0][1:0] slot_peak;

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      slot_peak[j][0] = peak[2*j];
      slot_peak[j][1] = peak[2*j+1] && !peak[2*j];
    end
  end

  // Stage 1
  logic [3:1][N_PHI-1:0] s1_in_eg;
  logic [3:1][N_PHI-1:0] s1_in_tau;

  always_ff @(posedge clk) begin
    for (int r = 1; r <= 3; r++) begin
      s1_in_eg[r]  <= sr_in_eg[Centre+2-r] & {N_PHI{row_live[r]}};
      s1_in_tau[r] <= sr_in_tau[Centre+2-r] & {N_PHI{row_live[r]}};
    end
  end

  // Window box sums, shared by every slot
  logic [Slots-1:0] slot_odd_peak;
  logic [Slots-1:0][1:0][EGC_BOX5_W-1:0] box5;
  logic [Slots-1:0][1:0][EGC_BOX7_W-1:0] box7;

  always_comb begin
    for (int j = 0; j < Slots; j++) slot_odd_peak[j] = slot_peak[j][1];
  end

  tcj_egc_box u_box (
      .clk  (clk),
      .lower(box_lower),
      .upper(box_upper),
      .odd  (slot_odd_peak),
      .box5 (box5),
      .box7 (box7)
  );

  // Isolation thresholds one edge before the slots' margin stage
  logic [15:0] eg_iso_base;
  logic [ 7:0] eg_iso_slope;
  logic [15:0] tau_iso_base;
  logic [ 7:0] tau_iso_slope;

  assign eg_iso_base   = cfg.thr[mark_bank[IsoStage-1]].eg_iso_base;
  assign eg_iso_slope  = cfg.thr[mark_bank[IsoStage-1]].eg_iso_slope;
  assign tau_iso_base  = cfg.thr[mark_bank[IsoStage-1]].tau_iso_base;
  assign tau_iso_slope = cfg.thr[mark_bank[IsoStage-1]].tau_iso_slope;

  // Slots: object of the peak at phi 2j or 2j+1
  logic [Slots-1:0] slot_eg_valid;
  logic [Slots-1:0] slot_em;
  logic [Slots-1:0][OBJ_ET_W-1:0] slot_eg_et;
  logic [Slots-1:0] slot_eg_iso;
  logic [Slots-1:0] slot_eg_sat;
  logic [Slots-1:0][OBJ_ET_W-1:0] slot_tau_et;
  logic [Slots-1:0] slot_tau_iso;
  logic [Slots-1:0] slot_tau_sat;

  for (genvar j = 0; j < Slots; j++) begin : g_slot
    logic [3:1][6:1][CET_W-1:0] win_et;
    logic [3:1][6:1] win_sat;
    logic [3:1][6:1] win_in_eg;
    logic [3:1][6:1] win_in_tau;

    // Rows -1..1 of the centre, columns phi 2j-2 .. 2j+3. The tower tests are
    // read one entry and the towers two entries further down.
    always_comb begin
      int p;
      for (int k = 1; k <= 6; k++) begin
        p = (2 * j - 3 + k + N_PHI) % N_PHI;
        for (int r = 1; r <= 3; r++) begin
          win_et[r][k] = sr_et[Centre+4-r][p];
          win_sat[r][k] = sr_sat[Centre+4-r][p];
          win_in_eg[r][k] = s1_in_eg[r][p];
          win_in_tau[r][k] = s1_in_tau[r][p];
        end
      end
    end

    tcj_egc_slot u_slot (
        .clk          (clk),
        .seed         (slot_peak[j]),
        .eg_pass      (sr_eg_pass[Centre+1][2*j+1:2*j]),
        .em           (sr_em[Centre+1][2*j+1:2*j]),
        .et           (win_et),
        .sat          (win_sat),
        .in_eg        (win_in_eg),
        .in_tau       (win_in_tau),
        .box5         (box5[j]),
        .box7         (box7[j]),
        .eg_iso_base  (eg_iso_base),
        .eg_iso_slope (eg_iso_slope),
        .tau_iso_base (tau_iso_base),
        .tau_iso_slope(tau_iso_slope),
        .out_eg_valid (slot_eg_valid[j]),
        .out_em       (slot_em[j]),
        .out_eg_et    (slot_eg_et[j]),
        .out_eg_iso   (slot_eg_iso[j]),
        .out_eg_sat   (slot_eg_sat[j]),
        .out_tau_et   (slot_tau_et[j]),
        .out_tau_iso  (slot_tau_iso[j]),
        .out_tau_sat  (slot_tau_sat[j])
    );
  end

  // Pack each slot's objects for the plateau tracker. The e/gamma fields of a
  // slot that failed the cuts are zeroed here, so the outputs only gate the
  // seed position.
  typedef struct packed {
    logic eg_valid;
    logic [OBJ_ET_W-1:0] eg_et;
    logic [OBJ_QUAL_W-1:0] eg_quality;
    logic [OBJ_ET_W-1:0] tau_et;
    logic [OBJ_QUAL_W-1:0] tau_quality;
  } group_t;

  localparam int GroupW = $bits(group_t);

  group_t [Slots-1:0] group_obj;

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      group_obj[j] = '0;
      if (slot_eg_valid[j]) begin
        group_obj[j].eg_valid = 1'b1;
        group_obj[j].eg_et = slot_eg_et[j];
        group_obj[j].eg_quality[QUAL_EG_ISO] = slot_eg_iso[j];
        group_obj[j].eg_quality[QUAL_EG_EM] = slot_em[j];
        group_obj[j].eg_quality[QUAL_EG_SAT] = slot_eg_sat[j];
      end
      group_obj[j].tau_et = slot_tau_et[j];
      group_obj[j].tau_quality[QUAL_EG_ISO] = slot_tau_iso[j];
      group_obj[j].tau_quality[QUAL_EG_SAT] = slot_tau_sat[j];
    end
  end

  // Register the peaks for the tracker, in step with the markers of entry
  // PeakStage. The tracker registers the group objects of the same strip
  // PlateauDelay - 1 edges later and sends its lanes one edge after that.
  localparam int PeakStage = Centre + 1;
  localparam int PlateauDelay = Latency - 1 - PeakStage;

  logic [N_PHI-1:0] peak_q;

  always_ff @(posedge clk) begin
    peak_q <= peak;
  end

  // Keep one seed per plateau and emit it where the plateau closes
  logic [Slots-1:0] lane_valid;
  logic [Slots-1:0][ETA_BITS-1:0] lane_eta;
  logic [Slots-1:0][PHI_BITS-1:0] lane_phi;
  group_t [Slots-1:0] lane_obj;

  tcj_plateau #(
      .HALF      (1),
      .GROUP_COLS(2),
      .PAY_W     (GroupW),
      .DELAY     (PlateauDelay)
  ) u_plateau (
      .clk       (clk),
      .clear     (clear),
      .peak_valid(mark_valid[PeakStage]),
      .peak_first(mark_first[PeakStage]),
      .peak_last (mark_last[PeakStage]),
      .peak_eta  (mark_eta[PeakStage]),
      .peak      (peak_q),
      .pay       (group_obj),
      .lane_valid(lane_valid),
      .lane_eta  (lane_eta),
      .lane_phi  (lane_phi),
      .lane_pay  (lane_obj)
  );

  // Drive the slots from the lanes. A lane of no plateau is zero, so only the
  // e/gamma position needs a gate.
  slot_t [Slots-1:0] eg_slot;
  slot_t [Slots-1:0] tau_slot;

  always_comb begin
    for (int u = 0; u < Slots; u++) begin
      tau_slot[u] = '0;
      tau_slot[u].valid = lane_valid[u];
      tau_slot[u].obj.et = lane_obj[u].tau_et;
      tau_slot[u].obj.eta = OBJ_ETA_W'(lane_eta[u]);
      tau_slot[u].obj.phi = OBJ_PHI_W'(lane_phi[u]);
      tau_slot[u].obj.quality = lane_obj[u].tau_quality;

      eg_slot[u] = '0;
      eg_slot[u].valid = lane_obj[u].eg_valid;
      eg_slot[u].obj.et = lane_obj[u].eg_et;
      eg_slot[u].obj.quality = lane_obj[u].eg_quality;
      if (lane_obj[u].eg_valid) begin
        eg_slot[u].obj.eta = OBJ_ETA_W'(lane_eta[u]);
        eg_slot[u].obj.phi = OBJ_PHI_W'(lane_phi[u]);
      end
    end
  end

  assign eg.valid   = mark_valid[Latency-1];
  assign eg.first   = mark_first[Latency-1];
  assign eg.last    = mark_last[Latency-1];
  assign eg.centre  = mark_eta[Latency-1];
  assign eg.tag     = mark_tag[Latency-1];
  assign eg.bank    = mark_bank[Latency-1];
  assign eg.slot    = eg_slot;

  assign tau.valid  = mark_valid[Latency-1];
  assign tau.first  = mark_first[Latency-1];
  assign tau.last   = mark_last[Latency-1];
  assign tau.centre = mark_eta[Latency-1];
  assign tau.tag    = mark_tag[Latency-1];
  assign tau.bank   = mark_bank[Latency-1];
  assign tau.slot   = tau_slot;

endmodule
