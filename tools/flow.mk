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
