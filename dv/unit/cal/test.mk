# Calibration unit test

CAL_BUILD := $(BUILD)/cal
CAL_RTL := rtl/tcj_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_ram_if.sv rtl/if/tcj_raw_strip_if.sv \
  rtl/if/tcj_cal_strip_if.sv rtl/if/tcj_flag_if.sv rtl/if/tcj_status_if.sv rtl/tcj_ram_sp.sv \
  rtl/units/tcj_lut_banks.sv rtl/units/tcj_cal.sv rtl/units/tcj_lut_banks_chk.sv \
  rtl/units/tcj_cal_chk.sv dv/unit/cal/tb_cal_top.sv

UNIT_TESTS += test-cal

.PHONY: test-cal
test-cal:
	@mkdir -p $(CAL_BUILD)
	@echo "test-cal: building"
	@$(VERILATOR) --cc --exe --build -O2 --build-jobs 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Irtl --top-module tb_cal_top -Mdir $(CAL_BUILD) -o Vtb_cal \
	  -CFLAGS "-O1 -std=c++17" $(CAL_RTL) dv/unit/cal/tb_cal.cpp > $(CAL_BUILD)/build.log 2>&1 \
	  || { tail -40 $(CAL_BUILD)/build.log; exit 1; }
	@echo "test-cal: running"
	@$(CAL_BUILD)/Vtb_cal
