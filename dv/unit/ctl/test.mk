# Timing and event schedule unit test

UNIT_TESTS += test-ctl

CTL_BUILDS ?= default eta16
CTL_DEFINES_default :=
CTL_DEFINES_eta16 := +define+TCJ_N_ETA=16
CTL_SOURCES := rtl/tcj_pkg.sv rtl/if/tcj_flag_if.sv rtl/if/tcj_timing_if.sv \
  rtl/if/tcj_cfg_if.sv rtl/if/tcj_status_if.sv rtl/units/tcj_tmr_copy.sv rtl/units/tcj_tmr.sv rtl/units/tcj_ctl.sv rtl/units/tcj_ctl_chk.sv \
  dv/unit/common/tb_map_pkg.sv dv/unit/ctl/tcj_ctl_tb.sv

.PHONY: test-ctl
test-ctl: $(foreach b,$(CTL_BUILDS),$(BUILD)/ctl/$(b)/Vtcj_ctl_tb)
	$(call UNIT_RUN_BUILDS,test-ctl,$(BUILD)/ctl,Vtcj_ctl_tb,$(CTL_BUILDS),7)
	@echo "test-ctl: PASS"

$(BUILD)/ctl/%/Vtcj_ctl_tb: $(CTL_SOURCES) dv/unit/ctl/test.mk dv/unit/common/test.mk
	@echo "test-ctl: compiling build $*"
	$(call UNIT_TIMED_BUILD,$(BUILD)/ctl/$*,tcj_ctl_tb,$(CTL_SOURCES),$(CTL_DEFINES_$*),--unroll-count 4)
