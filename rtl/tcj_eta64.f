+define+TCJ_N_ETA=64
-f rtl/tcj_default.f
