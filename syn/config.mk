# Layout of one unit of tsh_rdma on ASAP7, from its synthesized netlist
#
# make pnr sets DESIGN_NAME to the unit's module and SYNTH_NETLIST_FILES to its
# netlist. The same settings and SDC serve every unit.
export PLATFORM         = asap7
export DESIGN_NAME     ?= tsh_rdma
export DESIGN_NICKNAME  = $(DESIGN_NAME)

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SDC_FILE      = $(SYN_DIR)constraints.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Macros of this unit only, as the netlist instantiates them
MACRO_NAMES := $(sort $(shell grep -ohE '\<fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+\>' $(SYNTH_NETLIST_FILES) 2>/dev/null))

export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. A few units have far more port bits than cells, so
# their die is sized for the pins.
export CORE_UTILIZATION ?= 45
ifeq ($(DESIGN_NAME),tsh_mem_mux)
export CORE_UTILIZATION = 20
endif
ifeq ($(DESIGN_NAME),tsh_path)
export CORE_UTILIZATION = 25
endif
ifeq ($(DESIGN_NAME),tsh_tx)
export CORE_UTILIZATION = 35
endif
# The in-flight table's macro is 167 um tall
ifeq ($(DESIGN_NAME),tsh_inflight)
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 2
endif
ifeq ($(DESIGN_NAME),tsh_time)
export CORE_UTILIZATION = 5
endif
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Pins on two layers in each direction
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Clock tree. The chip's tree makes up the rest of the stated latency, and
# the hook gives that branch to the unit's clock once its own tree is built.
export POST_CTS_TCL = $(SYN_DIR)clock_branch.tcl

# The branch aims the tree's estimate this far past the stated latency, because
# the routed tree comes out shallower. tsh_tx's tree is the widest (about 48 ps
# routed), so its earliest register has the least room for the shrink, and it
# is aimed 10 ps later.
export CLOCK_ROUTED_SHRINK ?= 10.0
ifeq ($(DESIGN_NAME),tsh_tx)
export CLOCK_ROUTED_SHRINK = 20.0
endif

# The registers of a unit must see the clock within the setup uncertainty of
# the stated latency, so the tree's own skew is held to 40 ps. The routed tree
# comes out up to about 25 ps shallower than the estimate that sets the branch.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 40

# Every path from an input straight to an output at each corner, and the
# clock at every sink
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl

# Timing repair
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100
