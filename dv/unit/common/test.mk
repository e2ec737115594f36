# Build and run rules shared by the unit tests

UNIT_COMMON := dv/unit/common
UNIT_CLOCK_MAIN := $(UNIT_COMMON)/tb_clock_main.cpp
UNIT_STRIP_HARNESS := $(UNIT_COMMON)/tb_xorshift_pkg.sv $(UNIT_COMMON)/tb_strip_plan.svh \
	$(UNIT_CLOCK_MAIN) $(UNIT_COMMON)/test.mk

# Verilate a testbench clocked by the shared C++ main. The models run for well
# under a second, so the C++ is built without optimisation.
# Arguments: build folder, top module, sources, defines
define UNIT_CLOCKED_BUILD
	mkdir -p $(1)
	$(VERILATOR) --cc --exe --build --assert -O1 --build-jobs 2 \
		-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
		--x-assign unique --x-initial unique -Wno-fatal \
		$(4) +incdir+rtl +incdir+$(UNIT_COMMON) --top-module $(2) --prefix Vtb_unit -o V$(2) \
		--Mdir $(1) $(3) $(abspath $(UNIT_CLOCK_MAIN))
endef

# Verilate a testbench that runs its own clock under --timing.
# Arguments: build folder, top module, sources, defines, further options
define UNIT_TIMED_BUILD
	@mkdir -p $(1)
	@$(VERILATOR) --binary --timing --assert -O2 --build-jobs 2 $(5) -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(4) -Irtl \
	  --top-module $(2) -Mdir $(1) -o V$(2) $(3) >/dev/null
endef

# Run every build of a unit in turn on one seed.
# Arguments: test name, build folder, binary name, builds, seed
define UNIT_RUN_BUILDS
	@for c in $(4); do \
		echo "$(1): build $$c"; \
		$(2)/$$c/$(3) +verilator+rand+reset+2 +verilator+seed+$(5) || exit 1; \
	done
endef
