# Layout of tsh_rdma on ASAP7 from the synthesized netlist
export DESIGN_NAME     = tsh_rdma
export DESIGN_NICKNAME = tsh_rdma
export PLATFORM        = asap7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SDC_FILE            = $(SYN_DIR)constraints.sdc
export SYNTH_NETLIST_FILES ?= $(SYNTH_NETLIST)
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)

MACRO_NAMES = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_256x34 \
              fakeram7_128x64 fakeram7_2048x39 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
              fakeram_64x22 fakeram7_64x21 fakeram_64x20 fakeram_32x46 fakeram_512x8 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
