// Jet finder checker binding

bind tcj_jet tcj_jet_chk u_jet_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .strip_valid(strip.valid),
    .strip_first(strip.first),
    .strip_last(strip.last),
    .strip_eta(strip.eta),
    .cand_valid(cand.valid),
    .cand_first(cand.first),
    .cand_last(cand.last),
    .cand_centre(cand.centre),
    .cand_slot(cand.slot),
    .peak(peak),
    .refill_wr(refill_wr),
    .refill_done(cfg.jet_refill_done)
);
