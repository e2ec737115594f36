# e/gamma and tau clusterer unit test, one build per parameter set

UNIT_TESTS += test-egc

EGC_BUILD := $(BUILD)/egc
EGC_SOURCES := \
	rtl/tcj_pkg.sv \
	rtl/if/tcj_cfg_if.sv \
	rtl/if/tcj_cal_strip_if.sv \
	rtl/if/tcj_cand_if.sv \
	rtl/units/tcj_csa.sv \
	rtl/units/tcj_egc_margin.sv \
	rtl/units/tcj_egc_box_slice.sv \
	rtl/units/tcj_egc_box.sv \
	rtl/units/tcj_egc_slot.sv \
	rtl/units/tcj_egc.sv \
	rtl/units/tcj_egc_chk.sv \
	dv/unit/egc/egc_model_pkg.sv \
	dv/unit/egc/tb_egc.sv

EGC_MAIN := dv/unit/egc/tb_egc_main.cpp

# Builds and their defines: the shapes of the shipped corner builds, and the
# smallest event of the tested range
EGC_CONFIGS := default eta16 eta64 phi32 phi128 eta16_phi32
EGC_DEFS_default :=
EGC_DEFS_eta16 := +define+TCJ_N_ETA=16
EGC_DEFS_eta64 := +define+TCJ_N_ETA=64
EGC_DEFS_phi32 := +define+TCJ_N_PHI=32
EGC_DEFS_phi128 := +define+TCJ_N_PHI=128
EGC_DEFS_eta16_phi32 := +define+TCJ_N_ETA=16 +define+TCJ_N_PHI=32

.PHONY: test-egc
test-egc: $(foreach c,$(EGC_CONFIGS),$(EGC_BUILD)/$(c)/Vtb_egc)
	@for c in $(EGC_CONFIGS); do \
		echo "test-egc: build $$c"; \
		$(EGC_BUILD)/$$c/Vtb_egc +verilator+rand+reset+2 +verilator+seed+5 || exit 1; \
	done

# The model runs for well under a second, so the C++ is built without optimisation
$(EGC_BUILD)/%/Vtb_egc: $(EGC_SOURCES) $(EGC_MAIN) dv/unit/egc/test.mk
	mkdir -p $(EGC_BUILD)/$*
	verilator --cc --exe --build --assert -O1 --build-jobs 2 \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		--x-assign unique --x-initial unique -Wno-fatal \
		$(EGC_DEFS_$*) +incdir+rtl --top-module tb_egc --Mdir $(EGC_BUILD)/$* \
		$(EGC_SOURCES) $(abspath $(EGC_MAIN))
