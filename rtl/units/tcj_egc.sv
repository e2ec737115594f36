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
  localparam int Depth = 6;
  localparam int Centre = 2;

  // Strip sampled at S, window of centre c complete when strip c+2 is in,
  // one stage of seeds, two of cluster trees, three of margin and rounding, one of output
  localparam int Latency = Centre + 8;

  if (Latency != EGC_LAT) begin : g_check_lat
    $error("tcj_egc latency %0d differs from EGC_LAT", Latency);
  end

  logic clear;

  assign clear = !rst_n || cfg.soft_rst;

  // Strip shift register, newest strip in entry 0
  logic [Depth-1:0] sr_valid;
  logic [Depth-1:0] sr_first;
  logic [Depth-1:0] sr_last;
  logic [Depth-1:0][ETA_BITS-1:0] sr_eta;
  logic [Depth-1:0][TAG_W-1:0] sr_tag;
  logic [Depth-1:0] sr_bank;
  logic [Depth-1:0][N_PHI-1:0][CET_W-1:0] sr_et;
  logic [Depth-1:0][N_PHI-1:0] sr_sat;
  logic [Centre:0][N_PHI-1:0] sr_em;
  logic [Centre:0][N_PHI-1:0][HOE_W-1:0] sr_hoe;

  always_ff @(posedge clk) begin
    if (clear) begin
      sr_valid <= '0;
    end else begin
      sr_valid <= {sr_valid[Depth-2:0], strip.valid};
    end
  end

  always_ff @(posedge clk) begin
    sr_first <= {sr_first[Depth-2:0], strip.first};
    sr_last  <= {sr_last[Depth-2:0], strip.last};
    sr_eta   <= {sr_eta[Depth-2:0], strip.eta};
    sr_tag   <= {sr_tag[Depth-2:0], strip.tag};
    sr_bank  <= {sr_bank[Depth-2:0], strip.bank};
    for (int k = Depth - 1; k > 0; k--) begin
      sr_et[k]  <= sr_et[k-1];
      sr_sat[k] <= sr_sat[k-1];
    end
    for (int k = Centre; k > 0; k--) begin
      sr_em[k]  <= sr_em[k-1];
      sr_hoe[k] <= sr_hoe[k-1];
    end
    for (int p = 0; p < N_PHI; p++) begin
      sr_et[0][p]  <= strip.tower[p].et;
      sr_sat[0][p] <= strip.tower[p].sat;
      sr_em[0][p]  <= strip.tower[p].em;
      sr_hoe[0][p] <= strip.tower[p].hoe;
    end
  end

  // Window rows -2..2 that belong to the centre's event
  logic [4:0] row_live;

  assign row_live[2] = sr_valid[Centre];
  assign row_live[3] = sr_valid[Centre] && sr_valid[Centre-1] && !sr_last[Centre];
  assign row_live[4] = row_live[3] && sr_valid[Centre-2] && !sr_last[Centre-1];
  assign row_live[1] = sr_valid[Centre] && sr_valid[Centre+1] && !sr_first[Centre];
  assign row_live[0] = row_live[1] && sr_valid[Centre+2] && !sr_first[Centre+1];

  logic [4:0][N_PHI-1:0][CET_W-1:0] row_et;

  always_comb begin
    for (int r = 0; r < 5; r++) begin
      row_et[r] = row_live[r] ? sr_et[Centre+2-r] : '0;
    end
  end

  // Seeds: strictly above the lower row and the left neighbour, at least
  // the upper row and the right neighbour. A strip of equal towers seeds
  // at phi 0, where the left tie counts as beaten.
  logic [15:0] seed_thr;
  logic [15:0] eg_clus_thr;
  logic [15:0] tau_clus_thr;
  logic [HOE_W-1:0] hoe_max;
  logic shape_en;
  logic ring_equal;
  logic [N_PHI-1:0] seed;
  logic [N_PHI-1:0] eg_pass;
  logic [2:0][N_PHI-1:0] in_eg;
  logic [2:0][N_PHI-1:0] in_tau;

  assign seed_thr = cfg.thr[sr_bank[Centre]].eg_seed_thr;
  assign eg_clus_thr = cfg.thr[sr_bank[Centre]].eg_clus_thr;
  assign tau_clus_thr = cfg.thr[sr_bank[Centre]].tau_clus_thr;
  assign hoe_max = cfg.thr[sr_bank[Centre]].eg_hoe_max;
  assign shape_en = cfg.thr[sr_bank[Centre]].eg_shape_en;

  always_comb begin
    ring_equal = 1'b1;
    for (int p = 1; p < N_PHI; p++) begin
      if (row_et[2][p] != row_et[2][0]) ring_equal = 1'b0;
    end
  end

  always_comb begin
    logic [CET_W-1:0] v;
    int left;
    int right;
    for (int p = 0; p < N_PHI; p++) begin
      left = (p + N_PHI - 1) % N_PHI;
      right = (p + 1) % N_PHI;
      v = row_et[2][p];
      seed[p] = (v != '0) && (16'(v) >= seed_thr)
          && (v > row_et[2][left] || (p == 0 && ring_equal)) && v >= row_et[2][right]
          && v > row_et[1][left] && v > row_et[1][p] && v > row_et[1][right]
          && v >= row_et[3][left] && v >= row_et[3][p] && v >= row_et[3][right];
      eg_pass[p] = sr_hoe[Centre][p] <= hoe_max && (sr_em[Centre][p] || !shape_en);
      for (int r = 0; r < 3; r++) begin
        in_eg[r][p]  = 16'(row_et[r+1][p]) >= eg_clus_thr;
        in_tau[r][p] = 16'(row_et[r+1][p]) >= tau_clus_thr;
      end
    end
  end

  // Stage 1
  logic s1_valid;
  logic [4:0] s1_live;
  logic [N_PHI-1:0] s1_seed;
  logic [N_PHI-1:0] s1_eg_pass;
  logic [N_PHI-1:0] s1_em;
  logic [2:0][N_PHI-1:0] s1_in_eg;
  logic [2:0][N_PHI-1:0] s1_in_tau;

  always_ff @(posedge clk) begin
    if (clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= sr_valid[Centre];
    end
  end

  always_ff @(posedge clk) begin
    s1_live <= row_live;
    s1_seed <= seed;
    s1_eg_pass <= eg_pass;
    s1_em <= sr_em[Centre];
    s1_in_eg <= in_eg;
    s1_in_tau <= in_tau;
  end

  // The window has moved one entry down the shift register by stage 2
  logic [4:0][N_PHI-1:0][CET_W-1:0] s1_et;
  logic [4:0][N_PHI-1:0] s1_sat;

  always_comb begin
    for (int r = 0; r < 5; r++) begin
      s1_et[r]  = s1_live[r] ? sr_et[Centre+3-r] : '0;
      s1_sat[r] = s1_live[r] ? sr_sat[Centre+3-r] : '0;
    end
  end

  // Centre markers along the pipeline, stages 1 to 7
  localparam int Stages = Latency - Centre - 1;

  logic [Stages-1:0] pipe_valid;
  logic [Stages-1:0] pipe_first;
  logic [Stages-1:0] pipe_last;
  logic [Stages-1:0][ETA_BITS-1:0] pipe_eta;
  logic [Stages-1:0][TAG_W-1:0] pipe_tag;
  logic [Stages-1:0] pipe_bank;

  always_comb begin
    pipe_valid[0] = s1_valid;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      pipe_valid[Stages-1:1] <= '0;
    end else begin
      pipe_valid[Stages-1:1] <= pipe_valid[Stages-2:0];
    end
  end

  always_ff @(posedge clk) begin
    pipe_first <= {pipe_first[Stages-2:0], sr_first[Centre]};
    pipe_last  <= {pipe_last[Stages-2:0], sr_last[Centre]};
    pipe_eta   <= {pipe_eta[Stages-2:0], sr_eta[Centre]};
    pipe_tag   <= {pipe_tag[Stages-2:0], sr_tag[Centre]};
    pipe_bank  <= {pipe_bank[Stages-2:0], sr_bank[Centre]};
  end

  // Isolation thresholds for the slots' margin stage
  logic [15:0] eg_iso_base;
  logic [ 7:0] eg_iso_slope;
  logic [15:0] tau_iso_base;
  logic [ 7:0] tau_iso_slope;

  assign eg_iso_base   = cfg.thr[pipe_bank[2]].eg_iso_base;
  assign eg_iso_slope  = cfg.thr[pipe_bank[2]].eg_iso_slope;
  assign tau_iso_base  = cfg.thr[pipe_bank[2]].tau_iso_base;
  assign tau_iso_slope = cfg.thr[pipe_bank[2]].tau_iso_slope;

  // Slots: seed at phi 2j or 2j+1
  logic [Slots-1:0] slot_seed;
  logic [Slots-1:0] slot_odd;
  logic [Slots-1:0] slot_eg_valid;
  logic [Slots-1:0] slot_em;
  logic [Slots-1:0][OBJ_ET_W-1:0] slot_eg_et;
  logic [Slots-1:0] slot_eg_iso;
  logic [Slots-1:0] slot_eg_sat;
  logic [Slots-1:0][OBJ_ET_W-1:0] slot_tau_et;
  logic [Slots-1:0] slot_tau_iso;
  logic [Slots-1:0] slot_tau_sat;

  for (genvar j = 0; j < Slots; j++) begin : g_slot
    logic [4:0][7:0][CET_W-1:0] win_et;
    logic [4:0][7:0] win_sat;
    logic [2:0][7:0] win_in_eg;
    logic [2:0][7:0] win_in_tau;

    // Columns phi 2j-3 .. 2j+4
    always_comb begin
      int p;
      for (int k = 0; k < 8; k++) begin
        p = (2 * j - 3 + k + N_PHI) % N_PHI;
        for (int r = 0; r < 5; r++) begin
          win_et[r][k]  = s1_et[r][p];
          win_sat[r][k] = s1_sat[r][p];
        end
        for (int r = 0; r < 3; r++) begin
          win_in_eg[r][k]  = s1_in_eg[r][p];
          win_in_tau[r][k] = s1_in_tau[r][p];
        end
      end
    end

    tcj_egc_slot u_slot (
        .clk          (clk),
        .seed         (s1_seed[2*j+1:2*j]),
        .eg_pass      (s1_eg_pass[2*j+1:2*j]),
        .em           (s1_em[2*j+1:2*j]),
        .et           (win_et),
        .sat          (win_sat),
        .in_eg        (win_in_eg),
        .in_tau       (win_in_tau),
        .eg_iso_base  (eg_iso_base),
        .eg_iso_slope (eg_iso_slope),
        .tau_iso_base (tau_iso_base),
        .tau_iso_slope(tau_iso_slope),
        .out_seed     (slot_seed[j]),
        .out_odd      (slot_odd[j]),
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

  // Objects from the slot results, empty slots zero
  localparam int ObjStage = 6;

  slot_t [Slots-1:0] eg_obj;
  slot_t [Slots-1:0] tau_obj;
  logic [ETA_BITS-1:0] obj_eta;

  assign obj_eta = pipe_eta[ObjStage-1];

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      eg_obj[j]  = '0;
      tau_obj[j] = '0;
      if (slot_eg_valid[j]) begin
        eg_obj[j].valid = 1'b1;
        eg_obj[j].obj.et = slot_eg_et[j];
        eg_obj[j].obj.eta = OBJ_ETA_W'(obj_eta);
        eg_obj[j].obj.phi = OBJ_PHI_W'(2 * j) | OBJ_PHI_W'(slot_odd[j]);
        eg_obj[j].obj.quality[QUAL_EG_ISO] = slot_eg_iso[j];
        eg_obj[j].obj.quality[QUAL_EG_EM] = slot_em[j];
        eg_obj[j].obj.quality[QUAL_EG_SAT] = slot_eg_sat[j];
      end
      if (slot_seed[j]) begin
        tau_obj[j].valid = 1'b1;
        tau_obj[j].obj.et = slot_tau_et[j];
        tau_obj[j].obj.eta = OBJ_ETA_W'(obj_eta);
        tau_obj[j].obj.phi = OBJ_PHI_W'(2 * j) | OBJ_PHI_W'(slot_odd[j]);
        tau_obj[j].obj.quality[QUAL_EG_ISO] = slot_tau_iso[j];
        tau_obj[j].obj.quality[QUAL_EG_SAT] = slot_tau_sat[j];
      end
    end
  end

  // Register the slots at the centre's edge
  slot_t [Slots-1:0] eg_out;
  slot_t [Slots-1:0] tau_out;

  always_ff @(posedge clk) begin
    eg_out  <= eg_obj;
    tau_out <= tau_obj;
  end

  assign eg.valid   = pipe_valid[Stages-1];
  assign eg.first   = pipe_first[Stages-1];
  assign eg.last    = pipe_last[Stages-1];
  assign eg.centre  = pipe_eta[Stages-1];
  assign eg.tag     = pipe_tag[Stages-1];
  assign eg.bank    = pipe_bank[Stages-1];
  assign eg.slot    = eg_out;

  assign tau.valid  = pipe_valid[Stages-1];
  assign tau.first  = pipe_first[Stages-1];
  assign tau.last   = pipe_last[Stages-1];
  assign tau.centre = pipe_eta[Stages-1];
  assign tau.tag    = pipe_tag[Stages-1];
  assign tau.bank   = pipe_bank[Stages-1];
  assign tau.slot   = tau_out;

endmodule
