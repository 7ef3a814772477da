# Team tool commands, included by the top Makefile.

GATESYN ?= gatesyn
LAYPNR  ?= laypnr
POPPY   ?= poppy
EQCHECK ?= eqcheck

FLOW_TOOLS := $(GATESYN) $(POPPY)

# Simulator hook for dv/run_tests.sh
SIM_RUN := $(CURDIR)/tools/sim.sh

# Synthesis lint: no latches, loops, undriven or multiply driven nets
MACRO_OURS = $(foreach file,$(shell cat $(MACROS_F)),--ours $(file))
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches $(MACRO_OURS) -f $(DESIGN_F)

# Synthesis at the slow corner, macros as black boxes
SYNTH_CMD = $(GATESYN) $(CURDIR)/tools/synth.tcl $(TOP) $(DESIGN_F) $(SYNTH_DIR) $(SDC_FILE) $(NPROC) $(SYNTH_LIB_FILES) $(SYNTH_MACRO_LIB_FILES)
SYNTH_REPORT_CMD = bash $(CURDIR)/tools/synth_report.sh $(SYNTH_DIR)/synth.log $(SYNTH_DIR)/report.txt

# The router runs the stock flow in place of OpenROAD
PNR_EXE := $(shell command -v $(LAYPNR) 2>/dev/null)

# One unit alone for layout, with the inner stages kept for the equivalence check
UNIT_SYNTH_CMD = SYNTH_STAGES_DIR=$(PNR_UNIT_DIR)/synth/stages $(GATESYN) $(CURDIR)/tools/synth.tcl \
  $(PNR_UNIT) $(DESIGN_F) $(PNR_UNIT_DIR)/synth $(SDC_FILE) $(PNR_CORES) $(SYNTH_LIB_FILES) $(SYNTH_MACRO_LIB_FILES)

# Routed netlist of one unit against its RTL
EQUIV_CMD = EQUIV_THREADS=$(PNR_CORES) bash $(CURDIR)/tools/equiv.sh $(PNR_UNIT) $(DESIGN_F) $(PNR_UNIT_DIR)/synth/stages \
  $(PNR_UNIT_DIR)/results/asap7/$(PNR_UNIT)/base/6_final.v $(PNR_UNIT_DIR)/equiv $(SYNTH_LIB_FILES) $(SYNTH_MACRO_LIB_FILES)

# Netlist simulation: the kit's cell models carry specify blocks, which are
# turned off because the netlist is run without delays
GLS_SIM_OPTIONS = -nospecify
