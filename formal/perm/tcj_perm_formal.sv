// Formal harness of the reorderer at a small size

module tcj_perm_formal
  import tcj_pkg::*;
#(
    parameter int MAP_CASE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic valid,
    input logic first,
    input logic last,
    input logic [ETA_BITS-1:0] index,
    input logic [TAG_W-1:0] tag,
    input logic bank,
    input raw_tower_t [N_LANES-1:0][TOWERS_PER_WORD-1:0] tower,
    input logic [IDX_BITS-1:0] track_pick,
    input logic track_enable
);

  // Maps for N_ETA 4 and N_PHI 8, byte p naming the index bit of position bit p
  function automatic link_map_t case_map(input int map_case);
    case (map_case)
      // Eta bits on the cycle in swapped order
      1: return {8'd3, 8'd4, 8'd2, 8'd1, 8'd0};
      // Eta on the cycle and the lane, phi on the cycle, phi[1:0] crossed
      2: return {8'd2, 8'd4, 8'd3, 8'd0, 8'd1};
      default: return default_link_map();
    endcase
  endfunction

  localparam link_map_t Map = case_map(MAP_CASE);
  localparam int Delay = d_min(Map);
  localparam int GapW = $clog2(N_ETA) + 2;

  tcj_cfg_if cfg ();
  tcj_arrival_if arrival ();
  tcj_raw_strip_if strip ();

  assign cfg.soft_rst  = soft_rst;
  assign arrival.valid = valid;
  assign arrival.first = first;
  assign arrival.last  = last;
  assign arrival.index = index;
  assign arrival.tag   = tag;
  assign arrival.bank  = bank;
  assign arrival.tower = tower;

  tcj_perm #(
      .LINK_MAP(Map)
  ) u_perm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .arrival(arrival.sink),
      .strip(strip.source)
  );

  // Follow a freely picked tower of a freely picked event
  tcj_perm_chk u_perm_chk (
      .clk(clk),
      .link_map(Map),
      .track_pick(track_pick),
      .track_enable(track_enable),
      .rst_n(rst_n),
      .soft_rst(soft_rst),
      .arrival_valid(valid),
      .arrival_first(first),
      .arrival_last(last),
      .arrival_index(index),
      .arrival_tag(tag),
      .arrival_bank(bank),
      .arrival_tower(tower),
      .strip_valid(strip.valid),
      .strip_first(strip.first),
      .strip_last(strip.last),
      .strip_eta(strip.eta),
      .strip_tag(strip.tag),
      .strip_bank(strip.bank),
      .strip_tower(strip.tower)
  );

  // Start in reset
  logic start;

  initial start = 1'b1;

  always @(posedge clk) start <= 1'b0;

  // Follow the stream as rx delivers it
  logic in_reset;
  logic open_q;
  logic [ETA_BITS-1:0] index_q;
  logic [TAG_W-1:0] tag_q;
  logic bank_q;
  logic [GapW-1:0] gap_q;

  assign in_reset = !rst_n || soft_rst;

  always_ff @(posedge clk) begin
    index_q <= index;
    tag_q   <= tag;
    bank_q  <= bank;
    if (in_reset) begin
      open_q <= 1'b0;
      gap_q  <= '1;
    end else if (valid && (first || open_q)) begin
      open_q <= !last;
      gap_q  <= '0;
    end else if (!open_q && gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // An event is N_ETA items in a row with one tag and bank. After a reset
  // the rest of a cut event may still come, and the reorderer drops it.
  always_comb begin
    if (start) assume (!rst_n);
    if (valid) assume (first == (index == '0) && last == (index == ETA_BITS'(N_ETA - 1)));
    if (open_q && !in_reset) begin
      assume (valid && index == index_q + 1'b1 && tag == tag_q && bank == bank_q);
    end
    if (valid && first && !open_q && !in_reset && gap_q != '0) assume (gap_q >= GapW'(Delay));
  end

endmodule
