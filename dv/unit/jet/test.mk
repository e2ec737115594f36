# Jet finder unit test, one Verilator build per window and granularity.
# The W11 build also covers N_ETA 64 and the N_PHI 32 build covers N_ETA 16.

JET_TB_DIR := dv/unit/jet
JET_BUILDS := w7 w9 w11 phi32 phi128
JET_DEFS_w7 := 32 64 7
JET_DEFS_w9 := 32 64 9
JET_DEFS_w11 := 64 64 11
JET_DEFS_phi32 := 16 32 9
JET_DEFS_phi128 := 32 128 9

JET_SOURCES := \
	rtl/tcj_pkg.sv \
	rtl/if/tcj_cal_strip_if.sv \
	rtl/if/tcj_cand_if.sv \
	rtl/if/tcj_flag_if.sv \
	rtl/if/tcj_cfg_if.sv \
	rtl/if/tcj_ram_if.sv \
	rtl/if/tcj_status_if.sv \
	rtl/tcj_ram_sp.sv \
	rtl/units/tcj_lut_banks.sv \
	rtl/units/tcj_jet_pkg.sv \
	rtl/units/tcj_csa.sv \
	rtl/units/tcj_copy.sv \
	rtl/units/tcj_copies.sv \
	rtl/units/tcj_jet_ring.sv \
	rtl/units/tcj_jet_eta_slice.sv \
	rtl/units/tcj_jet_eta.sv \
	rtl/units/tcj_jet_seed_slice.sv \
	rtl/units/tcj_jet_seed.sv \
	rtl/units/tcj_jet_pu.sv \
	rtl/units/tcj_jet_cal.sv \
	rtl/units/tcj_plateau.sv \
	rtl/units/tcj_plateau_product.sv \
	rtl/units/tcj_jet.sv \
	rtl/units/tcj_jet_chk.sv \
	rtl/units/tcj_jet_bind.sv \
	$(JET_TB_DIR)/tb_jet_top.sv

# Lint runs elsewhere, so the test build keeps only functional warnings
VERILATOR ?= verilator
JET_VERILATOR_FLAGS := --cc --exe --build --assert -O2 --build-jobs 2 \
	--unroll-count 4 --output-split 40000 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_jet_top +incdir+rtl \
	+incdir+dv/unit/common

UNIT_TESTS += test-jet

JET_BINARIES := $(foreach b,$(JET_BUILDS),$(BUILD)/jet/$(b)/Vtb_jet_top)
JET_JOBS ?= 5

# Build every configuration in parallel, then run them in turn
.PHONY: test-jet $(addprefix test-jet-,$(JET_BUILDS))
test-jet:
	@echo "test-jet: building $(words $(JET_BUILDS)) configurations"
	@$(MAKE) --no-print-directory -j$(JET_JOBS) $(JET_BINARIES)
	@$(MAKE) --no-print-directory $(addprefix test-jet-,$(JET_BUILDS))
	@echo "test-jet: all $(words $(JET_BUILDS)) builds passed"

# Build name, then N_ETA, N_PHI and JET_WIN
define JET_BUILD_RULE
$(BUILD)/jet/$(1)/Vtb_jet_top: $(JET_SOURCES) $(JET_TB_DIR)/tb_jet.cpp \
		dv/unit/common/tb_top_ports.svh $(JET_TB_DIR)/test.mk
	@echo "test-jet-$(1): building N_ETA $(2) N_PHI $(3) JET_WIN $(4)"
	@mkdir -p $(BUILD)/jet/$(1)
	$(VERILATOR) $(JET_VERILATOR_FLAGS) -Mdir $(BUILD)/jet/$(1) \
	  +define+TCJ_N_ETA=$(2) +define+TCJ_N_PHI=$(3) +define+TCJ_JET_WIN=$(4) \
	  -CFLAGS "-O0 -DTB_N_ETA=$(2) -DTB_N_PHI=$(3) -DTB_JET_WIN=$(4)" \
	  $(JET_SOURCES) $(JET_TB_DIR)/tb_jet.cpp > $(BUILD)/jet/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/jet/$(1)/build.log; exit 1; }

test-jet-$(1): $(BUILD)/jet/$(1)/Vtb_jet_top
	@echo "test-jet-$(1): running"
	$(BUILD)/jet/$(1)/Vtb_jet_top +verilator+rand+reset+2 +verilator+seed+7
endef

$(foreach b,$(JET_BUILDS),$(eval $(call JET_BUILD_RULE,$(b),$(word 1,$(JET_DEFS_$(b))),$(word 2,$(JET_DEFS_$(b))),$(word 3,$(JET_DEFS_$(b))))))
