// Framer checker binding

bind tcj_tx tcj_tx_chk u_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .soft_rst(cfg.soft_rst),
    .starting(starting),
    .active(active),
    .frame_end(frame_end),
    .tx_valid(tx_valid),
    .tx_first(tx_first),
    .tx_last(tx_last),
    .eg_write_full(eg_write_full),
    .tau_write_full(tau_write_full),
    .jet_write_full(jet_write_full),
    .met_write_full(met_write_full),
    .mht_write_full(mht_write_full),
    .results_ready(results_ready)
);
