# Reorderer unit testbench

UNIT_TESTS += test-perm

PERM_BUILD := $(BUILD)/perm
PERM_MAP_SIZES := 16x32 32x32
PERM_SIZES := $(PERM_MAP_SIZES) 16x64 32x64 32x128 64x64
PERM_SEED := 7
PERM_DELAY_SEEDS := 1 2 3 4 5 6 7 8
PERM_RTL := rtl/tcj_pkg.sv rtl/tcj_perm_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_arrival_if.sv \
	rtl/if/tcj_raw_strip_if.sv rtl/tcj_ram_sp.sv rtl/units/tcj_perm_delay.sv \
	rtl/units/tcj_copy.sv rtl/units/tcj_copies.sv rtl/units/tcj_perm_sp.sv rtl/units/tcj_perm_ss.sv \
	rtl/units/tcj_perm.sv rtl/units/tcj_perm_chk.sv rtl/units/tcj_perm_select_chk.sv
PERM_TB := dv/unit/perm/tb_perm.sv
PERM_VFLAGS := --cc --exe --main --timing --assert --x-initial unique \
	-CFLAGS -O1 -Irtl -Idv/unit/perm
PERM_RUNTIME := verilated.o verilated_threads.o verilated_timing.o

perm_dims = $(subst x, ,$(1))
perm_size = +define+TCJ_N_ETA=$(word 1,$(call perm_dims,$(1))) \
	+define+TCJ_N_PHI=$(word 2,$(call perm_dims,$(1)))

.PHONY: test-perm test-perm-elab
.PRECIOUS: $(PERM_BUILD)/%/Vtb_perm.mk

# The Verilator runtime objects do not depend on the design, so they are
# compiled once and copied into every size's build. A build with one map
# compiles fastest as a single file, one with many maps in parallel.
$(PERM_BUILD)/runtime/.done: dv/unit/perm/test.mk
	@mkdir -p $(PERM_BUILD)/runtime
	$(VERILATOR) $(PERM_VFLAGS) --top-module tb_perm $(call perm_size,16x64) \
		-Mdir $(PERM_BUILD)/runtime $(PERM_RTL) $(PERM_TB) > $(PERM_BUILD)/runtime/verilate.log
	$(MAKE) -s -C $(PERM_BUILD)/runtime -f Vtb_perm.mk $(PERM_RUNTIME)
	@touch $@

$(PERM_BUILD)/%/Vtb_perm.mk: $(PERM_RTL) $(PERM_TB) dv/unit/perm/perm_maps.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(PERM_VFLAGS) --top-module tb_perm $(call perm_size,$*) -Mdir $(@D) \
		$(PERM_RTL) $(PERM_TB) > $(@D)/verilate.log

$(PERM_BUILD)/%/Vtb_perm: $(PERM_BUILD)/%/Vtb_perm.mk $(PERM_BUILD)/runtime/.done
	cp $(addprefix $(PERM_BUILD)/runtime/,$(PERM_RUNTIME)) $(@D)/
	$(MAKE) -s -C $(@D) -f Vtb_perm.mk \
		VM_PARALLEL_BUILDS=$(if $(filter $*,$(PERM_MAP_SIZES)),1,0) > $(@D)/build.log

# The delay line alone, at every depth from 1 to 12. It runs from several
# random initial states, because a pointer that starts out of range only shows
# when the reset fails to clear it.
PERM_DELAY_RTL := rtl/tcj_pkg.sv rtl/tcj_perm_pkg.sv rtl/tcj_ram_sp.sv rtl/units/tcj_perm_delay.sv

$(PERM_BUILD)/delay/Vtb_perm_delay: $(PERM_DELAY_RTL) dv/unit/perm/tb_perm_delay.sv \
		$(PERM_BUILD)/runtime/.done
	@mkdir -p $(@D)
	$(VERILATOR) $(PERM_VFLAGS) --top-module tb_perm_delay \
		-Mdir $(@D) $(PERM_DELAY_RTL) dv/unit/perm/tb_perm_delay.sv > $(@D)/verilate.log
	cp $(addprefix $(PERM_BUILD)/runtime/,$(PERM_RUNTIME)) $(@D)/
	$(MAKE) -s -C $(@D) -f Vtb_perm_delay.mk VM_PARALLEL_BUILDS=0 > $(@D)/build.log

# A map that is not a bijection must stop elaboration
test-perm-elab:
	@mkdir -p $(PERM_BUILD)
	@if $(SLANG) -Irtl $(filter-out %_chk.sv,$(PERM_RTL)) \
		dv/unit/perm/bad_map.sv --top bad_map > $(PERM_BUILD)/bad_map.log 2>&1; then \
		echo "FAIL test-perm-elab: a bad link map elaborated"; exit 1; \
	elif grep -q "not a bijection" $(PERM_BUILD)/bad_map.log; then \
		echo "PASS test-perm-elab: a bad link map stops elaboration"; \
	else \
		echo "FAIL test-perm-elab: elaboration failed for another reason"; \
		cat $(PERM_BUILD)/bad_map.log; exit 1; \
	fi

# Build the sizes two at a time, then run them in turn
test-perm: test-perm-elab
	@$(MAKE) --no-print-directory -j2 $(foreach size,$(PERM_SIZES),$(PERM_BUILD)/$(size)/Vtb_perm) \
		$(PERM_BUILD)/delay/Vtb_perm_delay
	@set -o pipefail; for seed in $(PERM_DELAY_SEEDS); do \
		$(PERM_BUILD)/delay/Vtb_perm_delay +verilator+seed+$$seed +verilator+rand+reset+2 \
			2>&1 | tee $(PERM_BUILD)/delay/run-$$seed.log | grep "^PASS\|^FAIL\|ERROR" || \
			{ echo "FAIL test-perm: delay line, seed $$seed"; exit 1; }; \
	done
	@set -o pipefail; for size in $(PERM_SIZES); do \
		$(PERM_BUILD)/$$size/Vtb_perm +verilator+seed+$(PERM_SEED) +verilator+rand+reset+2 \
			2>&1 | tee $(PERM_BUILD)/$$size/run.log | grep -v "^- " || \
			{ echo "FAIL test-perm: $$size"; exit 1; }; \
	done
	@echo "PASS test-perm: delay line and sizes $(PERM_SIZES)"
