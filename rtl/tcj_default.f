-f rtl/tcj_rtl.f
-f rtl/tcj_checkers.f
