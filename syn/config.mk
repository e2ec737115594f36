# Tisdale-CJT flow configuration

SRC ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME ?= tcj_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

# Read the default build, or the reference adder stage
ifeq ($(DESIGN_NAME),tcj_stage_ref)
export VERILOG_FILES = $(SRC)/syn/tcj_stage_ref.sv
else
# Expand the nested file lists of the default build
tcj_file_list = $(if $(1),$(foreach word,$(filter-out -f +%,$(file <$(SRC)/$(1))),$(if \
  $(filter %.f,$(word)),$(call tcj_file_list,$(word)),$(SRC)/$(word))))
export VERILOG_FILES = $(call tcj_file_list,rtl/tcj_rtl.f)
export VERILOG_INCLUDE_DIRS = $(SRC)/rtl
# Take the parameters of a shipped build from its file list
TCJ_BUILD ?= default
tcj_build_defines = $(patsubst +define+%,-D %,$(filter +define+%,$(file <$(SRC)/rtl/tcj_$(TCJ_BUILD).f)))
export VERILOG_DEFINES = -D TCJ_SRAM_IHP $(tcj_build_defines)
endif
export SDC_FILE = $(SRC)/syn/tcj_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Keep every unit and sub-unit as a module of its own, so that ABC maps one
# module at a time, and flatten only the small arithmetic helpers. With every
# module kept, ABC ran about 500 times at 25 s each. With the units flattened,
# ABC was killed on the e/gamma unit with Yosys at 13 GB. read_slang names every
# module after its instance path, so SYNTH_KEEP_MODULES cannot list them and
# the script marks them.
export SYNTH_HIERARCHICAL = 0
export SYNTH_CANONICALIZE_TCL = $(SRC)/syn/keep.tcl

# Map with ABC's area script. The speed script repeats its mapping five times
# and took about 25 s for each of the 500 modules. Both scripts size cells
# against the clock.
export ABC_AREA = 1

# Allow the reorderer's wide, shallow delay lines in flops. Its longest one
# holds 16 words of 832 bits (13,312 bits), which in macros would use 7 of
# their 64 rows. A larger array must still go to a macro.
export SYNTH_MEMORY_MAX_BITS = 16384

# Corners and SRAM macro views
export CORNERS = slow fast
SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Layout
export CORE_UTILIZATION = 40
export HOLD_SLACK_MARGIN = 0.2

# Drop the synthesis buffers at floorplan instead of repairing timing there.
# Before placement the reset and enable nets are unbuffered, so the repair
# cannot converge on them.
export REMOVE_ABC_BUFFERS = 1
export PDN_TCL = $(SRC)/syn/pnr/pdn.tcl
export MAKE_TRACKS = $(SRC)/syn/pnr/tracks.tcl
export FASTROUTE_TCL = $(SRC)/syn/pnr/routing.tcl

# Drive every block output through a delay cell, because the last hold repair
# sees the clock tree slower than it is once routed, and an output is timed
# against the clock pin alone (syn/pnr/output_ports.tcl)
export POST_GLOBAL_PLACE_TCL = $(SRC)/syn/pnr/output_ports.tcl

# Spread the cells over the whole core instead of packing them to 65% and
# leaving the rest empty, because the dense clusters left more Metal2 pin
# pads than the detailed router could place
export PLACE_DENSITY_LB_ADDON = 0.2

# Layout settings of one block, where it needs its own
-include $(SRC)/syn/pnr/$(DESIGN_NAME).mk
