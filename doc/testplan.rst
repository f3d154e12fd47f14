Test plan
=========

The verification environment in ``dv/`` checks the core at its ports, from the specification:
programs built with ``riscv64-unknown-elf-gcc`` run on the core inside a module-based testbench,
every retired instruction is compared with Spike, and the bus-functional models drive the AXI,
snoop, interrupt and safety ports. This page lists what exists, what was run, and what does not
exist yet.

Structure
---------

=========================  ====================================================================
Part                       Files and function
=========================  ====================================================================
Testbench top              ``dv/tb/tb_elm_core.sv`` (parameter ``CfgName``: ``application`` or
                           ``management``), ``dv/tb/tb.f``; clocks and resets
                           (``elm_tb_clk_rst``: 400 MHz core clock, 100 MHz reference clock with
                           a seed-dependent phase, asynchronous resets released at a falling
                           edge); HTIF host (``elm_tb_htif``); retire watchdog
                           (``+watchdog=N``, default 20000 cycles) and ``+max_cycles=N``.
AXI4 slave model           ``dv/agents/elm_tb_axi_slave.sv``: 16 IDs, FIXED/INCR/WRAP, latency
                           1-40 cycles from a fixed seed, reordering across IDs, read-beat
                           interleaving, back-pressure on all five channels, SLVERR/DECERR
                           ranges (``+axi_slverr=LO:HI``, ``+axi_decerr=LO:HI``; DECERR outside
                           RAM and the HTIF page), hooks that drop a read or a write response
                           or answer it late.
Memory image and ELF       ``dv/agents/elm_tb_mem.svh``, ``dv/agents/elm_tb_elf.c`` (DPI-C
                           loader of the ELF segments and symbols).
Snoop model                ``dv/agents/elm_tb_snoop.sv``: off unless ``+snoop_pct=N``; Clean and
                           CleanInvalidate on a data range, Invalidate only on a range the
                           program never writes; one response per request, in order, within
                           10000 cycles.
Interrupt model            ``dv/agents/elm_tb_irq.sv``: six lines (low unless
                           ``+irq_random=N``), ``time_i`` counting at 10 MHz.
Safety-manager model       ``dv/agents/elm_tb_safety.sv``: acknowledges each fault output, counts
                           faults, raises ``safe_state_req_i`` at ``+safe_state_at=N`` and checks
                           that no AXI transaction is open while ``safe_state_grant_o`` is high.
AXI protocol checker       ``dv/assertions/elm_axi_checker.sv`` on the core's master port:
                           handshake stability on all five channels, known valid/ready,
                           reserved burst type, size within the bus, WRAP length and alignment,
                           FIXED length, no INCR crossing 4 KiB, ID range (``Cfg.axi_ids``),
                           WLAST position, WSTRB within the beat's lanes, no B before the
                           address and the last data beat, R and B IDs only for outstanding
                           transactions, RLAST position, valids low in reset.
Commit scoreboard          ``dv/scoreboards/elm_commit_sb.svh``: every trace slot in order
                           against the reference converted from ``spike --log-commits -l
                           --isa=rv64gc``: PC, instruction bits, privilege, destination
                           register and value, store address, size and data, load address,
                           trap, interrupt flag, cause and tval. Not compared: the value read
                           by a CSR instruction from cycle, time, instret, hpmcounter3-31,
                           mcycle, minstret, mhpmcounter3-31, mip and sip (timing-dependent),
                           and the instructions in the HTIF poll loop and the report-mark code
                           (``htif_wait_begin``/``end``, ``mark_begin``/``end``).
Memory scoreboard          ``dv/scoreboards/elm_mem_sb.svh``: shadow image from the ELF and the
                           committed stores; checks every load value on the trace (width, sign
                           extension, NaN boxing of FLW, LR and AMO old values); at the end
                           compares the committed-store image with Spike's stores. The AXI
                           memory is compared with the shadow only after a write-back of the
                           caches, which needs the snoop channel (not built).
Coverage                   ``dv/coverage/elm_cov_trace.sv``: trap causes, interrupt causes,
                           instruction class crossed with privilege. Read with
                           ``verilator_coverage`` (build with ``--coverage-user``; not yet in the
                           runner).
Software                   ``dv/sw/crt0.S``, ``dv/sw/link.ld`` (RAM at 0x8000_0000, the HTIF
                           page with tohost, fromhost and the report slots at 0x4000_0000 in
                           device space), ``dv/sw/elm_lib.[ch]``.
Random generator           ``dv/gen/elm_gen.py`` with the fixed seeds of ``dv/gen/seeds.list``.
Runner                     ``dv/scripts/run_tests.py``; make targets in ``dv/dv.mk``
                           (``test``, ``sw``, ``run``).
=========================  ====================================================================

Test programs end through ``tohost``. Spike runs with
``-m0x40000000:0x1000,0x80000000:0x80000000``. Spike raises address-misaligned exceptions on
plain misaligned loads and stores, which the core performs: such accesses are only in
``misaligned_access``, which runs without the Spike comparison. With ``--isa=rv64gc`` Spike has no
Zicntr, so programs read mcycle and minstret only.

Features, tests and cover points
--------------------------------

