+define+TCJ_JET_WIN=11
-f rtl/tcj_default.f
