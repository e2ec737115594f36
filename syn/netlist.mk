# Netlist tests of the synthesized default build

# The netlist of make synth, or another one given on the command line with its lane count
NETLIST ?= $(SYNTH_DIR)/top/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v)
NETLIST_LANES ?= 16
NETLIST_CASE ?= random:1:25
NETLIST_STEPS ?= sram verilator icarus
NETLIST_BUILD_TIMEOUT ?= 3600
NETLIST_RUN_TIMEOUT ?= 3600
NETLIST_KNOWN_CYCLES ?= 1000
NETLIST_JOBS ?= 2

# Compile the netlist's C++ without optimization, because gcc takes long over it and the test runs few cycles
NETLIST_OPT ?= -O0

.PHONY: netlist-test

netlist-test: synth-check-env
	@NETLIST=$(abspath $(NETLIST)) NETLIST_DIR=$(abspath $(BUILD))/netlist \
	  NETLIST_LIB=$(SYNTH_LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib \
	  NETLIST_PDK_CELLS=$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog \
	  NETLIST_LANES=$(NETLIST_LANES) NETLIST_CASE=$(NETLIST_CASE) \
	  NETLIST_BUILD_TIMEOUT=$(NETLIST_BUILD_TIMEOUT) NETLIST_RUN_TIMEOUT=$(NETLIST_RUN_TIMEOUT) \
	  NETLIST_KNOWN_CYCLES=$(NETLIST_KNOWN_CYCLES) NETLIST_JOBS=$(NETLIST_JOBS) NETLIST_OPT=$(NETLIST_OPT) \
	  NETLIST_TB_SRCS="$(abspath $(TB_SRCS) $(TB_MODEL_SRCS))" \
	  VERILATOR=$(VERILATOR) YOSYS=$(YOSYS) \
	  bash dv/gl/run_netlist.sh $(NETLIST_STEPS)
