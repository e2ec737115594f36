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
	rtl/units/tcj_plateau.sv \
	rtl/units/tcj_plateau_product.sv \
	rtl/units/tcj_egc.sv \
	rtl/units/tcj_plateau_chk.sv \
	rtl/units/tcj_egc_chk.sv \
	dv/unit/common/tb_xorshift_pkg.sv \
	dv/unit/egc/egc_model_pkg.sv \
	dv/unit/egc/tb_egc.sv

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
	$(call UNIT_RUN_BUILDS,test-egc,$(EGC_BUILD),Vtb_egc,$(EGC_CONFIGS),5)

$(EGC_BUILD)/%/Vtb_egc: $(EGC_SOURCES) $(UNIT_STRIP_HARNESS) dv/unit/egc/test.mk
	$(call UNIT_CLOCKED_BUILD,$(EGC_BUILD)/$*,tb_egc,$(EGC_SOURCES),$(EGC_DEFS_$*))
