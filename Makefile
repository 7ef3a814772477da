# tussah-RDMA build and checks. Tool commands come from tools/flow.mk.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR ?= build
DESIGN_F  ?= rtl/tsh_rdma.f
TOP       ?= tsh_rdma
MACROS_F  := rtl/macros.f
WAIVERS   := $(wildcard rtl/lint_waivers.vlt rtl/*/lint_waivers.vlt)
NPROC     ?= $(shell nproc)
COVERAGE_TESTS ?= dv/coverage/tests.txt

# Lint builds as FILELIST:TOP[:NAME=VALUE,...]
COMMON_TOPS := tsh_fifo tsh_skid tsh_time tsh_crc32 tsh_ram_sp tsh_ram_1r1w
LINT_BUILDS ?= $(DESIGN_F):$(TOP) \
               $(foreach top,$(COMMON_TOPS),rtl/common.f:$(top)) \
               rtl/common.f:tsh_ram_sp:WIDTH=640,DEPTH=1024 \
               rtl/common.f:tsh_ram_sp:WIDTH=10,DEPTH=1024 \
               rtl/common.f:tsh_ram_1r1w:WIDTH=644,DEPTH=32

SYNTH_DIR := $(abspath $(BUILD_DIR))/synth
PNR_DIR   := $(abspath $(BUILD_DIR))/pnr
SDC_FILE  := $(CURDIR)/syn/constraints.sdc

# Libraries for synthesis at the slow corner, RVT cells, macros last
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_FILES = $(sort $(wildcard $(foreach group,AO INVBUF OA SIMPLE SEQ,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)))
SYNTH_MACRO_LIB_FILES = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))

include tools/flow.mk

.PHONY: help check-tools lint elab test loss_long loss_1024 model synth pnr pnr-check pnr-unit pnr-layout gls coverage formal formal-bugs mutants clean

help:
	@echo "targets: lint elab test loss_long loss_1024 model synth pnr pnr-unit gls coverage formal formal-bugs mutants clean"

check-tools:
	@for tool in verilator verilator_coverage slang gcc sby yosys yosys-abc eqy tshark $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "tools: all found"

lint:
	@command -v verilator > /dev/null || { echo "lint: verilator not found"; exit 1; }
	@command -v slang > /dev/null || { echo "lint: slang not found"; exit 1; }
	@failed=0; \
	for build in $(LINT_BUILDS); do \
	  IFS=: read -r filelist top params <<< "$$build"; \
	  if [[ ! -f "$$filelist" ]]; then echo "lint: $$filelist is missing"; failed=1; continue; fi; \
	  vparams=(); sparams=(); \
	  for param in $${params//,/ }; do vparams+=("-G$$param"); sparams+=(-G "$$param"); done; \
	  echo "lint: $$top $${params} ($$filelist)"; \
	  verilator --lint-only -Wall $(WAIVERS) --top-module "$$top" "$${vparams[@]}" \
	    -f $(MACROS_F) -f "$$filelist" || failed=1; \
	  slang -q -Wextra -Werror --top "$$top" "$${sparams[@]}" \
	    -f $(MACROS_F) -f "$$filelist" || failed=1; \
	done; \
	if [[ $$failed -ne 0 ]]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: clean"

elab:
	@for tool in $(FLOW_TOOLS); do command -v $$tool > /dev/null || { echo "elab: $$tool not found"; exit 1; }; done
	@[[ -f $(DESIGN_F) ]] || { echo "elab: $(DESIGN_F) is missing"; exit 1; }
	$(ELAB_CMD)
	@echo "elab: clean"

test:
	BUILD_DIR=$(BUILD_DIR) SIM_RUN=$(SIM_RUN) JOBS=$(NPROC) bash dv/run_tests.sh

# Long loss measurement, outside CI
loss_long:
	BUILD_DIR=$(BUILD_DIR)/long SIM_RUN=$(SIM_RUN) TEST_LIST=dv/tests_long.list TEST_TIMEOUT=10800 \
	  JOBS=2 bash dv/run_tests.sh

# The two 1,024-QP loss measurements of the long list, side by side
loss_1024:
	mkdir -p $(BUILD_DIR)/long_1024
	grep -E '^(#|ref_loss_1024_1mib |ref_loss_imm_4k_1024qp )' dv/tests_long.list > $(BUILD_DIR)/long_1024/tests.list
	BUILD_DIR=$(BUILD_DIR)/long_1024 SIM_RUN=$(SIM_RUN) TEST_LIST=$(BUILD_DIR)/long_1024/tests.list \
	  TEST_TIMEOUT=10800 JOBS=2 bash dv/run_tests.sh

model:
	@[[ -f dv/protocol/run_models.sh ]] || { echo "model: dv/protocol/run_models.sh is missing"; exit 1; }
	MODEL_BUILD_DIR=$(abspath $(BUILD_DIR))/model bash dv/protocol/run_models.sh

synth:
	@[[ -f $(DESIGN_F) ]] || { echo "synth: $(DESIGN_F) is missing"; exit 1; }
	@[[ -n "$(SYNTH_LIB_FILES)" && -n "$(SYNTH_MACRO_LIB_FILES)" ]] || { echo "synth: libraries not found (is FLOW_HOME set?)"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	TERM=xterm TMPDIR=/tmp SDC_PRE_PLACEMENT=1 $(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(SYNTH_REPORT_CMD)

# Layout units, each one module of rtl/ with everything below it, laid out
# whole from the same config and SDC
PNR_UNITS ?= tsh_time tsh_path tsh_mem_mux tsh_wqe tsh_ack tsh_inflight tsh_sched tsh_cmpl \
             tsh_retx tsh_ctx tsh_place tsh_tx tsh_resp tsh_regs tsh_rx

# make pnr lays out PNR_JOBS units at a time, each on PNR_CORES cores, and
# starts the longest ones first
PNR_JOBS  ?= 1
PNR_CORES ?= 3
PNR_FIRST ?= tsh_tx tsh_rx tsh_regs tsh_resp tsh_sched tsh_place tsh_ctx
PNR_ORDER  = $(foreach unit,$(PNR_FIRST),$(filter $(unit),$(PNR_UNITS))) $(filter-out $(PNR_FIRST),$(PNR_UNITS))

PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_UNIT)
PNR_NETLIST  = $(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v
PNR_FLOW = $(MAKE) --no-print-directory -j1 -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DESIGN_NAME=$(PNR_UNIT) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

pnr-check:
	@[[ -n "$(PNR_EXE)" ]] || { echo "pnr: the router is not installed"; exit 1; }
	@[[ -n "$${FLOW_HOME:-}" ]] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@[[ -f $(DESIGN_F) ]] || { echo "pnr: $(DESIGN_F) is missing"; exit 1; }

# A unit that stops early shows in the report as missing figures
pnr: pnr-check
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -Otarget $(addprefix pnr-layout-,$(PNR_ORDER)) || true
	python3 syn/layout_report.py $(PNR_DIR) $(PNR_UNITS)

pnr-unit: pnr-check
	$(MAKE) --no-print-directory pnr-layout-$(PNR_UNIT) || true
	python3 syn/layout_report.py $(PNR_DIR) $(PNR_UNIT)

# One unit: synthesis, layout at both corners, equivalence. Each step logs
# into the unit's folder and leaves a time stamp.
pnr-layout-%:
	$(MAKE) --no-print-directory pnr-layout PNR_UNIT=$*

pnr-layout:
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)/synth
	@date +%s > $(PNR_UNIT_DIR)/start.txt
	TERM=xterm TMPDIR=/tmp SDC_PRE_PLACEMENT=1 $(UNIT_SYNTH_CMD) > $(PNR_UNIT_DIR)/synth/synth.log 2>&1
	@date +%s > $(PNR_UNIT_DIR)/synth_done.txt
	cd $(PNR_UNIT_DIR) && TERM=xterm TMPDIR=/tmp $(PNR_FLOW) > flow.log 2>&1
	@date +%s > $(PNR_UNIT_DIR)/layout_done.txt
	$(EQUIV_CMD) > $(PNR_UNIT_DIR)/equiv.txt 2>&1 || true
	@date +%s > $(PNR_UNIT_DIR)/equiv_done.txt

# Netlist simulation of the whole synthesized design, outside CI: one
# two-engine test with both engines as the netlist, and a reset from unknown state.
# The idle-cause monitor reads RTL hierarchy, so it stays out of the netlist build.
GLS_DIR   := $(abspath $(BUILD_DIR))/gls
GLS_CELLS  = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GLS_TIMEOUT ?= 10800

gls: synth
	@[[ -n "$(GLS_CELLS)" ]] || { echo "gls: the PDK's cell models were not found (is FLOW_HOME set?)"; exit 1; }
	mkdir -p $(GLS_DIR)
	{ echo $(GLS_SIM_OPTIONS); echo -f $(MACROS_F); printf '%s\n' $(GLS_CELLS) $(SYNTH_DIR)/$(TOP).v; \
	  grep -v -e '^-f $(MACROS_F)$$' -e '^-f $(DESIGN_F)$$' -e '^dv/tb/tb_idle_causes.sv$$' dv/tb/tb_top.f; } > $(GLS_DIR)/tb_top.f
	{ echo $(GLS_SIM_OPTIONS); echo -f $(MACROS_F); printf '%s\n' $(GLS_CELLS) $(SYNTH_DIR)/$(TOP).v; \
	  echo dv/gls/tb_reset_x.sv; } > $(GLS_DIR)/tb_reset_x.f
	{ echo "e2e_one_qp tb_top $(GLS_DIR)/tb_top.f 1 +TEST=e2e_one_qp,+WATCHDOG=400000 pass"; \
	  echo "reset_x tb_reset_x $(GLS_DIR)/tb_reset_x.f 1 - pass"; } > $(GLS_DIR)/tests.list
	BUILD_DIR=$(GLS_DIR) TEST_LIST=$(GLS_DIR)/tests.list TEST_TIMEOUT=$(GLS_TIMEOUT) \
	  SIM_RUN=$(SIM_RUN) JOBS=2 bash dv/run_tests.sh

coverage:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(NPROC) COVERAGE_TESTS=$(COVERAGE_TESTS) bash dv/coverage/run_coverage.sh

formal:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh

# Planted bugs of the proofs, outside CI
formal-bugs:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh --bugs

mutants:
	BUILD_DIR=$(BUILD_DIR) SIM_RUN=$(SIM_RUN) JOBS=$(NPROC) bash dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)
