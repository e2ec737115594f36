+define+TCJ_N_ETA=16
-f rtl/tcj_default.f
