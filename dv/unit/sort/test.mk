# Sorter unit test

UNIT_TESTS += test-sort

SORT_BUILD := $(BUILD)/sort
SORT_SOURCES := \
	rtl/tcj_pkg.sv \
	rtl/if/tcj_cfg_if.sv \
	rtl/if/tcj_cand_if.sv \
	rtl/if/tcj_list_if.sv \
	rtl/units/tcj_sort_pkg.sv \
	rtl/units/tcj_sort_net.sv \
	rtl/units/tcj_sort_merge.sv \
	rtl/units/tcj_sort.sv \
	rtl/units/tcj_sort_chk.sv \
	formal/sort/tcj_sort_prop.sv \
	dv/unit/sort/sort_tb_pkg.sv \
	dv/unit/sort/sort_bench.sv \
	dv/unit/sort/tb_sort.sv

.PHONY: test-sort
test-sort: $(SORT_BUILD)/tb/Vtb_sort
	$(SORT_BUILD)/tb/Vtb_sort +verilator+rand+reset+2 +verilator+seed+11

# TICKCOUNT is waived because the sequence forms of the top-N properties
# look back one sorter latency, up to 24 cycles. Loops stay rolled and the
# C++ is built at -O1 to keep the compile of eleven sorters short.
$(SORT_BUILD)/tb/Vtb_sort: $(SORT_SOURCES) dv/unit/sort/test.mk
	@mkdir -p $(SORT_BUILD)/tb
	verilator --binary --timing --assert -O2 --build-jobs 2 --unroll-count 1 \
		--x-assign unique --x-initial unique -Wno-TICKCOUNT -MAKEFLAGS "OPT_FAST=-O1" \
		+incdir+rtl --top-module tb_sort --Mdir $(SORT_BUILD)/tb $(SORT_SOURCES)
