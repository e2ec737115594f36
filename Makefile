# Tisdale-CJT build and test entry points

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
export TMPDIR ?= /tmp

# Cache Verilator's C++ compiles when ccache is installed. The cache is kept in
# the build folder so that an empty HOME works, and paths below the base folder
# are made relative so that every planted fault's copy of the tree shares it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

BUILDS := default eta16 eta64 phi32 phi128 win7 win11 jet6 jet16 small
LINT_WAIVERS := rtl/lint/waivers.vlt

.PHONY: all ci lint elab elab-design test unit-tests top-tests coverage formal mutants clean
all: lint elab test

# Unit and top-level tests add themselves to these lists
UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TARGETS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/model/model.mk
-include dv/tb/tb.mk
-include cov/coverage.mk
-include $(sort $(wildcard formal/*/formal.mk))

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint $*: verilator -Wall"
	@$(VERILATOR) --lint-only -Wall --timing $(LINT_WAIVERS) -f rtl/tcj_$*.f --top-module tcj_top
	@echo "lint $*: slang"
	@$(SLANG) --quiet --top tcj_top -f rtl/tcj_$*.f
	@echo "lint $*: clean"

# Elaborate the default build in Yosys and reject latches, loops and bad
# drivers (elab-design). Read each shipped build as make synth does, with the
# units kept and everything below them flattened, and reject a path without a
# flop from an input to an output of a unit or of the top, but the towers
# through tcj_perm (elab-ports-<build>), or from an input of a unit to an input
# pin of a RAM inside it (elab-macros-<build>). Both run syn/ports.tcl.
ELAB_CHECKS := ports macros
ELAB_TITLE_ports := port check
ELAB_TITLE_macros := macro input check
ELAB_STEPS := elab-design $(foreach check,$(ELAB_CHECKS),$(addprefix elab-$(check)-,$(BUILDS)))
ELAB_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(file <rtl/tcj_$(1).f)))

# Raise read_slang's unroll limit from 4,000 to 8,000, because the rank merge
# of tcj_sort_merge takes just over 4,000 loop steps in one block at N_JET 16
ELAB_READ = read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --unroll-limit 8000 \
	$(call ELAB_DEFINES,$(1)) -f rtl/tcj_rtl.f --top tcj_top

elab: $(ELAB_STEPS)
	@echo "elab: clean"

elab-design:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang on the default build, latches, loops and drivers"
	@$(YOSYS) -q -l $(BUILD)/elab/design.log -s syn/elab.ys || \
	  { echo "elab: the design check failed, log in $(BUILD)/elab/design.log"; exit 1; }
	@echo "elab: design check clean"

$(filter-out elab-design,$(ELAB_STEPS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(ELAB_TITLE_$(firstword $(subst -, ,$*))) on the $(lastword $(subst -, ,$*)) build"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p '$(call ELAB_READ,$(lastword $(subst -, ,$*))); tcl syn/ports.tcl $(firstword $(subst -, ,$*))' || \
	  { echo "elab: $(ELAB_TITLE_$(firstword $(subst -, ,$*))) failed, log in $(BUILD)/elab/$*.log"; exit 1; }
	@echo "elab: $(ELAB_TITLE_$(firstword $(subst -, ,$*))) clean"

unit-tests: $(UNIT_TESTS)
top-tests: $(TOP_TESTS)
test: unit-tests top-tests
formal: $(FORMAL_TARGETS)
	@[ -n "$(FORMAL_TARGETS)" ] || { echo "formal: no proof is defined"; exit 1; }

# Planted faults, each run on a copy of the tree against its catching test
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))
mutants:
	@$(PYTHON) scripts/mutants.py run-all --jobs $(MUTANT_JOBS)

# Run every CI step in parallel, keep going, and print the totals. Make starts
# the steps in list order, so the longest go first. Each shipped build is linted
# and checked by make elab, and each corner build tested, in steps of its own,
# so that they start together.
CI_FIRST_STEPS := mutants coverage test-top $(addprefix test-corner-,eta64 phi128 eta16 win11 jet16 win7 jet6 phi32 small) \
	test-tx test-spy test-jet test-egc
CI_STEPS = $(CI_FIRST_STEPS) $(filter-out $(CI_FIRST_STEPS),$(addprefix lint-,$(BUILDS)) $(ELAB_STEPS) $(UNIT_TESTS) \
	$(TOP_TESTS) formal)
CI_JOBS ?= $(shell nproc)
CI_DIR := $(BUILD)/ci

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@echo "ci: $(words $(CI_STEPS)) steps, $(CI_JOBS) jobs, logs in $(CI_DIR)"
	@$(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-step-,$(CI_STEPS)) || true
	@pass=0; fail=0; \
	for step in $(CI_STEPS); do \
	  result=$$(cat $(CI_DIR)/$$step.result 2>/dev/null || echo missing); \
	  if [ "$$result" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "ci: $$step $$result, last lines:"; \
	    tail -n 20 $(CI_DIR)/$$step.log 2>/dev/null; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# The accuracy run reuses the default top that test-top builds
ci-step-accuracy: ci-step-test-top

# Build folders that no other step reads, emptied when their step ends, pass or
# fail. Logs and case results stay. The default top is kept for the accuracy run.
CI_DROP_coverage = $(COV_DIR)/obj $(COV_BINARY)
$(foreach build,$(TB_CORNERS),$(eval CI_DROP_test-corner-$(build) = $(BUILD)/top-$(build)))
CI_DROP_UNITS := cal csr ctl egc jet perm plateau rx sort spy sum tx
$(foreach unit,$(CI_DROP_UNITS),$(eval CI_DROP_test-$(unit) = $(BUILD)/$(unit)))

ci-step-%:
	@echo "ci: $* started"
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; then echo pass > $(CI_DIR)/$*.result; \
	else echo fail > $(CI_DIR)/$*.result; fi; \
	$(if $(CI_DROP_$*),find $(CI_DROP_$*) -type f ! -name '*.log' ! -name '*.result' -delete 2>/dev/null; \
	find $(CI_DROP_$*) -depth -type d -empty -delete 2>/dev/null;) \
	echo "ci: $* $$(cat $(CI_DIR)/$*.result) after $$(( $$(date +%s) - start )) s"

clean:
	rm -rf $(BUILD)
-include syn/synth.mk
-include syn/pnr.mk
