+define+TCJ_JET_WIN=7
-f rtl/tcj_default.f