Every top-level test runs on both configurations with random AXI timing, after its program has
passed on Spike. "Exists" means the test and its checks are written and the program passes on
Spike; no top-level test has run on the core yet (the RTL does not build yet).

=====================================  ===========================  ===========================
Feature                                Test                         Cover point
=====================================  ===========================  ===========================
RV64I arithmetic, logic, shifts, W     ``rv64i_alu``                ``cg_insn.cp_cls`` ALU
forms, LUI, AUIPC
Branches, JAL, JALR (bit 0 cleared),   ``rv64i_branch``             ``cp_cls`` Branch, Jump
calls and returns
Loads and stores of all widths,        ``rv64i_load_store``         ``cp_cls`` Load, Store,
forwarding, FENCE, FENCE.I                                          Fence
RV64M including divide by zero and     ``rv64m``                    ``cp_cls`` Mul, Div
overflow
RV64A: LR/SC, all AMOs, aq/rl          ``rv64a``                    ``cp_cls`` Amo, LrSc
RV64C integer instructions             ``rv64c``                    ``cp_cls`` Compressed
Zicsr on mscratch, counters            ``zicsr``                    ``cp_cls`` Csr
FP enable, fcsr, C.FLD/C.FSD(SP)       ``rv64dc_fcsr`` (known       ``cp_cls`` Fp
                                       failure: no FPU)
Misaligned loads and stores across     ``misaligned_access``        none yet
beat, line and page                    (``+no_traps``)
Illegal instruction (cause 2)          ``trap_illegal``             ``cg_trap.cp_exc`` illegal
ECALL from M (11)                      ``trap_ecall``               ``ecall_m``
EBREAK, C.EBREAK (3)                   ``trap_ebreak``              ``breakpoint``
LR/SC/AMO misaligned (4, 6)            ``trap_misaligned``          ``load_misaligned``,
                                                                    ``store_misaligned``
Load, store, fetch access fault        ``trap_access_fault``        ``load_access``,
(5, 7, 1) on DECERR, and on SLVERR     ``trap_slverr``              ``store_access``,
                                                                    ``insn_access``
MRET: MIE/MPIE/MPP, mepc               ``trap_mret``                ``cp_cls`` System
ECALL from U and S (8, 9), MRET in U   ``trap_user`` (known         ``ecall_u``, ``ecall_s``,
                                       failure: no PMP)             ``cp_priv``
Instruction fetch misaligned (0)       cannot occur with C          none
C programs: sort, CRC and hash,        ``c_sort``, ``c_crc_hash``,  ``cg_insn``
strings and memory, list, recursion,   ``c_string``,
console                                ``c_list_recursion``,
                                       ``c_hello``
Random RV64IMAC streams with traps     ``rand_*`` (5 seeds)         ``cg_insn``, ``cg_trap``
IPC >= 1.6, sort and hash, L1-resident ``bench_sort_hash``          marks 0-1 (IPC printed;
(Application)                                                       no pass limit yet)
3-cycle load-to-use                    ``bench_load_use``           marks 0-1: cycles / 1024
<= 8 cycles branch resolution to       ``bench_branch``             marks 0-1 vs 2-3 (indirect),
rename                                                              4-5 vs 6-7 (conditional)
Scoreboards fail on a divergence       ``sb_selftest_sort``,        altered entry found
                                       ``sb_selftest_traps``
AXI model and checker                  ``unit:axi_slave_checker``   four planted violations
=====================================  ===========================  ===========================

Measurements. The testbench prints, for each pair of report marks 2k and 2k+1 written by
``elm_mark()``, the cycles between the retirement of the two marks on the trace, the mcycle
and minstret differences the program read, and their ratio. Load-to-use latency is the cycles
of marks 0-1 of ``bench_load_use`` divided by its 1024 dependent loads. The misprediction
penalty is the cycle difference of marks 0-1 and 2-3 of ``bench_branch`` divided by 256 (every
indirect jump mispredicted by a last-target predictor); the exact resolution-to-rename count
needs the core's branch-resolution and rename signals by hierarchical reference, which is not
built. The figures are not yet compared with the requirements' limits by the runner.

Not built yet
-------------

- Interrupt tests: the interrupt model exists, but Spike cannot take the same interrupt at the
  same instruction; an interrupt on the trace fails the comparison. Self-checking interrupt
  programs and a scoreboard rule for them are missing.
- Timeout tests (dropped read, dropped write response, dropped walker read, late response):
  the slave model's hooks exist and are self-tested; no program or plusarg drives them yet.
- Snoop tests and the end-of-test write-back through Clean snoops: the snoop model exists; the
  core's snoop channel is not built.
- Fault injection, error records, safe-state sequencing: the safety-manager model exists; no
  tests.
- Sv39, page faults, delegation, ASIDs, SFENCE.VMA, FP programs (use case 1): no tests yet.
- Reset under traffic: ``elm_tb_clk_rst.assert_reset()`` exists; no test calls it.
- Covergroups on queue occupancy, hazard pairs and MSHR states: need hierarchical names.
- Pass limits for IPC, load-to-use and misprediction penalty; the DAXPY and streaming-load
  benchmarks.
