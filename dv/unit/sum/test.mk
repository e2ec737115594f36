# Energy sums unit test, one build per parameter set

UNIT_TESTS += test-sum

SUM_BUILD := $(BUILD)/sum
SUM_SOURCES := \
	rtl/tcj_pkg.sv \
	rtl/if/tcj_cfg_if.sv \
	rtl/if/tcj_cal_strip_if.sv \
	rtl/if/tcj_cand_if.sv \
	rtl/if/tcj_sums_if.sv \
	rtl/units/tcj_csa.sv \
	rtl/units/tcj_sum_cpa.sv \
	rtl/units/tcj_cordic.sv \
	rtl/units/tcj_copy.sv rtl/units/tcj_copies.sv \
	rtl/units/tcj_sum_marks.sv rtl/units/tcj_sum_met.sv \
	rtl/units/tcj_sum_mht.sv \
	rtl/units/tcj_sum.sv \
	rtl/units/tcj_sum_chk.sv \
	rtl/units/tcj_cordic_chk.sv \
	dv/unit/common/tb_xorshift_pkg.sv \
	dv/unit/sum/sum_model_pkg.sv \
	dv/unit/sum/tb_sum.sv

# Builds and their defines. The small build also has the closest CORDIC
# entries, N_ETA 16 with the widest jet window.
SUM_CONFIGS := default phi128 eta16
SUM_DEFS_default :=
SUM_DEFS_phi128 := +define+TCJ_N_PHI=128 +define+TCJ_JET_WIN=7
SUM_DEFS_eta16 := +define+TCJ_N_ETA=16 +define+TCJ_N_PHI=32 +define+TCJ_JET_WIN=11

.PHONY: test-sum
test-sum: $(foreach c,$(SUM_CONFIGS),$(SUM_BUILD)/$(c)/Vtb_sum)
	@$(PYTHON) dv/unit/sum/cordic_bound.py
	$(call UNIT_RUN_BUILDS,test-sum,$(SUM_BUILD),Vtb_sum,$(SUM_CONFIGS),7)

$(SUM_BUILD)/%/Vtb_sum: $(SUM_SOURCES) $(UNIT_STRIP_HARNESS) rtl/tcj_trig_tables.svh dv/unit/sum/test.mk
	$(call UNIT_CLOCKED_BUILD,$(SUM_BUILD)/$*,tb_sum,$(SUM_SOURCES),$(SUM_DEFS_$*))
