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

Every unit of the specification is built and wired into `rtl/top/elm_core.sv` except the snoop
channel. What does not work yet, the targets that are missed and the checks that do not exist
yet are listed in [doc/known_issues.rst](doc/known_issues.rst); the README claims only what
the tests below show.

## Features

- Front end: gshare (4K two-bit counters), 512-entry BTB, 16-entry return stack repaired from
  checkpoints, resume buffer of fall-through packets behind predicted-taken branches, RVC
  realignment, 8-entry fetch queue. L1 I-cache 32 KiB 4-way with way prediction, predecode
  bits, parity, next-line prefetch, two misses.
- Decode of RV64GC (I, M, A, F, D, C, Zicsr, Zifencei), four-wide rename with free lists,
  busy bits and eight map-table checkpoints restored in one cycle.
- Issue queues (integer 24, memory 24 in age order, FP 16) with speculative wakeup behind
  loads and replay; two ALUs, pipelined multiplier, non-blocking radix-4 divider, full bypass.
- FPU: IEEE 754 single and double, four-stage FMA, add/convert/compare pipe, non-blocking
  divide and square root, all flags, dynamic rounding, NaN boxing.
- LSU: two address pipes, 32-entry LQ, 24-entry SQ, forwarding with partial overlap, LR/SC
  and AMOs at the ROB head, misaligned accesses split across lines and pages, device accesses
  at the ROB head with precise access faults, FENCE.I with D-cache write-back.
- L1 D-cache: 32 KiB 8-way VIPT (way = 4 KiB page), write-back, 8 MSHRs, 4-entry write-back
  buffer, SECDED data, parity tags.
- MMU: 16/32-entry micro-TLBs, 1024-entry 4-way L2 TLB with ASIDs and superpages, 16-entry
  walk cache, two Sv39 walkers through the D-cache, 16-region PMP.
- Commit: 96-entry ROB, four retired per cycle, precise traps, M/S/U with delegation, CSRs and
  counters, retire trace port.
- Bus interface: one AXI4 master (128-bit data, 16 IDs, INCR and WRAP), ID allocation across
  fetch, refill, write-back and device paths, per-transaction response timers.
- Safety unit: eight sticky error records in custom M-mode CSRs, one-shot fault injection
  (I-cache arrays), commit watchdog on the safety reference clock, fault outputs with
  acknowledge, safe-state sequencing; `sw/` has the register header and a small driver.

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
make synth   # ASAP7 synthesis with OpenROAD-flow-scripts (SYN_CFG_ID=0 Application)
```

`make setup` installs, as `.ci/run` does, the Debian packages `gcc-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf`, `binutils-riscv64-unknown-elf` and `device-tree-compiler`, and
Spike from PyPI's `spike` package (0.0.5.dev20) into a virtual environment outside the
repository (`ELM_VENV`, default `/opt/elm-venv`); it needs root for `apt-get`.

`make run` takes any bare-metal RV64 ELF that ends through HTIF's `tohost` (the project's
start-up code and symbols are optional): console putchar and the syscall proxy (`SYS_write`,
`SYS_exit`) are served as Spike's front end serves them. `PROG` may also be a `.c` or `.S`
file, compiled with `dv/sw`; `CFG=management` selects the other configuration, `ISA=` Spike's
ISA string (default `rv64gc`), `PLUSARGS=+axi_random` random AXI latency, reordering and
back-pressure. Spike's reference trace and the simulation log go to a new folder under
`build/run/` (printed first), so runs of one ELF never share files. A program whose `tohost`
or `fromhost` lies in cacheable memory needs the snoop channel, which is not built yet (see
[doc/known_issues.rst](doc/known_issues.rst)).

CI (`bash .ci/run`) runs `make setup`, `make lint`, `make elab` and `make test`, that is the
unit tests and `dv/tests/top.list`; the long tests of `dv/tests/nightly.list` run only with
`make nightly`. Known failures (`dv/tests/known_fail.list`) are matched by their reason: a
listed test that fails for another reason, or passes, counts as failed.

## Measured results

Cycle figures from the benchmarks of `make test`, Application configuration, against the
specification's targets (`doc/known_issues.rst` lists the misses):

| Figure | Measured | Target |
|---|---|---|
| load-to-use (`bench_load_use`) | 2.995 cycles | 3 cycles |
| branch resolution to correct-path rename (`bench_branch`) | 6 cycles | at most 8 |
| IPC, L1-resident sort-and-hash (`bench_sort_hash`) | 1.007 | at least 1.6 (missed) |
| DAXPY, double, unrolled four times (`bench_daxpy`) | 3.272 cycles per element | at most 2.0 (missed) |
| streaming loads, 30-cycle memory (`bench_stream`) | 6.901 bytes per cycle | at least 12 (missed) |

`make test` runs every program and random stream on both configurations against Spike (commit
trace and memory scoreboards) with randomized AXI latency, reordering and back-pressure, from
random initial state; the unit benches check their units against reference models. No
synthesis or timing result exists yet.

## Documents

`doc/architecture.rst` (pipeline, unit boundaries, protocols), `doc/integration.rst`,
`doc/registers.rst`, `doc/testplan.rst`, `doc/units/*.rst`, `doc/known_issues.rst`.
