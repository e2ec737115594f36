# Output framer unit test

UNIT_TESTS += test-tx

TX_BUILDS ?= default eta16 eta64 phi32 phi128 win7 win11 jet6 jet16 small
TX_SEED ?= 1
TX_DEFINES = $(filter +define+%,$(file <rtl/tcj_$(1).f))
TX_SOURCES := rtl/tcj_pkg.sv rtl/tcj_crc_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_timing_if.sv \
  rtl/if/tcj_list_if.sv rtl/if/tcj_sums_if.sv rtl/units/tcj_tx.sv rtl/units/tcj_tx_chk.sv \
  rtl/units/tcj_tx_bind.sv dv/unit/common/tb_map_pkg.sv dv/unit/tx/tcj_tx_tb.sv

.PHONY: test-tx
test-tx: $(foreach b,$(TX_BUILDS),$(BUILD)/tx/$(b)/Vtcj_tx_tb)
	@for b in $(TX_BUILDS); do \
	  echo "test-tx: build $$b"; \
	  $(BUILD)/tx/$$b/Vtcj_tx_tb +seed=$(TX_SEED) +verilator+seed+$(TX_SEED) +verilator+rand+reset+2 || \
	    { echo "test-tx: FAIL on build $$b"; exit 1; }; \
	done
	@echo "test-tx: PASS"

# Each run takes seconds, so the C++ is compiled without optimisation
$(BUILD)/tx/%/Vtcj_tx_tb: $(TX_SOURCES) rtl/tcj_%.f dv/unit/tx/test.mk
	@echo "test-tx: compiling build $*"
	@mkdir -p $(BUILD)/tx/$*
	@$(VERILATOR) --binary --timing --assert -O2 --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0" -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(call TX_DEFINES,$*) -Irtl \
	  --top-module tcj_tx_tb -Mdir $(BUILD)/tx/$* -o Vtcj_tx_tb $(TX_SOURCES) >/dev/null
