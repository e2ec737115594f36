# Spy unit test

UNIT_TESTS += test-spy

SPY_BUILDS ?= default eta16 eta64
SPY_DEFINES_default :=
SPY_DEFINES_eta16 := +define+TCJ_N_ETA=16
SPY_DEFINES_eta64 := +define+TCJ_N_ETA=64
SPY_DEFINES_phi32 := +define+TCJ_N_PHI=32
SPY_DEFINES_phi128 := +define+TCJ_N_PHI=128
SPY_SOURCES := rtl/tcj_pkg.sv rtl/units/tcj_spy_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_timing_if.sv \
  rtl/if/tcj_spy_lane_if.sv rtl/if/tcj_spy_bus_if.sv rtl/tcj_ram_sp.sv rtl/units/tcj_copy.sv rtl/units/tcj_copies.sv rtl/units/tcj_tmr_copy.sv \
  rtl/units/tcj_tmr.sv rtl/units/tcj_spy_record.sv rtl/units/tcj_spy_in.sv rtl/units/tcj_spy_frame.sv \
  rtl/units/tcj_spy_play.sv rtl/units/tcj_spy.sv rtl/units/tcj_spy_chk.sv rtl/units/tcj_spy_in_chk.sv \
  dv/unit/spy/tcj_spy_tb.sv

.PHONY: test-spy
test-spy: $(foreach b,$(SPY_BUILDS),$(BUILD)/spy/$(b)/Vtcj_spy_tb)
	$(call UNIT_RUN_BUILDS,test-spy,$(BUILD)/spy,Vtcj_spy_tb,$(SPY_BUILDS),5)
	@echo "test-spy: PASS"

# Each run takes seconds, so the C++ is compiled without optimisation
$(BUILD)/spy/%/Vtcj_spy_tb: $(SPY_SOURCES) dv/unit/spy/tcj_spy_tb_tests.svh dv/unit/spy/test.mk dv/unit/common/test.mk
	@echo "test-spy: compiling build $*"
	$(call UNIT_TIMED_BUILD,$(BUILD)/spy/$*,tcj_spy_tb,$(SPY_SOURCES),$(SPY_DEFINES_$*),-Idv/unit/spy -MAKEFLAGS "OPT_FAST=-O0")
