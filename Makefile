# Elmwood-CPU build entry points.
#   make lint   Verilator -Wall and slang on each shipped configuration, Verible format check
#   make elab   Yosys (read_slang) elaboration of each configuration: no latch, loop, undriven or
#               multiply driven net
#   make test   unit and top-level tests; ends with "N passed, N failed"
#   make run    PROG=file.elf CFG=application|management: one program against Spike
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
JOBS       ?= $(shell nproc)

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VERIBLE_FMT ?= verible-verilog-format
VERIBLE_FLAGS := --column_limit 100 --indentation_spaces 2

SV_SOURCES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format elab test run format

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for id in $(CFG_IDS); do \
	  echo "[lint] verilator -Wall CfgId=$$id"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(TOP) -GCfgId=$$id lint/verilator.vlt \
	    -f $(SIM_TECH_F) -f $(RTL_F) || exit 1; \
	done

lint-slang:
	@for id in $(CFG_IDS); do \
	  echo "[lint] slang CfgId=$$id"; \
	  $(SLANG) -q --top $(TOP) -G CfgId=$$id -f $(SIM_TECH_F) -f $(RTL_F) || exit 1; \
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
	  FLOW_HOME=$(FLOW_HOME) CFG_ID=$$id RTL_F=$(RTL_F) TECH_F=$(SYN_TECH_F) TOP=$(TOP) \
	    $(YOSYS) -q -l $(BUILD_DIR)/elab/elab_$$id.log -c lint/elab.tcl || exit 1; \
	done

include dv/dv.mk
