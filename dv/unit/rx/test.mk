# Input lane unit test

UNIT_TESTS += test-rx

RX_BUILDS ?= default phi32
RX_DEFINES_default :=
RX_DEFINES_eta16 := +define+TCJ_N_ETA=16
RX_DEFINES_phi32 := +define+TCJ_N_PHI=32
RX_DEFINES_phi128 := +define+TCJ_N_PHI=128
RX_DEFINES_eta64 := +define+TCJ_N_ETA=64
RX_SOURCES := rtl/tcj_pkg.sv rtl/tcj_crc_pkg.sv rtl/if/tcj_flag_if.sv rtl/if/tcj_timing_if.sv \
  rtl/if/tcj_cfg_if.sv rtl/if/tcj_status_if.sv rtl/if/tcj_arrival_if.sv rtl/if/tcj_spy_lane_if.sv rtl/units/tcj_copy.sv rtl/units/tcj_copies.sv \
  rtl/units/tcj_rx_lane.sv rtl/units/tcj_rx.sv rtl/units/tcj_rx_chk.sv rtl/units/tcj_rx_lane_chk.sv dv/unit/rx/tcj_rx_tb.sv

.PHONY: test-rx
test-rx: $(foreach b,$(RX_BUILDS),$(BUILD)/rx/$(b)/Vtcj_rx_tb)
	$(call UNIT_RUN_BUILDS,test-rx,$(BUILD)/rx,Vtcj_rx_tb,$(RX_BUILDS),11)
	@echo "test-rx: PASS"

$(BUILD)/rx/%/Vtcj_rx_tb: $(RX_SOURCES) dv/unit/rx/test.mk dv/unit/common/test.mk
	@echo "test-rx: compiling build $*"
	$(call UNIT_TIMED_BUILD,$(BUILD)/rx/$*,tcj_rx_tb,$(RX_SOURCES),$(RX_DEFINES_$*),--unroll-count 4)
