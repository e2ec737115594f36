+define+TCJ_N_PHI=128
-f rtl/tcj_default.f
