# Libraries for synthesis at the slow corner, RVT cells, macros last
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_FILES = $(sort $(wildcard $(foreach group,AO INVBUF OA SIMPLE SEQ,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)))
SYNTH_MACRO_LIB_FILES = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))
