# Calibration unit test and the jet gain refill test, one build per entry of CAL_BUILDS.
# Override the list to run one build alone, for example CAL_BUILDS=eta64.

CAL_BUILDS ?= default eta64
CAL_DEFINES_default :=
CAL_DEFINES_eta64 := +define+TCJ_N_ETA=64
CAL_JOBS ?= 4

CAL_VFLAGS := --cc --exe --build -O2 --build-jobs 2 --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/unit/common

# The refill test runs few cycles, so its large jet model is compiled without optimisation
CAL_CFLAGS := -CFLAGS "-O1 -std=c++17"
CAL_REFILL_CFLAGS := -CFLAGS "-O0 -std=c++17"
CAL_RTL := rtl/tcj_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_ram_if.sv rtl/if/tcj_raw_strip_if.sv \
  rtl/if/tcj_cal_strip_if.sv rtl/if/tcj_flag_if.sv rtl/if/tcj_status_if.sv rtl/tcj_ram_sp.sv \
  rtl/units/tcj_lut_banks.sv rtl/units/tcj_copy.sv rtl/units/tcj_copies.sv rtl/units/tcj_cal.sv rtl/units/tcj_lut_banks_chk.sv \
  rtl/units/tcj_cal_chk.sv dv/unit/cal/tb_cal_top.sv
CAL_REFILL_RTL := -f rtl/tcj_rtl.f -f rtl/tcj_checkers.f dv/unit/jet/tb_jet_top.sv

UNIT_TESTS += test-cal

CAL_BINARIES := $(foreach b,$(CAL_BUILDS),$(BUILD)/cal/$(b)/cal/Vtb_cal $(BUILD)/cal/$(b)/refill/Vtb_gain_refill)

# Build every binary in parallel, then run them in turn
.PHONY: test-cal cal-force $(addprefix test-cal-,$(CAL_BUILDS))
test-cal:
	@echo "test-cal: building $(CAL_BUILDS)"
	@$(MAKE) --no-print-directory -j$(CAL_JOBS) $(CAL_BINARIES)
	@$(MAKE) --no-print-directory $(addprefix test-cal-,$(CAL_BUILDS))
	@echo "test-cal: builds $(CAL_BUILDS) passed"

cal-force:

# Build name, then its defines
define CAL_BUILD_RULE
$(BUILD)/cal/$(1)/cal/Vtb_cal: cal-force
	@mkdir -p $(BUILD)/cal/$(1)/cal
	@echo "test-cal-$(1): building the calibration test"
	@$(VERILATOR) $(CAL_VFLAGS) $(CAL_CFLAGS) $(2) --top-module tb_cal_top -Mdir $(BUILD)/cal/$(1)/cal -o Vtb_cal \
	  $(CAL_RTL) dv/unit/cal/tb_cal.cpp > $(BUILD)/cal/$(1)/cal/build.log 2>&1 \
	  || { tail -40 $(BUILD)/cal/$(1)/cal/build.log; exit 1; }

$(BUILD)/cal/$(1)/refill/Vtb_gain_refill: cal-force
	@mkdir -p $(BUILD)/cal/$(1)/refill
	@echo "test-cal-$(1): building the gain refill test"
	@$(VERILATOR) $(CAL_VFLAGS) $(CAL_REFILL_CFLAGS) $(2) --top-module tb_jet_top -Mdir $(BUILD)/cal/$(1)/refill \
	  -o Vtb_gain_refill $(CAL_REFILL_RTL) dv/unit/cal/tb_gain_refill.cpp \
	  > $(BUILD)/cal/$(1)/refill/build.log 2>&1 || { tail -40 $(BUILD)/cal/$(1)/refill/build.log; exit 1; }

test-cal-$(1):
	@echo "test-cal-$(1): running"
	@$(BUILD)/cal/$(1)/cal/Vtb_cal
	@$(BUILD)/cal/$(1)/refill/Vtb_gain_refill
endef

$(foreach b,$(CAL_BUILDS),$(eval $(call CAL_BUILD_RULE,$(b),$(CAL_DEFINES_$(b)))))
