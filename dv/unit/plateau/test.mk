# Plateau tracker unit test, one Verilator build per configuration.
# Each entry gives N_ETA, N_PHI, HALF, GROUP_COLS, DELAY and PAY_W. The tracker
# needs a DELAY of at least 6 cycles.

PLATEAU_TB_DIR := dv/unit/plateau
PLATEAU_BUILDS := phi32_h1 phi32_h3 phi32_h4 phi32_h5 phi64_h1 phi64_h2 phi64_h3 phi64_h4 phi64_h5 \
	phi128_h1 phi128_h1_d7 phi128_h3 phi128_h4 phi128_h5
PLATEAU_DEFS_phi32_h1 := 16 32 1 2 6 32
PLATEAU_DEFS_phi32_h3 := 32 32 3 4 7 32
PLATEAU_DEFS_phi32_h4 := 16 32 4 4 8 32
PLATEAU_DEFS_phi32_h5 := 32 32 5 4 10 32
PLATEAU_DEFS_phi64_h1 := 32 64 1 2 7 32
PLATEAU_DEFS_phi64_h2 := 32 64 2 2 6 24
PLATEAU_DEFS_phi64_h3 := 16 64 3 4 10 32
PLATEAU_DEFS_phi64_h4 := 32 64 4 4 7 32
PLATEAU_DEFS_phi64_h5 := 64 64 5 4 8 32
PLATEAU_DEFS_phi128_h1 := 32 128 1 2 6 32
PLATEAU_DEFS_phi128_h1_d7 := 16 128 1 2 7 32
PLATEAU_DEFS_phi128_h3 := 32 128 3 4 7 32
PLATEAU_DEFS_phi128_h4 := 16 128 4 4 10 32
PLATEAU_DEFS_phi128_h5 := 32 128 5 4 7 32
PLATEAU_SEED ?= 1
PLATEAU_JOBS ?= 7

PLATEAU_SOURCES := \
	rtl/tcj_pkg.sv \
	rtl/units/tcj_plateau.sv \
	rtl/units/tcj_plateau_product.sv \
	rtl/units/tcj_plateau_chk.sv \
	$(PLATEAU_TB_DIR)/tb_plateau_top.sv

# Lint runs elsewhere, so the test build keeps only functional warnings. Each
# run takes seconds, so loops stay rolled and the model is compiled without
# optimisation.
PLATEAU_VERILATOR_FLAGS := --cc --exe --assert -O2 --unroll-count 4 \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	--top-module tb_plateau_top +incdir+rtl

UNIT_TESTS += test-plateau

PLATEAU_BINARIES := $(foreach b,$(PLATEAU_BUILDS),$(BUILD)/plateau/$(b)/Vtb_plateau_top)
PLATEAU_RUNTIME := verilated.o verilated_threads.o

# Build every configuration in parallel, then run them in turn
.PHONY: test-plateau $(addprefix test-plateau-,$(PLATEAU_BUILDS))
test-plateau:
	@echo "test-plateau: building $(words $(PLATEAU_BUILDS)) configurations"
	@$(MAKE) --no-print-directory -j$(PLATEAU_JOBS) $(PLATEAU_BINARIES)
	@$(MAKE) --no-print-directory -k $(addprefix test-plateau-,$(PLATEAU_BUILDS))
	@echo "test-plateau: all $(words $(PLATEAU_BUILDS)) builds passed"

# The Verilator runtime objects do not depend on the configuration, so they
# are compiled once and copied into every build
$(BUILD)/plateau/runtime/.done: $(PLATEAU_TB_DIR)/test.mk
	@mkdir -p $(BUILD)/plateau/runtime
	@$(VERILATOR) $(PLATEAU_VERILATOR_FLAGS) -Mdir $(BUILD)/plateau/runtime -CFLAGS "-O1 -std=c++17" \
	  $(PLATEAU_SOURCES) $(PLATEAU_TB_DIR)/tb_plateau.cpp > $(BUILD)/plateau/runtime/verilate.log 2>&1
	@$(MAKE) -s -C $(BUILD)/plateau/runtime -f Vtb_plateau_top.mk $(PLATEAU_RUNTIME) > $(BUILD)/plateau/runtime/build.log 2>&1
	@touch $@

# Build name, then N_ETA, N_PHI, HALF, GROUP_COLS, DELAY and PAY_W
define PLATEAU_BUILD_RULE
$(BUILD)/plateau/$(1)/Vtb_plateau_top: $(PLATEAU_SOURCES) $(PLATEAU_TB_DIR)/tb_plateau.cpp $(PLATEAU_TB_DIR)/test.mk \
		$(BUILD)/plateau/runtime/.done
	@echo "test-plateau-$(1): building N_ETA $(2) N_PHI $(3) HALF $(4) GROUP_COLS $(5) DELAY $(6) PAY_W $(7)"
	@mkdir -p $(BUILD)/plateau/$(1)
	@$(VERILATOR) $(PLATEAU_VERILATOR_FLAGS) -Mdir $(BUILD)/plateau/$(1) \
	  +define+TCJ_N_ETA=$(2) +define+TCJ_N_PHI=$(3) +define+TB_PLATEAU_HALF=$(4) \
	  +define+TB_PLATEAU_GROUP_COLS=$(5) +define+TB_PLATEAU_DELAY=$(6) +define+TB_PLATEAU_PAY_W=$(7) \
	  -CFLAGS "-O1 -std=c++17 -DTB_N_ETA=$(2) -DTB_N_PHI=$(3) -DTB_HALF=$(4) -DTB_GROUP_COLS=$(5) \
	  -DTB_DELAY=$(6) -DTB_PAY_W=$(7)" \
	  $(PLATEAU_SOURCES) $(PLATEAU_TB_DIR)/tb_plateau.cpp > $(BUILD)/plateau/$(1)/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/plateau/$(1)/verilate.log; exit 1; }
	@cp $(addprefix $(BUILD)/plateau/runtime/,$(PLATEAU_RUNTIME)) $(BUILD)/plateau/$(1)/
	@$(MAKE) -s -C $(BUILD)/plateau/$(1) -f Vtb_plateau_top.mk OPT_FAST=-O0 OPT_SLOW=-O0 \
	  > $(BUILD)/plateau/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/plateau/$(1)/build.log; exit 1; }

test-plateau-$(1): $(BUILD)/plateau/$(1)/Vtb_plateau_top
	@echo "test-plateau-$(1): running"
	@$(BUILD)/plateau/$(1)/Vtb_plateau_top +verilator+rand+reset+2 +verilator+seed+$(PLATEAU_SEED) \
	  +seed=$(PLATEAU_SEED)
endef

$(foreach b,$(PLATEAU_BUILDS),$(eval $(call PLATEAU_BUILD_RULE,$(b),$(word 1,$(PLATEAU_DEFS_$(b))),$(word 2,$(PLATEAU_DEFS_$(b))),$(word 3,$(PLATEAU_DEFS_$(b))),$(word 4,$(PLATEAU_DEFS_$(b))),$(word 5,$(PLATEAU_DEFS_$(b))),$(word 6,$(PLATEAU_DEFS_$(b))))))
