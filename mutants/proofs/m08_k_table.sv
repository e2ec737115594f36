// Jet pile-up ratio table, exposed for the equivalence proof of one mutant row

module m08_k_table
  import tcj_pkg::*;
  import tcj_jet_pkg::*;
(
    output logic [N_ETA-1:0][K_W-1:0] ratio,
    output logic [N_ETA-1:0][7:0] rows,
    output logic [15:0] ratio_max
);

  for (genvar ce = 0; ce < N_ETA; ce++) begin : g_eta
    assign ratio[ce] = pileup_k(ce);
    assign rows[ce] = 8'(rows_inside(ce, HALF));
  end

  assign ratio_max = 16'(pileup_k_max());

endmodule
