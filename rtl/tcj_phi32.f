+define+TCJ_N_PHI=32
-f rtl/tcj_default.f
