# Elmwood-CPU

An out-of-order RV64GC application core (M, S and U modes, Sv39) in SystemVerilog, for the
compute chiplet of a multi-die automotive package: four-wide in the Application configuration,
two-wide in the Management configuration, one AXI4 master, a snoop channel from the inclusive
cluster L2, fault reporting outputs and a safe-state handshake.

```
 boot_addr -> [frontend: gshare BTB RAS resume-buffer] -> [decode] -> [rename] -> dispatch
                   |  ^ redirect                                          |
            [icache]--[MMU: uTLBs, L2 TLB,        [issue: IQs, PRFs] <----+----> [commit: ROB, CSR]
                   |   walkers, PMP]--+           |       |       |                 |
                   |                  |         [exec]  [FPU]   [LSU + dcache] <-- snoop
                   |                  +---------------------------+                 |
                   +-------------- [bus interface: IDs, timers] ------+--> AXI4   [safety unit]
                                                                          fault outputs, safe state
```

## Status

Every unit of the specification is built and wired into `rtl/top/elm_core.sv`, the snoop
channel included. What does not work yet, the targets that are missed and the checks that do
not exist yet are listed in [doc/known_issues.rst](doc/known_issues.rst); the README claims only
what the tests below show.

## Features

- Front end: gshare (4K two-bit counters), 512-entry BTB, 16-entry return stack repaired from
  checkpoints, resume buffer of fall-through packets behind predicted-taken branches, RVC
  realignment; 32-byte fetch (Application) with BTB prediction in the fetch stage and an
  instruction fetch queue from which decode takes four per cycle. L1 I-cache 32 KiB 4-way with
  way prediction, predecode bits, parity, next-line prefetch, two misses.
- Decode of RV64GC (I, M, A, F, D, C, Zicsr, Zifencei), four-wide rename with free lists,
  busy bits and eight map-table checkpoints restored in one cycle.
- Issue queues (integer 24, memory 24 strictly age-ordered and out of order, FP 16 with two
  ports) with speculative wakeup behind loads and replay; two ALUs chosen at select, pipelined
  multiplier and non-blocking radix-4 divider on a write port of their own, full bypass.
- FPU: IEEE 754 single and double, four-stage FMA, add/convert/compare pipe, non-blocking
  divide and square root, all flags, dynamic rounding, NaN boxing.
- LSU: two address pipes, 32-entry LQ, 24-entry SQ, forwarding with partial overlap,
  store-set dependence prediction with ordering-violation flush, LR/SC and AMOs at the ROB
  head, misaligned accesses translated and split across lines and pages, load-load ordering on
  snoop invalidations, device accesses at the ROB head with precise access faults, FENCE.I
  with D-cache write-back.
- L1 D-cache: 32 KiB 8-way VIPT (way = 4 KiB page), write-back, 8 MSHRs, 4-entry write-back
  buffer, SECDED data with scrubbing and poisoning, parity tags, the snoop channel
  (invalidate, clean, clean-and-invalidate, dirty data written back before the response).
- MMU: 16/32-entry micro-TLBs, 1024-entry 4-way L2 TLB with ASIDs and superpages, 16-entry
  walk cache, two walks in flight through the D-cache, hardware A/D update (menvcfg.ADUE),
  SFENCE.VMA by address and ASID, 16-region PMP.
- Commit: 96-entry ROB, four retired per cycle, precise traps, M/S/U with delegation, CSRs and
  counters with eight mhpmcounters on real events, retire trace port.
- Bus interface: one AXI4 master (128-bit data, 16 IDs, INCR and WRAP), ID allocation across
  fetch, refill, write-back and device paths, per-transaction response timers (writes from
  AW), quarantine of timed-out IDs and a bounded safe-state drain.
- Safety unit: eight sticky error records in custom M-mode CSRs, one-shot fault injection
  (I-cache and D-cache tag and data arrays, micro-TLBs, L2 TLB, walk cache, both register
  files; the ROB has none), commit watchdog on the safety reference clock whose fatal
  output works without the core clock, fault outputs with acknowledge, safe-state sequencing;
  `sw/` has the register header and a small driver.

## Configurations

