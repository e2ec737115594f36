// Framer checks

module tcj_tx_chk
  import tcj_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic starting,
    input logic active,
    input logic frame_end,
    input logic tx_valid,
    input logic tx_first,
    input logic tx_last,
    input logic eg_write_full,
    input logic tau_write_full,
    input logic jet_write_full,
    input logic met_write_full,
    input logic mht_write_full,
    input logic results_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || soft_rst);

  // Check that no held result is overwritten before its frame reads it
  a_eg_hold: assert property (!eg_write_full);
  a_tau_hold: assert property (!tau_write_full);
  a_jet_hold: assert property (!jet_write_full);
  a_met_hold: assert property (!met_write_full);
  a_mht_hold: assert property (!mht_write_full);

  // Check that every result of an event is present when its frame closes
  a_results_ready: assert property (frame_end |-> results_ready);

  // Check frame shape
  a_no_overlap: assert property (starting |-> !active);
  a_first_valid: assert property (tx_first |-> tx_valid);
  a_last_valid: assert property (tx_last |-> tx_valid);
  a_frame_length: assert property (tx_first |-> tx_valid [* FRAME_WORDS] ##0 tx_last);

endmodule
