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
	@for b in $(CTL_BUILDS); do \
	  echo "test-ctl: build $$b"; \
	  $(BUILD)/ctl/$$b/Vtcj_ctl_tb +verilator+seed+7 +verilator+rand+reset+2 || exit 1; \
	done
	@echo "test-ctl: PASS"

$(BUILD)/ctl/%/Vtcj_ctl_tb: $(CTL_SOURCES) dv/unit/ctl/test.mk
	@echo "test-ctl: compiling build $*"
	@mkdir -p $(BUILD)/ctl/$*
	@$(VERILATOR) --binary --timing --assert -O2 --unroll-count 4 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(CTL_DEFINES_$*) -Irtl \
	  --top-module tcj_ctl_tb -Mdir $(BUILD)/ctl/$* -o Vtcj_ctl_tb $(CTL_SOURCES) >/dev/null
