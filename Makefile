# Elmwood-CPU build entry points.
#   make setup  install the cross compiler, picolibc, dtc and Spike (as .ci/run does)
#   make lint   Verilator -Wall and slang on each shipped configuration, Verible format check
#   make elab   Yosys (read_slang) elaboration of each configuration: no latch, loop, undriven or
#               multiply driven net
#   make test   unit and top-level tests (dv/tests/top.list); ends with "N passed, N failed"
#   make nightly  make test plus the long tests of dv/tests/nightly.list
#   make run    PROG=file.elf CFG=application|management [PLUSARGS=+axi_random]: any
#               bare-metal ELF against Spike
# Configurations: CfgId 0 = Application, 1 = Management (rtl/top/elm_core_top.sv).

SHELL      := /bin/bash
BUILD_DIR  ?= build
CFG_IDS    := 0 1
CFG_NAME_0 := application
CFG_NAME_1 := management
RTL_F      := rtl/elm_core.f
SIM_TECH_F := rtl/common/tech/generic/tech.f
SYN_TECH_F := rtl/common/tech/asap7/tech.f
TOP        := elm_core_top
TOP_SV     := rtl/top/elm_core_top.sv
JOBS       ?= $(shell nproc)

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VERIBLE_FMT ?= verible-verilog-format
VERIBLE_FLAGS := --column_limit 100 --indentation_spaces 2

SV_SOURCES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format elab synth test run format

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for id in $(CFG_IDS); do \
	  echo "[lint] verilator -Wall CfgId=$$id"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(TOP) -GCfgId=$$id lint/verilator.vlt \
	    -f $(SIM_TECH_F) -f $(RTL_F) $(TOP_SV) || exit 1; \
	done

lint-slang:
	@for id in $(CFG_IDS); do \
	  echo "[lint] slang CfgId=$$id"; \
	  $(SLANG) -q --top $(TOP) -G CfgId=$$id -f $(SIM_TECH_F) -f $(RTL_F) $(TOP_SV) || exit 1; \
	done

lint-format:
	@echo "[lint] verible-verilog-format --verify on $(words $(SV_SOURCES)) files"
	@fail=0; for f in $(SV_SOURCES); do \
	  $(VERIBLE_FMT) $(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 || { echo "needs format: $$f"; fail=1; }; \
	done; exit $$fail

format:
	@$(VERIBLE_FMT) $(VERIBLE_FLAGS) --inplace $(SV_SOURCES)

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for id in $(CFG_IDS); do \
	  echo "[elab] yosys read_slang CfgId=$$id"; \
	  FLOW_HOME=$(FLOW_HOME) CFG_ID=$$id RTL_F=$(RTL_F) TECH_F=$(SYN_TECH_F) TOP=$(TOP) TOP_SV=$(TOP_SV) \
	    $(YOSYS) -q -l $(BUILD_DIR)/elab/elab_$$id.log -c lint/elab.tcl || exit 1; \
	done

# Synthesis of one configuration with the ASAP7 reference flow (SYN_CFG_ID=0 Application,
# the main configuration; 1 Management). Reports land in $(BUILD_DIR)/syn/cfg<N>/.
SYN_CFG_ID ?= 0
synth:
	@mkdir -p $(BUILD_DIR)/syn/cfg$(SYN_CFG_ID)
	@printf -- '-f %s\n-f %s\n' $(SYN_TECH_F) $(RTL_F) > $(BUILD_DIR)/syn/files.f
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  ELM_ROOT=$(CURDIR) ELM_CFG_ID=$(SYN_CFG_ID) WORK_HOME=$(CURDIR)/$(BUILD_DIR)/syn/cfg$(SYN_CFG_ID) \
	  NUM_CORES=$(JOBS) synth

include dv/dv.mk
