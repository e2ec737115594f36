`verilator_config
// Checker modules see every signal they bind to, so unused inputs are expected there
lint_off -rule UNUSEDSIGNAL -file "*tcj_*_chk.sv"
// Interfaces carry every stream field, and a consumer may leave one unread (centre, bank)
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tcj_*_if.sv"
