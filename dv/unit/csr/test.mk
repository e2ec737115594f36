# Register block unit test

CSR_BUILD := $(BUILD)/csr
CSR_RTL := rtl/tcj_pkg.sv rtl/units/tcj_csr_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_ram_if.sv \
  rtl/if/tcj_status_if.sv rtl/if/tcj_spy_bus_if.sv rtl/units/tcj_tmr_copy.sv rtl/units/tcj_tmr.sv \
  rtl/units/tcj_copy.sv rtl/units/tcj_csr_cnt.sv rtl/units/tcj_csr_cfg.sv \
  rtl/units/tcj_csr_status.sv rtl/units/tcj_csr.sv rtl/units/tcj_csr_chk.sv \
  dv/unit/csr/tb_csr_top.sv

UNIT_TESTS += test-csr

.PHONY: test-csr
test-csr:
	@mkdir -p $(CSR_BUILD)
	@echo "test-csr: building"
	@$(VERILATOR) --cc --exe --build -O2 --build-jobs 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl -Idv/unit/common --top-module tb_csr_top -Mdir $(CSR_BUILD) -o Vtb_csr dv/unit/csr/tb_csr.vlt \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/sw/include" $(CSR_RTL) dv/unit/csr/tb_csr.cpp \
	  > $(CSR_BUILD)/build.log 2>&1 || { tail -40 $(CSR_BUILD)/build.log; exit 1; }
	@echo "test-csr: running"
	@$(CSR_BUILD)/Vtb_csr
