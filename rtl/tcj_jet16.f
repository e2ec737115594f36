+define+TCJ_N_JET=16
-f rtl/tcj_default.f