| | Application | Management |
|---|---|---|
| width (fetch/decode/retire) | 4 | 2 |
| ROB / int PRF / FP PRF | 96 / 128 / 128 | 32 / 48 / 40 |
| IQ int / mem / FP | 24 / 24 / 16 | 8 / 8 / 8 |
| ALUs / address pipes | 2 / 2 | 1 / 1 |
| LQ / SQ | 32 / 24 | 8 / 8 |
| L1 I / D | 32 KiB 4-way / 32 KiB 8-way | 8 KiB 2-way / 8 KiB 2-way |
| MSHRs | 8 | 2 |
| TLBs (I / D / L2) | 16 / 32 / 1024 | 4 / 8 / 64 |
| checkpoints / walkers / AXI IDs | 8 / 2 / 16 | 4 / 1 / 4 |

## Use

```
make setup   # cross compiler, picolibc, binutils, dtc (Debian) and Spike (PyPI) in /opt/elm-venv
make run PROG=file.elf CFG=application   # any bare-metal ELF that runs on Spike, against Spike
make lint    # Verilator -Wall, slang and Verible format check on both configurations
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test    # unit tests and dv/tests/top.list, ends with "N passed, N failed"
make nightly # make test plus the long tests of dv/tests/nightly.list
make formal  # SymbiYosys proofs of the arbiter, FIFO, credit counter and age matrix
make coverage  # line, branch and cover-point coverage of the top-level tests (by hand, not CI)
make mutants   # the 30 one-line RTL faults of dv/mutants/mutants.tsv against their tests (by hand)
make synth   # ASAP7 synthesis with OpenROAD-flow-scripts (SYN_CFG_ID=0 Application)
make sta     # per-unit worst path, cells, flops and area of make synth's netlist (SYN_CFG_ID)
make pnr     # layout of the Management configuration unit by unit (stock flow, by hand, not CI)
```

`make setup` installs, as `.ci/run` does, the Debian packages `gcc-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf`, `binutils-riscv64-unknown-elf`, `device-tree-compiler` and
`python3-venv`, and
Spike from PyPI's `spike` package (0.0.5.dev20) into a virtual environment outside the
repository (`ELM_VENV`, default `/opt/elm-venv`); it needs root for `apt-get`.

`make run` takes any bare-metal RV64 ELF that ends through HTIF's `tohost` (the project's
start-up code and symbols are optional; `tohost` may sit in cacheable RAM or in a device page):
console putchar and the syscall proxy (`SYS_write`, `SYS_exit`; the return value is written
into the block for both the core's memory and the co-simulated Spike's) are served as Spike's
front end serves them. `PROG` may also be a `.c` or `.S` file, compiled with `dv/sw`;
`CFG=management` selects the other configuration, `ISA=` Spike's ISA string (default the
core's, `rv64gc_zicntr_zihpm_zifencei_zicsr`), `PLUSARGS=+axi_random` random AXI latency,
reordering and back-pressure. Every retired instruction and trap is compared with Spike in
lock step (values Spike cannot know, such as counter reads, device loads and SC outcomes, are
forced from the core; the offline `--log-commits` comparison is off, `PLUSARGS=+offline=1`
adds it); after the exit the testbench halts the core, so that an exit loop storing to
`tohost` again and again is fine, cleans the data cache and compares the whole memory image
with Spike's. Spike's own run is bounded at 5,000,000 instructions (`SPIKE_MAX_INSNS=N`, or
four times `+max_cycles=N`): a program that does not end on Spike fails with that reason. On a
failure the last two lines are `reason: ...` (the first mismatch, assertion or watchdog) and
`FAIL`. Spike's reference trace and the simulation log go to a new folder under `build/run/`
(printed first), so runs of one ELF never share files.

CI (`bash .ci/run`) runs `make setup`, `make lint`, `make elab` and `make test`, that is the
unit tests and `dv/tests/top.list`; the long tests of `dv/tests/nightly.list` run only with
`make nightly`. CI aims at ten minutes and does not meet it here: on this 8-core machine a run
on a fresh clone with an empty HOME took 17 minutes 42 seconds for its 492 tests (485 passed,
7 known failures) on revision b147063 with no other job on the machine; the top-level tests took
3,909 CPU seconds of simulation (`doc/testplan.rst`, "CI run time"). Revision 7c3e48e, with 499
tests (492 passed, 7 known failures), took 23 minutes 58 seconds with no other job on the machine
(5,348 CPU seconds of top-level simulation; the cause of the difference, host or design, was not
measured). A
known failure (`dv/tests/known_fail.list`) is listed with its figure and a band: it counts as
known only while its first failure reason matches the listed pattern and the figure stays
inside the band; a figure outside the band (better or worse), another reason or a pass counts as
failed.

