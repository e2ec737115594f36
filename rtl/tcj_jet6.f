+define+TCJ_N_JET=6
-f rtl/tcj_default.f
