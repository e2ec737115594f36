// Reorderer with a link map that repeats an index bit

module bad_map
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam link_map_t RepeatedBit = {default_link_map() [IDX_BITS-1:1], 8'd1};

  tcj_cfg_if cfg ();
  tcj_arrival_if arrival ();
  tcj_raw_strip_if strip ();

  tcj_perm #(
      .LINK_MAP(RepeatedBit)
  ) u_perm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.unit),
      .arrival(arrival.sink),
      .strip(strip.source)
  );

endmodule
