# Elmwood-CPU build entry points.
#   make setup  install the cross compiler, picolibc, dtc and Spike (as .ci/run does)
#   make lint   Verilator -Wall and slang on each shipped configuration, Verible format check
#   make elab   Yosys (read_slang) elaboration of each configuration: no latch, loop, undriven or
#               multiply driven net
#   make test   unit and top-level tests (dv/tests/top.list); ends with "N passed, N failed"
#   make nightly  make test plus the long tests of dv/tests/nightly.list
#   make formal SymbiYosys proofs of the common control cells and their planted-bug check
#   make run    PROG=file.elf CFG=application|management [PLUSARGS=+axi_random]: any
#               bare-metal ELF against Spike
#   make synth  ASAP7 synthesis (SYN_CFG_ID=0|1); make sta: per-unit timing of its netlist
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

.PHONY: all lint lint-verilator lint-slang lint-format elab formal synth sta pnr test run format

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

formal:
	BUILD_DIR=$(BUILD_DIR) python3 dv/formal/run_formal.py

# Synthesis of one configuration with the ASAP7 reference flow (SYN_CFG_ID=0 Application,
# the main configuration; 1 Management). Reports land in $(BUILD_DIR)/syn/cfg<N>/.
SYN_CFG_ID ?= 0
synth:
	@mkdir -p $(BUILD_DIR)/syn/cfg$(SYN_CFG_ID)
	@printf -- '-f %s\n-f %s\n' $(SYN_TECH_F) $(RTL_F) > $(BUILD_DIR)/syn/files.f
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  ELM_ROOT=$(CURDIR) ELM_CFG_ID=$(SYN_CFG_ID) ELM_FILES_F=$(CURDIR)/$(BUILD_DIR)/syn/files.f WORK_HOME=$(CURDIR)/$(BUILD_DIR)/syn/cfg$(SYN_CFG_ID) \
	  NUM_CORES=$(JOBS) synth

# Static timing of the netlist that make synth produced for SYN_CFG_ID (OpenROAD, slow corner,
# ideal clocks, no wires, reset ports excluded): per unit and for the outputs, the worst setup path
# over every path group and its slack. Exits 1 when a file is missing, a unit's line or the
# verdict line is missing from the report or a slack is not a number, 2 when a unit or an output
# misses the 2.5 ns clock. STA_RESULTS may name another build's results folder.
STA_UNITS  := frontend icache decode rename issue exec fpu lsu dcache_ptw dcache commit mmu biu safety
STA_RESULTS = $(BUILD_DIR)/syn/cfg$(SYN_CFG_ID)/results/asap7/elm_core_cfg$(SYN_CFG_ID)/base
STA_RPT     = $(BUILD_DIR)/syn/cfg$(SYN_CFG_ID)/sta.rpt
sta:
	@mkdir -p $(dir $(STA_RPT))
	ELM_NETLIST=$(STA_RESULTS)/1_synth.odb ELM_SDC=$(CURDIR)/syn/elm_core.sdc \
	  ELM_UNITS="$(STA_UNITS)" FLOW_HOME=$(FLOW_HOME) \
	  openroad -no_init -exit syn/sta.tcl 2>&1 | tee $(STA_RPT); \
	  rc=$${PIPESTATUS[0]}; \
	  for u in $(STA_UNITS); do \
	    grep -q "^sta: unit $$u " $(STA_RPT) || { echo "sta: FAIL: no line for unit $$u"; rc=1; }; \
	  done; \
	  grep -q '^sta: outputs ' $(STA_RPT) || { echo "sta: FAIL: no line for the outputs"; rc=1; }; \
	  if [ $$rc -eq 0 ] && [ "$$(tail -n 1 $(STA_RPT))" != "sta: PASS" ]; then \
	    echo "sta: FAIL: no verdict line in $(STA_RPT)"; rc=1; \
	  fi; \
	  exit $$rc

# Layout of the smallest shipped configuration (Management), unit by unit (past 40,000 cells the
# core is laid out per unit): for each unit of PNR_UNITS the stock flow from synthesis to the
# final report with syn/pnr.mk and syn/elm_unit.sdc, the worst slack per corner of the routed
# layout (syn/pnr_corners.tcl), then syn/pnr_check.py (every net routed, no DRC violation, no
# negative setup or hold slack at the slow and fast corners). Runs outside CI.
# PNR_PARAMS_<unit> are the parameters other than Cfg and the type parameters (whose defaults are
# the types elm_core passes) that rtl/top/elm_core.sv sets on the unit's instance, with the
# values it sets for the Management configuration; the other units take only Cfg there.
PNR_CFG_ID ?= 1
PNR_UNITS  ?= elm_safety elm_biu elm_decode elm_exec elm_mmu elm_rename elm_fpu elm_dcache_ptw \
              elm_icache elm_dcache elm_lsu elm_commit elm_issue elm_frontend
# elm_biu: four requester ports; InstrPorts bit 3 (the I-cache port, AxPROT[2]) and PrivPorts
# bit 2 (the device port, AxPROT[0] from the access's privilege), as masks in decimal.
PNR_PARAMS_elm_biu    := NumPorts 4 InstrPorts 8 PrivPorts 4
PNR_PARAMS_elm_safety := NumErrPorts 8
PNR_WORK = $(CURDIR)/$(BUILD_DIR)/pnr/$*
.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))
pnr-%:
	@mkdir -p $(BUILD_DIR)/syn $(PNR_WORK)
	@printf -- '-f %s\n-f %s\n' $(SYN_TECH_F) $(RTL_F) > $(BUILD_DIR)/syn/files.f
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk ELM_ROOT=$(CURDIR) \
	  ELM_CFG_ID=$(PNR_CFG_ID) ELM_UNIT=$* ELM_UNIT_PARAMS="$(PNR_PARAMS_$*)" \
	  ELM_FILES_F=$(CURDIR)/$(BUILD_DIR)/syn/files.f WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS) finish
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk ELM_ROOT=$(CURDIR) \
	  ELM_CFG_ID=$(PNR_CFG_ID) ELM_UNIT=$* ELM_UNIT_PARAMS="$(PNR_PARAMS_$*)" \
	  ELM_FILES_F=$(CURDIR)/$(BUILD_DIR)/syn/files.f WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners run
	python3 syn/pnr_check.py $(PNR_WORK)/logs/asap7/$*_cfg$(PNR_CFG_ID)/base $*

include dv/dv.mk
