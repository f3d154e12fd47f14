# Elmwood-CPU

An out-of-order RV64GC application core (M, S and U modes, Sv39) in SystemVerilog, for the
compute chiplet of a multi-die automotive package: four-wide in the Application configuration,
two-wide in the Management configuration, one AXI4 master, a snoop channel from the inclusive
cluster L2, fault reporting outputs and a safe-state handshake.

```
 boot_addr -> [frontend: gshare BTB RAS resume-buffer] -> [decode] -> [rename] -> dispatch
                   |  ^ redirect                                          |
                [icache]                          [issue: IQs, PRFs] <----+----> [commit: ROB, CSR]
                   |                              |       |       |
                   |                            [exec]  [FPU]   [LSU + dcache] <-- snoop
                   +-------------- [bus interface: IDs, timers] ------+--> AXI4
```

## Status

This repository is being built unit by unit. What works today is listed under Features; what
does not is in [doc/known_issues.rst](doc/known_issues.rst).

## Features

- Packages: one configuration struct (`rtl/pkg/elm_cfg_pkg.sv`) with the Application and
  Management constants, shared micro-op and interface structs (`rtl/pkg/elm_pkg.sv`), AXI4 and
  snoop channel structs (`rtl/pkg/elm_bus_pkg.sv`).
- The top level `rtl/top/elm_core.sv` with its final ports.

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
| AXI IDs | 16 | 4 |

## Use

```
make lint    # Verilator -Wall, slang and Verible format check on both configurations
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test    # unit and top-level tests, ends with "N passed, N failed"
make run PROG=file.elf CFG=application   # one bare-metal program against Spike
```

`bash .ci/run` installs what the checks need (Debian packages `gcc-riscv64-unknown-elf`,
`picolibc-riscv64-unknown-elf`, `device-tree-compiler`; Spike from PyPI's `spike` package into a
virtual environment outside the repository) and runs the three checks.

## Measured results

None yet.

## Documents

`doc/architecture.rst` (pipeline, unit boundaries, protocols), `doc/integration.rst`,
`doc/registers.rst`, `doc/testplan.rst`, `doc/units/*.rst`, `doc/known_issues.rst`.
