# Layout of the synthesized units

# Blocks come out of the hierarchical netlist of make synth
PNR_CORES ?= 2
PNR_JOBS ?= 2
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_NETLIST ?= $(SYNTH_DIR)/top/$(call SYNTH_RESULT,tcj_top,1_2_yosys.v)

# Units under about 60,000 cells go whole. Of the larger units, the RAM banks
# of tcj_cal and the largest repeated sub-modules go alone.
PNR_BLOCKS ?= tcj_spy tcj_lut_banks_1 tcj_rx tcj_perm tcj_ctl tcj_csr tcj_tx \
  tcj_egc_slot tcj_sort_net_2 tcj_sort_merge_0 tcj_jet_pu tcj_sum_mht tcj_cordic

# Call the flow with make flags of its own, because it fails to find its
# constraint copies when run with -k or -j
PNR_FLOW = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SRC=$(CURDIR) NUM_CORES=$(PNR_CORES) \
  PDK_ROOT=$(PDK_ROOT) TMPDIR=/tmp POST_FINAL_REPORT_TCL=$(CURDIR)/syn/pnr/final.tcl

.PHONY: pnr pnr-extract

# Lay out every block, at most PNR_JOBS at once, then check and tabulate
pnr: synth-check-env
	@[ -f "$(PNR_NETLIST)" ] || { echo "pnr: no netlist at $(PNR_NETLIST), run make synth first"; exit 1; }
	@$(MAKE) --no-print-directory pnr-extract
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS)); \
	status=$$?; \
	$(PYTHON) scripts/pnr_report.py --build default \
	  $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)) && [ $$status -eq 0 ]

# Cut each block with its sub-modules out of the netlist
pnr-extract:
	@mkdir -p $(PNR_DIR)/netlist
	@echo "pnr: extracting $(words $(PNR_BLOCKS)) blocks, log in $(PNR_DIR)/netlist/extract.log"
	@PNR_NETLIST=$(PNR_NETLIST) PNR_BLOCKS="$(PNR_BLOCKS)" PNR_OUT=$(PNR_DIR)/netlist \
	  PNR_LIBS="$(SYNTH_LIBS_slow)" $(YOSYS) -c syn/pnr/extract.tcl \
	  > $(PNR_DIR)/netlist/extract.log 2>&1 || { tail -n 20 $(PNR_DIR)/netlist/extract.log; exit 1; }

# Run one block from its netlist to the final report in one call, and afresh
# unless it finished with the same netlist and setup. A second call of the
# flow would run it all again, because synthesis from a netlist leaves no
# canonical design for the flow to date
PNR_SETUP := $(CURDIR)/syn/config.mk $(CURDIR)/syn/tcj_top.sdc $(CURDIR)/syn/pnr/pdn.tcl \
  $(CURDIR)/syn/pnr/final.tcl
pnr-block-%:
	@work=$(PNR_DIR)/$*; done=$$work/reports/ihp-sg13g2/$*/base/6_pnr_check.rpt; \
	if [ -f $$done ] && [ -z "$$(find $(PNR_SETUP) $(wildcard $(CURDIR)/syn/pnr/$*.mk) $(PNR_DIR)/netlist/$*.v -newer $$done)" ]; then \
	  echo "pnr: $* up to date"; exit 0; fi; \
	rm -rf $$work; mkdir -p $$work; \
	echo "pnr: $* started, flow log in $$work/flow.log"; \
	start=$$(date +%s); \
	$(PNR_FLOW) WORK_HOME=$$work DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(PNR_DIR)/netlist/$*.v \
	  synth finish > $$work/flow.log 2>&1 || { echo "pnr: $* failed"; tail -n 20 $$work/flow.log; exit 1; }; \
	echo "pnr: $* done after $$(( $$(date +%s) - start )) s"
