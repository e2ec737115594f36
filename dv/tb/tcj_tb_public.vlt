`verilator_config
// Copies of the triplicated registers, written by the upset tests through VPI
public_flat_rw -module "tcj_tmr_copy" -var "q"
