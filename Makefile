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

include syn/synth.mk
include tools/flow.mk

.PHONY: help check-tools lint elab test loss_long model synth pnr coverage formal mutants clean

help:
	@echo "targets: lint elab test loss_long model synth pnr coverage formal mutants clean"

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
	  JOBS=1 bash dv/run_tests.sh

model:
	@[[ -f dv/protocol/run_models.sh ]] || { echo "model: dv/protocol/run_models.sh is missing"; exit 1; }
	MODEL_BUILD_DIR=$(abspath $(BUILD_DIR))/model bash dv/protocol/run_models.sh

synth:
	@[[ -f $(DESIGN_F) ]] || { echo "synth: $(DESIGN_F) is missing"; exit 1; }
	@[[ -n "$(SYNTH_LIB_FILES)" && -n "$(SYNTH_MACRO_LIB_FILES)" ]] || { echo "synth: libraries not found (is FLOW_HOME set?)"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	TERM=xterm TMPDIR=/tmp SDC_PRE_PLACEMENT=1 $(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(SYNTH_REPORT_CMD)

pnr: synth
	@[[ -n "$(PNR_EXE)" ]] || { echo "pnr: the router is not installed"; exit 1; }
	@[[ -n "$${FLOW_HOME:-}" ]] || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && TERM=xterm TMPDIR=/tmp $(MAKE) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_NETLIST=$(SYNTH_DIR)/$(TOP).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NPROC)
	cd $(PNR_DIR) && $(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  SYNTH_NETLIST=$(SYNTH_DIR)/$(TOP).v OPENROAD_EXE=$(PNR_EXE) \
	  run RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl > $(PNR_DIR)/layout_report.txt 2>&1 || true
	@# The flow's run target pipes through tee, so its exit code is not trusted.
	@grep -q '^setup_worst_slack_ps' $(PNR_DIR)/layout_report.txt && ! grep -q 'ERROR' $(PNR_DIR)/layout_report.txt \
	  || { tail -20 $(PNR_DIR)/layout_report.txt; echo "pnr: FAILED"; exit 1; }
	grep '_worst_slack_ps' $(PNR_DIR)/layout_report.txt

coverage:
	BUILD_DIR=$(BUILD_DIR) JOBS=$(NPROC) bash dv/coverage/run_coverage.sh

formal:
	BUILD_DIR=$(BUILD_DIR) bash dv/formal/run_formal.sh

mutants:
	BUILD_DIR=$(BUILD_DIR) SIM_RUN=$(SIM_RUN) JOBS=$(NPROC) bash dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD_DIR)
