# dv/dv.mk: make targets of the verification environment, included by the top-level Makefile.
#   make setup                install the tools the tests use, as .ci/run does: Debian's cross
#                             compiler, picolibc, binutils and device-tree compiler, and Spike
#                             (PyPI package spike) in the virtual environment $(ELM_VENV)
#   make test                 unit tests and the top-level tests of dv/tests/top.list, both
#                             configurations (what CI runs)
#   make nightly              the same plus the long tests of dv/tests/nightly.list
#   make sw                   build every test program and its Spike reference trace
#   make run PROG=x.elf|x.c|x.S [CFG=application|management] [ISA=...] [PLUSARGS=...]
#                             one program (any bare-metal ELF that runs on Spike): cycles,
#                             retired instructions, IPC, console, co-simulation verdict, and
#                             on a failure one line with its first reason before FAIL; the
#                             Spike reference and the log go to a new folder under
#                             $(BUILD_DIR)/run; ISA defaults to the core's ISA
#                             (rv64gc_zicntr_zihpm_zifencei_zicsr); PLUSARGS=+axi_random turns
#                             on random AXI timing
#   make coverage [COV_CFG=management]
#                             line, branch and covergroup coverage of the top-level tests
#                             (dv/scripts/coverage.py): per unit folder of rtl/ and in total,
#                             after dv/coverage/exclusions.txt, and the cover points of
#                             dv/coverage/cover_points.txt; fails under 90 % or on a missed
#                             cover point. Run by hand, not by CI.
#   make mutants              the 30 one-line RTL faults of dv/mutants/mutants.tsv, each on a
#                             copy of the tree against its test (dv/scripts/mutants.py), two at
#                             a time; fails on a survivor that is not explained. Run by hand.
# Variables: BUILD_DIR (default build/dv), DV_JOBS (parallel builds and tests, default nproc),
# DV_CORE_BUILD_JOBS (compile jobs of each core testbench build, default 8), SPIKE (default
# $(ELM_VENV)/bin/spike), RISCV_CC (default riscv64-unknown-elf-gcc), DV_PYTHON (python3).
BUILD_DIR ?= build/dv
DV_JOBS ?= $(shell nproc)
DV_PYTHON ?= python3
ELM_VENV ?= /opt/elm-venv
SPIKE ?= $(ELM_VENV)/bin/spike
CFG ?= application
ISA ?= rv64gc_zicntr_zihpm_zifencei_zicsr
PLUSARGS ?=
DV_RUNNER := BUILD_DIR=$(abspath $(BUILD_DIR)) SPIKE=$(SPIKE) $(DV_PYTHON) dv/scripts/run_tests.py
SETUP_APT := gcc-riscv64-unknown-elf picolibc-riscv64-unknown-elf binutils-riscv64-unknown-elf \
  device-tree-compiler python3-venv

.PHONY: setup test nightly sw run coverage mutants

setup:
	apt-get update -qq
	DEBIAN_FRONTEND=noninteractive apt-get install -y -qq $(SETUP_APT) >/dev/null
	@if [ ! -x "$(SPIKE)" ]; then \
	  python3 -m venv "$(ELM_VENV)" && "$(ELM_VENV)/bin/pip" install -q spike==0.0.5.dev20; \
	fi
	@$(SPIKE) --help >/dev/null 2>&1 || { echo "setup: $(SPIKE) does not run"; exit 1; }
	@echo "setup: riscv64-unknown-elf-gcc, dtc and $(SPIKE) installed"

test:
	$(DV_RUNNER) -j $(DV_JOBS)

nightly:
	$(DV_RUNNER) -j $(DV_JOBS) --list dv/tests/top.list --list dv/tests/nightly.list

sw:
	$(DV_RUNNER) --sw-only --list dv/tests/top.list --list dv/tests/nightly.list

# Default program: the integer sort-and-hash benchmark (a .c or .S source is compiled first).
PROG ?= dv/tests/cases/bench_sort_hash.c
run:
	$(DV_RUNNER) --run $(PROG) --cfg $(CFG) --isa $(ISA) $(PLUSARGS)

# Coverage and mutants (run by hand; results in doc/testplan.rst). COV_CFG empty: both
# configurations.
COV_CFG ?=
COV_JOBS ?= 2
coverage:
	BUILD_DIR=$(abspath $(BUILD_DIR)) SPIKE=$(SPIKE) $(DV_PYTHON) dv/scripts/coverage.py \
	  -j $(COV_JOBS) $(foreach c,$(COV_CFG),--cfg $(c))

mutants:
	BUILD_DIR=$(abspath $(BUILD_DIR)) SPIKE=$(SPIKE) $(DV_PYTHON) dv/scripts/mutants.py run -j 2
