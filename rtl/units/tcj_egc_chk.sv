// e/gamma and tau clusterer checker

module tcj_egc_chk
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic strip_valid,
    input logic strip_first,
    input logic strip_last,
    input logic [TAG_W-1:0] strip_tag,
    input logic eg_valid,
    input logic eg_first,
    input logic eg_last,
    input logic [TAG_W-1:0] eg_tag,
    input slot_t [N_EG_SLOTS-1:0] eg_slot,
    input logic tau_valid,
    input logic [ETA_BITS-1:0] tau_centre,
    input slot_t [N_TAU_SLOTS-1:0] tau_slot
);

  logic clear;

  assign clear = !rst_n || soft_rst;

  // Every strip becomes one centre, EGC_LAT edges later, with its markers
  logic [EGC_LAT-1:0] due;
  logic [EGC_LAT-1:0] due_first;
  logic [EGC_LAT-1:0] due_last;
  logic [EGC_LAT-1:0][TAG_W-1:0] due_tag;

  always_ff @(posedge clk) begin
    if (clear) begin
      due <= '0;
    end else begin
      due <= {due[EGC_LAT-2:0], strip_valid};
    end
  end

  always_ff @(posedge clk) begin
    due_first <= {due_first[EGC_LAT-2:0], strip_first};
    due_last  <= {due_last[EGC_LAT-2:0], strip_last};
    due_tag   <= {due_tag[EGC_LAT-2:0], strip_tag};
  end

  a_centre_per_strip :
  assert property (@(posedge clk) disable iff (!rst_n) eg_valid == due[EGC_LAT-1] && tau_valid == eg_valid);

  a_centre_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
      !eg_valid || (eg_first == due_first[EGC_LAT-1] && eg_last == due_last[EGC_LAT-1]
                    && eg_tag == due_tag[EGC_LAT-1]));

  // An e/gamma candidate always has its tau in the same slot, at the same
  // tower, and empty slots are zero
  for (genvar j = 0; j < N_EG_SLOTS; j++) begin : g_slot
    a_eg_has_tau :
    assert property (@(posedge clk) disable iff (!rst_n)
        !eg_valid || !eg_slot[j].valid || (tau_slot[j].valid
                                           && tau_slot[j].obj.phi == eg_slot[j].obj.phi
                                           && tau_slot[j].obj.eta == eg_slot[j].obj.eta));

    a_empty_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !eg_valid || (eg_slot[j].valid || eg_slot[j].obj == '0) && (tau_slot[j].valid || tau_slot[j].obj == '0));
  end

  // A seed lies at or below the centre where its plateau closed, and a
  // plateau has one seed, so no tower is emitted twice in one centre
  logic [N_TAU_SLOTS-1:0] repeated;

  always_comb begin
    repeated = '0;
    for (int j = 0; j < N_TAU_SLOTS; j++) begin
      for (int k = 0; k < j; k++) begin
        if (tau_slot[j].valid && tau_slot[k].valid && tau_slot[j].obj.eta == tau_slot[k].obj.eta
            && tau_slot[j].obj.phi == tau_slot[k].obj.phi) begin
          repeated[j] = 1'b1;
        end
      end
    end
  end

  for (genvar j = 0; j < N_TAU_SLOTS; j++) begin : g_tau
    a_seed_eta :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tau_valid || !tau_slot[j].valid || int'(tau_slot[j].obj.eta) <= int'(tau_centre));

    a_seed_once :
    assert property (@(posedge clk) disable iff (!rst_n) !tau_valid || !repeated[j]);
  end

endmodule

bind tcj_egc tcj_egc_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .strip_valid(strip.valid),
    .strip_first(strip.first),
    .strip_last(strip.last),
    .strip_tag(strip.tag),
    .eg_valid(eg.valid),
    .eg_first(eg.first),
    .eg_last(eg.last),
    .eg_tag(eg.tag),
    .eg_slot(eg.slot),
    .tau_valid(tau.valid),
    .tau_centre(tau.centre),
    .tau_slot(tau.slot)
);
