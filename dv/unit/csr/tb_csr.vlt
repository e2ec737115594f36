`verilator_config
// Let the testbench upset one copy of a triplicated register between edges
public_flat_rw -module "tcj_tmr_copy" -var "q"
