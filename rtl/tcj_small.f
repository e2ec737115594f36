+define+TCJ_N_ETA=16
+define+TCJ_N_PHI=32
+define+TCJ_JET_WIN=7
+define+TCJ_N_JET=6
-f rtl/tcj_default.f
