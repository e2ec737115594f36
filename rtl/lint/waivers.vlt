`verilator_config
// Checker modules see every signal they bind to, so unused inputs are expected there
lint_off -rule UNUSEDSIGNAL -file "*/tcj_*_chk.sv"
