# Elaboration check of the default build
read_slang -f rtl/tcj_rtl.f --top tcj_top
hierarchy -check -top tcj_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr t:$_DLATCH_*
