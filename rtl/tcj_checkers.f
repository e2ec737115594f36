rtl/units/tcj_tx_chk.sv
rtl/units/tcj_tx_bind.sv
