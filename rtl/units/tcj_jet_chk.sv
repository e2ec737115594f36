// Jet finder checks

module tcj_jet_chk
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

endmodule
