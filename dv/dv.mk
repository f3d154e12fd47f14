# dv/dv.mk: make targets of the verification environment, included by the top-level Makefile.
#   make test                 unit tests and top-level tests, both configurations
#   make sw                   build every test program and its Spike reference trace
#   make run [PROG=x.elf|x.c|x.S] [CFG=application|management]
#                             one program: cycles, retired instructions, IPC, Spike verdict
# Variables: BUILD_DIR (default build/dv), DV_JOBS (parallel tests, default nproc), SPIKE (default
# /opt/elm-venv/bin/spike), RISCV_CC (default riscv64-unknown-elf-gcc), DV_PYTHON (python3).
BUILD_DIR ?= build/dv
DV_JOBS ?= $(shell nproc)
DV_PYTHON ?= python3
CFG ?= application
DV_RUNNER := BUILD_DIR=$(abspath $(BUILD_DIR)) $(DV_PYTHON) dv/scripts/run_tests.py

.PHONY: test sw run

test:
	$(DV_RUNNER) -j $(DV_JOBS)

sw:
	$(DV_RUNNER) --sw-only

# Default program: the integer sort-and-hash benchmark (a .c or .S source is compiled first).
PROG ?= dv/tests/cases/bench_sort_hash.c
run:
	$(DV_RUNNER) --run $(PROG) --cfg $(CFG)
