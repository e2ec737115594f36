# Coverage of the default top

COV_DIR := $(BUILD)/cov
COV_BINARY := $(COV_DIR)/Vtcj_tb
COV_JOBS ?= 4
COV_DEAD_TIME_EVENTS ?= 1000
COV_VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
# Compile the cold code without optimisation. Its coverage setup is one function
# with a call per point, which takes gcc over twenty minutes at -O1 and runs once.
COV_FLAGS := --coverage-line --coverage-user --build-jobs $(COV_JOBS) -MAKEFLAGS "OPT_SLOW=-O0"
COV_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/if/*.sv rtl/units/*.sv) \
	$(wildcard dv/tb/*.cpp dv/tb/*.h dv/tb/tb.mk dv/model/*.cpp dv/model/*.h) \
	cov/tcj_cov_dump.sv cov/tcj_cov_points.sv cov/tcj_cov_dump.cpp cov/coverage.mk

# Same cases as test-top, with a shorter dead-time run and no played dead-time run
COV_CASES = $(addsuffix :1,$(filter-out dead_time,$(TB_TESTS))) \
	$(addprefix random:,$(TB_RANDOM_SEEDS)) $(addprefix random_faults:,$(TB_RANDOM_SEEDS)) \
	dead_time:1:$(COV_DEAD_TIME_EVENTS)

.PHONY: coverage

$(COV_BINARY): $(COV_DEPS)
	@$(if $(TB_VFLAGS),true,echo "cov: dv/tb/tb.mk is not included so the top cannot be built"; exit 1)
	@mkdir -p $(COV_DIR)
	@echo "cov: verilating the default top with coverage (log in $(COV_DIR)/build.log)"
	@$(TB_VERILATOR) $(TB_VFLAGS) $(COV_FLAGS) -f rtl/tcj_default.f cov/tcj_cov_dump.sv cov/tcj_cov_points.sv \
	  -Mdir $(COV_DIR)/obj -o Vtcj_tb \
	  $(abspath $(TB_SRCS) $(TB_MODEL_SRCS) cov/tcj_cov_dump.cpp) > $(COV_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(COV_DIR)/build.log; echo "cov: the coverage top does not build"; exit 1; }
	@cp $(COV_DIR)/obj/Vtcj_tb $@
	@echo "cov: built $@"

# Run, merge, annotate and report, and fail on a failed case or a missed figure
coverage: $(COV_BINARY)
	@set -o pipefail; status=0; \
	bash cov/run_cases.sh $< $(COV_DIR)/data $(COV_DIR)/logs $(COV_JOBS) $(COV_CASES) || status=1; \
	echo "cov: merging into $(COV_DIR)/merged.dat"; \
	rm -rf $(COV_DIR)/annotate; \
	if $(COV_VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat && \
	   $(COV_VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate $(COV_DIR)/merged.dat && \
	   $(COV_VERILATOR_COVERAGE) --report summary,hier $(COV_DIR)/merged.dat > $(COV_DIR)/summary.txt; then \
	  echo "cov: annotated sources in $(COV_DIR)/annotate"; \
	  $(PYTHON) cov/coverage_report.py $(COV_DIR)/merged.dat cov/exclusions.tsv | tee $(COV_DIR)/report.txt || status=1; \
	else \
	  echo "cov: verilator_coverage failed"; status=1; \
	fi; \
	exit $$status
