// Jet finder checker binding

bind tcj_jet tcj_jet_chk u_jet_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst)
);