## Measured results

Cycle figures from the benchmarks of `make test` (its last full run, above), Application
configuration, against the specification's targets (`doc/known_issues.rst` lists the misses):

| Figure | Measured | Target |
|---|---|---|
| load-to-use (`bench_load_use`) | 2.995 cycles | 3 cycles |
| branch resolution to correct-path rename (`bench_branch`) | 8 cycles | at most 8 |
| IPC, L1-resident sort-and-hash (`bench_sort_hash`) | 1.990 | at least 1.6 |
| DAXPY, double, unrolled four times (`bench_daxpy`) | 1.792 cycles per element | at most 2.0 |
| streaming loads, 30-cycle memory (`bench_stream`) | 6.208 bytes per cycle | at least 12 (missed) |
| dependent ALU operations (`bench_alu_chain`) | 1.036 cycles | 1 cycle (limit 1.1) |
| FMA to dependent FMA (`bench_fma_chain`) | 3.958 cycles | 4 cycles (limit 4.1) |

`make test` runs the programs and random streams of `dv/tests/top.list`, each on both configurations
unless its line names one, with memory scoreboards and randomized AXI latency, reordering and
back-pressure (`bench_stream`: a fixed 30-cycle memory), from random initial state; every retired
instruction is compared with Spike in lock step (co-simulation over DPI-C) except in the
`compare=off` tests, whose programs check themselves (custom CSRs, injected faults, lost responses,
a second coherent agent) and the two scoreboard self-tests. The unit benches check their units
against reference models. `make formal` proves the properties of the common arbiter, FIFO, credit
counter and age matrix and shows that each of its planted bugs fails its proof.

Coverage (`make coverage COV_CFG=management` on 2026-12-19, 44 of the 74 Management top-level
tests of that day; not measured since): 92.2 % of RTL lines and 89.2 % of branches (target 90 %
each); ten cover points have missed bins (`doc/known_issues.rst`). Mutants (`make mutants`): 28
of the 30 one-line RTL faults killed and 2 waived; a top-level mutant's test runs under a cycle
bound from its unchanged run, which killed mutant 11 in the script's own run; the other 29 were
not run again with the bound (`doc/known_issues.rst`). Neither target is part of CI.

Timing (`doc/architecture.rst`, "Measured timing"; slow corner, ideal clocks, no wires; per unit the
worst path over every path group, and the outputs): `make sta SYN_CFG_ID=1` on the Management
netlist of revision 9bbb110 (674,173 cells) passes: every unit meets 2.5 ns (commit by 49 ps, the
LSU by 182 ps). `make sta SYN_CFG_ID=0` on the Application netlist of revision 9bbb110 (1,760,251
cells) fails in four units: commit -611 ps, issue -188 ps, LSU -179 ps, D-cache -76 ps, all but the
last on the D-cache's DC2 outcome; the Application configuration is not yet pipelined for 400 MHz
(`doc/known_issues.rst`).
`make pnr` lays each unit out with `syn/elm_unit.sdc` (half the period on each side of an inter-unit
path, 250 ps for a pass-through): the safety unit, decode, the walker port and the bus interface
pass (every net routed, no DRC violation, no negative setup or hold slack at the slow and fast
corners; figures and revisions in `doc/known_issues.rst`); rename (-183.5 ps), the I-cache (-103.7
ps), the LSU, the execution unit and the issue unit (-350.6 ps after clock-tree synthesis on
`rf_inj_fire_o`, its layout stopped in global routing) fail setup, and commit, the MMU, the front end, the D-cache and
the FPU have not been laid out. Every RAM-wrapper
array sits in RAM macros (`doc/architecture.rst`, "Storage": the predictor arrays, the I-cache tags
and data, the ROB banks, the D-cache tags and data and the L2 TLB, with out-of-context cell figures
per unit against the budgets of "Cell budget").

## Documents

`doc/architecture.rst` (pipeline, unit boundaries, protocols), `doc/common.rst` (common cells
and technology wrappers), `doc/integration.rst`, `doc/registers.rst`, `doc/testplan.rst`,
`doc/units/*.rst`, `doc/known_issues.rst`.
