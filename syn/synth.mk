# Synthesis and static timing of a shipped build

# FLOW_HOME (OpenROAD-flow-scripts' flow folder) and PDK_ROOT come from the environment
OPENROAD ?= openroad
SYNTH_CORES ?= 2
SYNTH_DIR := $(abspath $(BUILD))/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SRC=$(CURDIR) NUM_CORES=$(SYNTH_CORES) \
  PDK_ROOT=$(PDK_ROOT) TMPDIR=/tmp

# Build to synthesize, from its file list rtl/tcj_<build>.f. The default
# build keeps its folder top and its report.txt.
SYNTH_BUILD ?= default
SYNTH_NAME = $(if $(filter default,$(SYNTH_BUILD)),top,$(SYNTH_BUILD))
SYNTH_REPORT = $(SYNTH_DIR)/report$(if $(filter default,$(SYNTH_BUILD)),,-$(SYNTH_BUILD)).txt

SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SYNTH_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SYNTH_SRAMS := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist
SYNTH_LIBS_slow := $(SYNTH_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach m,$(SYNTH_SRAMS),$(SYNTH_SRAM_DIR)/$(m)_slow_1p08V_125C.lib)
SYNTH_LIBS_fast := $(SYNTH_LIB_DIR)/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(foreach m,$(SYNTH_SRAMS),$(SYNTH_SRAM_DIR)/$(m)_fast_1p32V_m55C.lib)
SYNTH_RESULT = results/ihp-sg13g2/$(1)/base/$(2)

.PHONY: synth synth-check-env synth-ref synth-build synth-timing

synth-check-env:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "synth: FLOW_HOME does not name the flow folder"; exit 1; }
	@[ -n "$(PDK_ROOT)" ] && [ -d "$(PDK_ROOT)/ihp-sg13g2" ] || { echo "synth: PDK_ROOT holds no ihp-sg13g2"; exit 1; }
	@[ -f rtl/tcj_$(SYNTH_BUILD).f ] || { echo "synth: no file list rtl/tcj_$(SYNTH_BUILD).f"; exit 1; }

# Time the reference stage and the build at both corners, then report
define synth_timing
@echo "synth: timing the reference stage at the slow corner"
@$(call synth_sta,ref,tcj_stage_ref,slow,)
@echo "synth: timing the $(SYNTH_BUILD) build at the slow and fast corners"
@[ -f $(SYNTH_DIR)/$(SYNTH_NAME)/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v) ] || \
  { echo "synth: no netlist of the $(SYNTH_BUILD) build in $(SYNTH_DIR)/$(SYNTH_NAME)"; exit 1; }
@limit=$$($(PYTHON) scripts/synth_report.py --reference $(SYNTH_DIR)/sta/ref/slow) || exit 1; \
echo "synth: reference stage takes $$limit ns"; \
$(call synth_sta,$(SYNTH_NAME),tcj_top,slow,$$limit) && \
$(call synth_sta,$(SYNTH_NAME),tcj_top,fast,$$limit)
@$(PYTHON) scripts/synth_report.py --sta $(SYNTH_DIR)/sta/$(SYNTH_NAME) \
  --build $(SYNTH_BUILD) \
  --reference $(SYNTH_DIR)/sta/ref/slow \
  --netlist $(SYNTH_DIR)/$(SYNTH_NAME)/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v) \
  --elaborated $(SYNTH_DIR)/$(SYNTH_NAME)/$(call SYNTH_RESULT,tcj_top,1_1_yosys_canonicalize.rtlil) \
  --liberty $(SYNTH_LIBS_slow) \
  --logs $(SYNTH_DIR)/$(SYNTH_NAME)/logs/ihp-sg13g2/tcj_top/base \
  --out $(SYNTH_REPORT)
endef

# Synthesize the reference stage and the build, time both, report
synth: synth-check-env synth-ref synth-build
	$(synth_timing)

# Time and report a build that is already synthesized
synth-timing: synth-check-env synth-ref
	$(synth_timing)

synth-ref:
	@echo "synth: reference stage, flow log in $(SYNTH_DIR)/ref/synth.log"
	@$(call synth_fresh,ref,tcj_stage_ref)
	@$(SYNTH_FLOW) WORK_HOME=$(SYNTH_DIR)/ref DESIGN_NAME=tcj_stage_ref synth \
	  > $(SYNTH_DIR)/ref/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/ref/synth.log; exit 1; }

synth-build: synth-check-env
	@echo "synth: $(SYNTH_BUILD) build, flow log in $(SYNTH_DIR)/$(SYNTH_NAME)/synth.log"
	@$(call synth_fresh,$(SYNTH_NAME),tcj_top,$(CURDIR)/rtl/tcj_$(SYNTH_BUILD).f)
	@start=$$(date +%s); \
	$(SYNTH_FLOW) WORK_HOME=$(SYNTH_DIR)/$(SYNTH_NAME) TCJ_BUILD=$(SYNTH_BUILD) synth \
	  > $(SYNTH_DIR)/$(SYNTH_NAME)/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/$(SYNTH_NAME)/synth.log; exit 1; }; \
	echo "synth: $(SYNTH_BUILD) build took $$(( $$(date +%s) - start )) s"

# Start a flow folder afresh when the configuration, the keep script, the
# constraints or the build's file list changed, because the flow tracks only
# the sources: name, top, further setup files
SYNTH_SETUP := $(CURDIR)/syn/config.mk $(CURDIR)/syn/keep.tcl $(CURDIR)/syn/tcj_top.sdc
synth_fresh = netlist=$(SYNTH_DIR)/$(1)/$(call SYNTH_RESULT,$(2),1_2_yosys.v); \
  if [ -f $$netlist ] && [ -n "$$(find $(SYNTH_SETUP) $(3) -newer $$netlist)" ]; then \
    echo "synth: setup changed, restarting $(SYNTH_DIR)/$(1)"; rm -rf $(SYNTH_DIR)/$(1); fi; \
  mkdir -p $(SYNTH_DIR)/$(1)

# Time one netlist at one corner in OpenROAD, after buffering its high-fanout
# nets: name, top, corner, stage limit
SYNTH_LEF_DIR := $(FLOW_HOME)/platforms/ihp-sg13g2/lef
SYNTH_LEFS := $(SYNTH_LEF_DIR)/sg13g2_tech.lef $(SYNTH_LEF_DIR)/sg13g2_stdcell.lef \
  $(foreach m,$(SYNTH_SRAMS),$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/$(m).lef)
synth_sta = mkdir -p $(SYNTH_DIR)/sta/$(1)/$(3) && \
  STA_NETLIST=$(SYNTH_DIR)/$(1)/$(call SYNTH_RESULT,$(2),1_2_yosys.v) STA_TOP=$(2) \
  STA_LIBS="$(SYNTH_LIBS_$(3))" STA_LEFS="$(SYNTH_LEFS)" STA_REPAIR=1 \
  STA_SDC=$(CURDIR)/syn/tcj_top.sdc \
  STA_OUT=$(SYNTH_DIR)/sta/$(1)/$(3) STA_STAGE_LIMIT=$(4) \
  $(OPENROAD) -no_init -no_splash -threads 2 -exit scripts/synth_sta.tcl \
  > $(SYNTH_DIR)/sta/$(1)/$(3)/sta.log 2>&1 || \
  { tail -n 20 $(SYNTH_DIR)/sta/$(1)/$(3)/sta.log; exit 1; }

-include syn/netlist.mk
