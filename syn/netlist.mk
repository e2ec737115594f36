# Netlist tests of the synthesized builds

# The netlist of make synth for Verilator, and the N_PHI 32 build's netlist for Icarus, because Icarus needs
# about 9.6 kB for every cell and the default build's netlist would need over 10 GB
NETLIST ?= $(SYNTH_DIR)/top/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v)
NETLIST_CORNER ?= phi32
NETLIST_ICARUS ?= $(SYNTH_DIR)/$(NETLIST_CORNER)/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v)
NETLIST_ICARUS_LANES ?= 8
NETLIST_CASE ?= random:1:25
NETLIST_STEPS ?= sram verilator icarus
NETLIST_BUILD_TIMEOUT ?= 3600
NETLIST_RUN_TIMEOUT ?= 3600
NETLIST_KNOWN_CYCLES ?= 1000
NETLIST_JOBS ?= 2

# Cap each process of the tests at 10 GB of virtual memory
NETLIST_MEMORY ?= 10485760

# Modules to empty before Icarus, with their outputs tied low or, with NETLIST_TIE_LOW=0, floating
NETLIST_EMPTY ?=
NETLIST_TIE_LOW ?= 1

# Compile the netlist's C++ without optimization, because gcc takes long over it and the test runs few cycles
NETLIST_OPT ?= -O0

.PHONY: netlist-test netlist-rtl-case netlist-fresh

# The bench is compiled with the netlist from the testbench sources of this tree. Pass the same case on the
# RTL first, with the top that tb.mk rebuilds whenever a design or testbench source changes, so that a bench
# out of step with the design fails in minutes on the RTL and not after an hour on every frame of the netlist
NETLIST_CHECKS := $(if $(filter verilator,$(NETLIST_STEPS)),netlist-rtl-case netlist-fresh)

netlist-test: synth-check-env $(NETLIST_CHECKS)
	@NETLIST=$(abspath $(NETLIST)) NETLIST_ICARUS=$(abspath $(NETLIST_ICARUS)) \
	  NETLIST_DIR=$(abspath $(BUILD))/netlist NETLIST_MEMORY=$(NETLIST_MEMORY) \
	  NETLIST_LIB=$(SYNTH_LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib \
	  NETLIST_PDK_CELLS=$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog \
	  NETLIST_ICARUS_LANES=$(NETLIST_ICARUS_LANES) NETLIST_CASE=$(NETLIST_CASE) \
	  NETLIST_BUILD_TIMEOUT=$(NETLIST_BUILD_TIMEOUT) NETLIST_RUN_TIMEOUT=$(NETLIST_RUN_TIMEOUT) \
	  NETLIST_KNOWN_CYCLES=$(NETLIST_KNOWN_CYCLES) NETLIST_JOBS=$(NETLIST_JOBS) NETLIST_OPT=$(NETLIST_OPT) \
	  NETLIST_EMPTY="$(NETLIST_EMPTY)" NETLIST_TIE_LOW=$(NETLIST_TIE_LOW) \
	  NETLIST_TB_SRCS="$(abspath $(TB_SRCS) $(TB_MODEL_SRCS))" \
	  VERILATOR=$(VERILATOR) \
	  bash dv/gl/run_netlist.sh $(NETLIST_STEPS)

# Synthesize the corner build for Icarus with the flow of make synth
.PHONY: netlist-synth-corner
netlist-synth-corner:
	@$(MAKE) --no-print-directory synth-build SYNTH_BUILD=$(NETLIST_CORNER)

netlist-rtl-case: $(BUILD)/top-default/Vtcj_tb
	@echo "netlist: case $(NETLIST_CASE) on the RTL with the bench of this tree"
	@bash $(TB_DIR)/run_tests.sh $< $(BUILD)/netlist/rtl-case 1 $(NETLIST_CASE) || \
	  { echo "netlist: the bench fails on the RTL, so the netlist is not run"; exit 1; }

# Refuse a netlist older than a design source, because the bench follows the sources of this tree
NETLIST_RTL_SRCS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/if/*.sv rtl/units/*.sv)
netlist-fresh:
	@if [ -f "$(NETLIST)" ]; then \
	  newer=$$(for source in $(NETLIST_RTL_SRCS); do [ $$source -nt "$(NETLIST)" ] && echo $$source; done); \
	  if [ -n "$$newer" ]; then \
	    echo "netlist: $(NETLIST) is older than" $$newer; \
	    echo "netlist: run make synth again"; exit 1; \
	  fi; \
	fi
