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
                           a seed-dependent phase, asynchronous resets falling at 1 ps and
                           released at a falling edge; the core's reset synchronizers start
                           high so that the reset reaches every flop as an edge whatever the
                           random initial state); HTIF host (``elm_tb_htif``); retire watchdog
                           (``+watchdog=N``, default 20000 cycles) and ``+max_cycles=N``;
                           reset under traffic (``+reset_at=N``); fixed memory latency
                           (``+axi_latency=N``: every read and write answered N cycles after
                           its address, no back-pressure).
Latency monitor            ``dv/tb/elm_tb_perf.sv``: cycles from each mispredicted branch's
                           redirect (the execution unit's ``br_redirect``) to the first
                           dispatch slot of rename holding the correct-path PC, by
                           hierarchical reference; events during which the I-cache sent a bus
                           read are counted apart. Printed for the whole run and per marks
                           pair. The testbench also prints, per marks pair, the number of
                           loads retired and the cycles of the first and last. The same module
                           counts the races of the section "Races" below and the LSU's
                           ordering-violation marks (``ev_viol_o``); every test log ends with
                           ``race counters:`` and ``ordering violations: N in M
                           instructions, X per 1000 instructions``, which the runner adds to
                           the test's result line. ``+race=NAME[,NAME]`` fails a test whose
                           named counter stayed zero. It also counts the snoop cases of section
                           "Snoop cases" (``snoop cases:`` line, ``+snoop_case=NAME``).
AXI4 slave model           ``dv/agents/elm_tb_axi_slave.sv``: 16 IDs, FIXED/INCR/WRAP, latency
                           1-40 cycles from a fixed seed, reordering across IDs, read-beat
                           interleaving, back-pressure on all five channels, SLVERR/DECERR
                           ranges (``+axi_slverr=LO:HI``, ``+axi_decerr=LO:HI``; DECERR outside
                           RAM and the HTIF page), hooks that drop the first read or write
                           response of any address of a 64-byte line or answer it late; the
                           lost-response monitor fails a reuse of the dropped transaction's ID
                           while its response is owed, and with ``+fault_timeout=T`` measures
                           the cycles from the dropped transaction's address handshake to the
                           first trap on the trace of the expected cause (``+fault_cause``,
                           ``+fault_irq``): they must lie in [T - 4, T + 32] (``+fault_slack``).
Memory image and ELF       ``dv/agents/elm_tb_mem.svh``, ``dv/agents/elm_tb_elf.c`` (DPI-C
                           loader of the ELF segments and symbols).
Snoop model                ``dv/agents/elm_tb_snoop.sv``: idle unless ``+snoop_pct=N`` (or the
                           HTIF host asks); Clean and CleanInvalidate on a data range
                           (``+snoop_clean``), Invalidate only on a range the program never
                           writes (``+snoop_inval``), at random times, at most four open.
                           Fails a request not accepted within 2000 cycles, a response missing
                           after 10000, a response without a request, dirty without hit, ERROR
                           without a failed write-back of the line, a hit on a line invalidated
                           and not read on the bus since, a Clean or CleanInvalidate answered
                           dirty before the B of a write-back of the line, or answered before a
                           write-back of the line open at the request completed. It monitors
                           the AXI master: every byte a write to RAM carries must be a value
                           the byte has held (ELF image, retired stores by physical address,
                           host writes); on with the snoops, ``+wb_check`` otherwise. It checks
                           every SC outcome on the retire trace against the invalidating snoops
                           it sent (section "Snoop cases"; ``+sc_check``, ``+sc_fail_cause``);
                           ``+snoop_page_lines=N`` keeps its random lines to the first N lines
                           of each page. Second coherent agent (``+agent=1``,
                           ``dv/agents/elm_tb_l2_agent.svh``): runs the program's script
                           ``elm_agent_script`` (``dv/tests/cases/elm_agent.h``) as another core
                           would, through the same channel: a write takes the line with a
                           CleanInvalidate (Invalidate for lines the core never writes) and
                           writes the AXI model's memory in the cycle the response is taken; a
                           read cleans the line (Clean) and reads the memory then; reads can be
                           logged and the log written into the program's memory (section
                           "Litmus tests").
Interrupt model            ``dv/agents/elm_tb_irq.sv``: six level lines, low unless
                           ``+irq_random=N``: then in every cycle one idle line of
                           ``+irq_mask=HEX`` (default all six) rises with a probability of N per
                           mille (seed ``+irq_seed``, default the AXI seed); a line stays high
                           until the core takes its interrupt (seen on the trace) and falls 1 to
                           32 cycles later, like a controller's acknowledge; one rise in four is
                           a pulse withdrawn after 20 to 400 cycles, taken or not. ``time_i``
                           counts one tick per 40 cycles (10 MHz); with ``+irq_random`` it
                           starts at a random value below 2^40 with a random period of 8 to 64
                           cycles. Every read of ``time`` on the trace must return the time
                           input of the last 4 ticks seen while the core was not halted (a
                           read that executed before a safe-state halt retires after it),
                           at most the current one and never less than the previous read.
Safety-manager model       ``dv/agents/elm_tb_safety.sv``: acknowledges each fault output, counts
                           faults, raises ``safe_state_req_i`` at ``+safe_state_at=N`` (held), or
                           at random with ``+safe_state_random=N`` (each request 1000 to N cycles
                           after the previous release, held until the grant and 1 to 200 cycles
                           more); checks that no AXI transaction is open and no instruction
                           retires while ``safe_state_grant_o`` is high, and that each random
                           request is granted within 5000 cycles.
AXI protocol checker       ``dv/assertions/elm_axi_checker.sv`` on the core's master port:
                           handshake stability on all five channels, known valid/ready,
                           reserved burst type, size within the bus, WRAP length and alignment,
                           FIXED length, no INCR crossing 4 KiB, ID range (``Cfg.axi_ids``),
                           WLAST position, WSTRB within the beat's lanes, no B before the
                           address and the last data beat, R and B IDs only for outstanding
                           transactions, RLAST position, valids low in reset.
Co-simulation              ``dv/cosim/elm_cosim.cc`` (DPI-C, ``dv/cosim/elm_cosim_pkg.sv``),
                           linked against the Spike wheel's ``libriscv.so`` and ``libfesvr.a``
                           and built by the runner with Verilator's C++ compiler. Spike's
                           ``processor_t`` (ISA ``rv64gc_zicntr_zihpm_zicclsm``: the core's
                           counters and its misaligned accesses in hardware; ``+cosim_isa=``)
                           runs on a memory of its own with the runner's map (RAM at
                           0x8000_0000 for 2 GiB, the HTIF page at 0x4000_0000 as a device,
                           every other address an access fault), loaded from the same ELF and
                           started at the core's boot address in M mode, its PMP registers set
                           to the core's reset values. Each trace slot steps Spike by one
                           instruction or trap, and compares PC, instruction bits, privilege,
                           the integer or FP register written and its value, the store (address,
                           size, data), the load address, and for a trap its cause, tval and
                           epc. After every cycle with retirements the core's CSR state
                           (by hierarchical reference to the CSR file) is compared with Spike's:
                           mstatus, medeleg, mideleg, mie, mtvec, mcounteren, mscratch, mepc,
                           mcause, mtval, the software-written bits of mip, stvec, scounteren,
                           sscratch, sepc, scause, stval, satp, fflags, frm, pmpcfg0/2,
                           pmpaddr0-15 and the privilege level. Forced from the core into Spike
                           (legitimately different): the value read from cycle, time, mcycle,
                           hpmcounter3-31, mhpmcounter3-31, mip, sip, mvendorid, marchid,
                           mimpid and mconfigptr; loads from device space and from
                           tohost/fromhost; an SC that failed on the core (Spike's reservation
                           is dropped before the step) or succeeded where the last LR reserved
                           the same 64-byte granule; misa after a write; the custom M-mode CSR
                           window 0x7C0-0x7FF (Spike gets the core's result and the next PC).
                           Interrupts: the co-simulation records the six lines as the interrupt
                           agent drives them, every cycle; the core samples them one edge later
                           (no synchronizer on the ports, ``doc/integration.rst``) and takes an
                           interrupt a fixed number of cycles after that (3 trace cycles from
                           the agent's drive to the trap's slot, measured in irq_random: all
                           1495 interrupts of Management). For an interrupt on the trace
                           Spike's mip gets the lines of the cycle in that window whose lines
                           make Spike choose the core's cause (software-written bits kept),
                           Spike decides whether and which interrupt to take (its priority,
                           enables and delegation) and the core's cause must be Spike's; the
                           lines stay out of Spike's mip during every other step. So an
                           interrupt taken on a line that is low, below a higher-priority
                           pending one, or after its line fell fails the test. An interrupt
                           that stays pending and enabled in Spike's state
                           (the lines as the core sees them, mie, mideleg, mstatus, privilege)
                           for more than 1000 cycles (``+cosim_irq_limit=N``) without being
                           taken fails the test, except while the safe state is requested. The
                           first divergence ends the test with both sides printed. On by
                           default; ``+cosim=0`` (or ``+compare=0``) turns it off, ``+offline=0``
                           keeps it and turns off the reference-trace comparison below.
Commit scoreboard          ``dv/scoreboards/elm_commit_sb.svh``: every trace slot in order
                           against the reference converted from Spike's own run (``spike
                           --log-commits -l``, the line's ``isa=``; used by the scoreboard
                           self-tests and with ``+offline=1`` or ``+cosim=0``: the runner turns
                           it off where the co-simulation runs): PC, instruction bits,
                           privilege, destination register and value, store address, size and
                           data, load address, trap, interrupt flag, cause and tval. Not
                           compared: the value read by a CSR instruction from cycle, time,
                           instret, hpmcounter3-31, mcycle, minstret, mhpmcounter3-31, mip and
                           sip (timing-dependent), and the instructions in the HTIF poll loop
                           and the report-mark code (``htif_wait_begin``/``end``,
                           ``mark_begin``/``end``).
Memory scoreboard          ``dv/scoreboards/elm_mem_sb.svh``: shadow image from the ELF and the
                           committed stores, kept by physical address (each access translated
                           by an Sv39 walk over the image with the retiring instruction's satp
                           and effective privilege; walks that fault, page-table entries
                           outside RAM and page-crossing accesses are skipped and counted);
                           checks every load value on the trace (width, sign
                           extension, NaN boxing of FLW, LR and AMO old values); at the end
                           compares the committed-store image with Spike's stores, walked with
                           the core's satp and mstatus at the matching retirement. Final
                           image (with the co-simulation): after the program's exit the
                           testbench halts the core (it forces the safety unit's halt net: no
                           fetch, retirement or trap; the bus keeps granting), so that an exit
                           loop that stores to tohost again and again adds nothing; the
                           committed stores drain, the testbench requests the D-cache's clean
                           sweep (the one FENCE.I uses, by forcing its request net), and once
                           no AXI transaction is open the AXI model's
                           memory is compared with Spike's doubleword by doubleword over every
                           page either holds (RAM only, tohost and fromhost excepted).
                           With the second agent its writes enter the shadow in the cycle they
                           reach the AXI memory, and a load of a byte the agent wrote must
                           return the bytes as they all were at one time of the load's window:
                           from the trace cycle of the instruction a ROB size older, less 2
                           cycles (the load was dispatched after it left the ROB), to the
                           load's retirement, each byte no older than the core's own last store
                           to it; anything else, a value never written or one overwritten
                           before the window, fails. Without the co-simulation the caches are
                           cleaned at the exit and the AXI memory compared with the shadow.
                           An agent write to a byte whose core store may still be in the store
                           queue, or an AMO or SC changing a byte the agent wrote in its
                           window, fails as a test-construction error (their order is not
                           modeled); an AMO that writes back the value it read is not applied.
Coverage                   ``dv/coverage/elm_cov_trace.sv`` (from the trace): trap causes,
                           interrupt causes, instruction class crossed with privilege, FP
                           operation crossed with format and with rounding mode (``cg_fp``),
                           register hazards (``cg_reg_hazard``: producer class, consumer class,
                           distance 1, 2, 3 or 4-8 retired instructions, integer or FP file)
                           and memory hazards (``cg_mem_hazard``: store-load, load-store,
                           store-store over the last 16 accesses, same bytes or partial
                           overlap, distance). ``dv/coverage/elm_cov_core.sv`` (every cycle, by
                           hierarchical reference): occupancy (empty, below half, half or more,
                           full) of the fetch queue, the integer, memory and FP issue queues,
                           the ROB, LQ and SQ (``cg_queues``, ROB crossed with LQ and SQ), each
                           MSHR's state (free, AR, refill) and the number busy at once. Every
                           coverpoint names its bins (Verilator's automatic bins would put
                           every value of an enum into one). With ``ELM_COVERAGE=1`` the
                           runner builds the testbenches with ``--coverage-user`` into
                           ``tb_<cfg>_cov``; each run writes ``coverage_<program>_<cfg>.dat``
                           there (``+cov_file=``), read with ``verilator_coverage``. ``make
                           coverage`` (``dv/scripts/coverage.py``) adds line and branch points
                           and reports them per unit (see Coverage results).
HTIF host                  ``dv/tb/elm_tb_htif.sv``: a retired store to tohost (by physical
                           address, translated by the memory scoreboard's Sv39 walk) is a
                           command served as Spike's front end serves it: exit, console putchar
                           (device 1, command 1), the syscall proxy (a 64-byte block; SYS_write
                           prints, SYS_exit ends; the return value in the block, fromhost = 1);
                           tohost cleared after each command. Host writes go to the bus memory
                           and both scoreboard images; a word in cacheable memory is written
                           behind a CleanInvalidate of its line and followed by an Invalidate
                           (the snoop model), so that the core reads it from the bus. Only
                           ``tohost`` is required of the ELF; ``fromhost``, the report slots
                           and the scoreboard's skip symbols are optional, and the runner
                           gives the poll loops it finds in Spike's trace (a load of tohost or
                           fromhost and the branch back) as skip regions.
Software                   ``dv/sw/crt0.S``, ``dv/sw/link.ld`` (RAM at 0x8000_0000, the HTIF
                           page with tohost, fromhost and the report slots at 0x4000_0000 in
                           device space), ``dv/sw/elm_lib.[ch]``.
Random generator           ``dv/gen/elm_gen.py`` with the fixed seeds of ``dv/gen/seeds.list``;
                           the seed feature ``fp`` adds F and D instructions, ``noamo`` leaves
                           out AMO, LR and SC. ``big``: 1600 blocks (about 40,000 retired
                           instructions) with accesses over a 64 KiB area (twice the
                           Application D-cache) through three base registers moved at random,
                           loads overlapping recent stores with another width or offset,
                           bursts of loads to one line and strides of a line, AMOs and LR/SC
                           there, calls to leaf functions through JAL and JALR (link ra or t0)
                           returning through JALR, CSR accesses (mscratch, sscratch, mepc,
                           mstatus); ``mis`` adds misaligned accesses across doublewords,
                           lines and pages (run with ``isa=rv64gc_zicclsm``). ``vm``: the
                           stream in U mode under Sv39 (section "Random streams under Sv39").
                           Every seed runs on both configurations.
Runner                     ``dv/scripts/run_tests.py``; make targets in ``dv/dv.mk``
                           (``setup``, ``test``, ``nightly``, ``sw``, ``run``). A ``figure=``
                           option of a ``dv/tests/top.list`` line computes a benchmark figure
                           from the log and compares it with its ``min=`` or ``max=`` target in
                           the Application configuration (see Measurements); ``isa=`` is
                           Spike's ISA string (default the core's,
                           ``rv64gc_zicntr_zihpm_zifencei_zicsr``); ``sw=bare`` links the
                           program without ``dv/sw``, ``ld=`` with a linker script of
                           ``dv/tests/cases``. Where the co-simulation runs the runner passes
                           ``+offline=0``: a counter value stored to memory, or an SC that
                           Spike's own run fails at its interleaving boundary, is forced from
                           the core in lock step, which the offline trace cannot do. Spike's
                           reference run stops at 5,000,000 instructions
                           (``SPIKE_MAX_INSNS``), which fails the test. Known failures
                           (``dv/tests/known_fail.list``) carry a regular expression with one
                           group that captures the failure's figure, and a band
                           ``low..high``: the pattern is matched against the first failure
                           reason only (the runner's message, or the log's first diagnostic
                           line), and the figure must lie in the band; a figure outside it
                           (either way), another reason, or a pass is counted as failed. The
                           two core testbenches build first, then the unit benches, each build
                           a task of its own (section "CI run time"). ``make run``
                           (``--run``) takes any bare-metal ELF that runs on Spike and puts
                           Spike's reference, the skip file and the log in a new folder under
                           ``$BUILD_DIR/run``; ``PLUSARGS=+axi_random`` turns on random AXI
                           timing. The Spike reference keeps every instruction from the ELF
                           entry point on (only Spike's boot ROM is dropped).
=========================  ====================================================================

Test programs end through ``tohost``. Each program first runs on Spike alone
(``--log-commits -l -m0x40000000:0x1000,0x80000000:0x80000000``, ``--isa=`` the line's ``isa=``,
by default ``DEFAULT_ISA`` of ``dv/scripts/run_tests.py``, the core's
``rv64gc_zicntr_zihpm_zifencei_zicsr``): that run gives the exit status, the poll loops the
comparison skips and the reference trace. A test of the core testbench without ``compare=off``
is then compared with Spike in lock step by the co-simulation (Spike's ISA
``rv64gc_zicntr_zihpm_zicclsm`` and the further extensions of the line's ``isa=``, e.g.
``_svadu``); there the runner passes ``+offline=0``, so the reference trace is not compared as
well (``+offline=1`` adds that comparison). A ``compare=off`` test has no Spike comparison and
checks itself (program, testbench and scoreboard checks); the scoreboard self-tests
(``tb=elm_tb_sb_selftest``) play the reference trace back against the commit scoreboard. Spike
without ``_zicclsm`` raises address-misaligned exceptions on plain misaligned loads and stores,
which the core performs: the co-simulation has it, the Spike-alone runs of ``rand_big_mis``,
``sv39_misaligned``, ``race_mis_fault`` and ``dev_read_once`` have it through
``isa=rv64gc_zicclsm``, and ``misaligned_access`` is ``compare=off``.

Features, tests and cover points
--------------------------------

Every line of ``dv/tests/top.list`` runs on both configurations unless it names one (``cfg=``,
17 lines: the scoreboard self-tests, ``bench_sort_hash``, ``bench_daxpy``, ``bench_stream``,
``fp_arith``, ``fp_convert_compare``, ``race_sfence_ad`` and the ``first_*`` power-up tests in
Application, ``csr_epc_reset_*`` in Management; ``dv/tests/nightly.list`` adds the Management
runs of those benchmarks and FP sweeps),
after its program has ended on Spike, and with random AXI timing unless ``+axi_latency=N`` fixes
the latency (``bench_stream`` 30 cycles, ``fence_sq_full`` 100, ``safety_dc_bound`` 200). The
state of the last runs is under Results.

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
FP enable, fcsr, C.FLD/C.FSD(SP)       ``rv64dc_fcsr``              ``cp_cls`` Fp
FADD, FSUB, FMUL, FDIV, FSQRT, FMADD,  ``fp_arith``                 ``cg_fp.x_op_fmt``,
FMSUB, FNMSUB, FNMADD, S and D: every                               ``cg_fp.x_op_rm``
pair of 16 special operands (RNE),
32 triples under the 5 static modes
and dynamic with frm = 0..4; fflags
after each operation, accrual
FCVT all forms (W, WU, L, LU both      ``fp_convert_compare``       ``cg_fp.cp_op`` CvtFI,
ways, S-D) under every mode, FMV,                                   CvtIF, CvtFF, Sgnj,
FSGNJ*, FMIN/FMAX, FEQ/FLT/FLE,                                     MinMax, Cmp, MvClass,
FCLASS, NaN boxing of S operands,                                   MvIF
canonical NaN, NV/NX on conversions
FLW/FSW/FLD/FSD at offsets -2048 to    ``fp_loadstore``             ``cp_cls`` Load, Store,
2047, C.FLD/C.FSD/C.FLDSP/C.FSDSP,                                  Compressed
FLW boxing, FSW of an unboxed
register, forwarding FP <-> integer,
partial overlap, FP load-use chain,
8 KiB strided copy
Reserved rounding modes (static 101,   ``fp_rm_illegal``            ``cg_trap.cp_exc`` illegal,
110; dynamic with frm 101-111) per                                  ``cg_fp.cp_rm`` dyn
pipe; no trap for ops without rm
A store and a younger load of the      ``mem_dep_same_cycle``       none yet
same bytes sent to the two address
pipes in one cycle (full and partial
overlap, no overlap)
Misaligned loads and stores across     ``misaligned_access``        none yet
beat, line and page                    (``+no_traps``)
Stream prefetch bounds: three streams  ``pf_page_bound``             ``read sources:`` and
up to the end of a page followed by a  (``+forbid_read``,            ``forbidden reads`` lines
page the program never uses, the end   ``+forbid_pf_read``,          of ``elm_tb_perf``: reads
of main memory and a locked PMP        ``+pf_min``)                  per source (stream
region inside a page; no stream-                                     prefetch, demand load,
prefetch read outside the page of a                                  store drain or head
load not younger than an unresolved                                  sequencer, walker, fetch,
branch, no read of any source in the                                 device, unattributed)
PMP region or past main memory
The same three streams, each followed  ``pf_page_pause``            as for ``pf_page_bound``
by a pause with no memory access, so   (the same plusargs)
that a lookup past a bound finds a
free MSHR
Hardware D update for a store (Sv39,   ``sv39_store_ad_window``,    the Spike comparison (the
Svadu), then a load of its PTE 0 to    ``_snoop`` (Clean and        PTE load's value)
15 multiplies behind it, the PTE line  CleanInvalidate of the
evicted in odd rounds                  page-table lines)
Illegal instruction (cause 2)          ``trap_illegal``             ``cg_trap.cp_exc`` illegal
ECALL from M (11)                      ``trap_ecall``               ``ecall_m``
EBREAK, C.EBREAK (3)                   ``trap_ebreak``              ``breakpoint``
LR/SC/AMO misaligned (4, 6)            ``trap_misaligned``          ``load_misaligned``,
                                                                    ``store_misaligned``
Load, store, fetch access fault        ``trap_access_fault``        ``load_access``,
(5, 7, 1) on DECERR, and on SLVERR     ``trap_slverr``              ``store_access``,
                                                                    ``insn_access``
MRET: MIE/MPIE/MPP, mepc               ``trap_mret``                ``cp_cls`` System
ECALL from U and S (8, 9), MRET in U   ``trap_user``                ``ecall_u``, ``ecall_s``,
                                                                    ``cp_priv``
Instruction fetch misaligned (0)       cannot occur with C          none
C programs: sort, CRC and hash,        ``c_sort``, ``c_crc_hash``,  ``cg_insn``
strings and memory, list, recursion,   ``c_string``,
console                                ``c_list_recursion``,
                                       ``c_hello``
Random RV64IMAC streams with traps     ``rand_alu_mem_a``,          ``cg_insn``, ``cg_trap``
                                       ``rand_alu_mem_b``,
                                       ``rand_branchy``,
                                       ``rand_traps``,
                                       ``rand_long``
Random streams with F and D            ``rand_fp_a``,               ``cg_fp``, ``cg_insn``,
instructions (every class above,       ``rand_fp_b``,               ``cg_trap``
random rm, frm and fflags accesses;    ``rand_fp_long`` (no AMOs),
traps, reserved frm)                   ``rand_fp_traps`` (AMOs,
                                       LR/SC, traps)
IPC >= 1.6, sort and hash,             ``bench_sort_hash``          marks 0-1: ``figure=ipc``,
L1-resident                                                         ``min=1.6``
3-cycle load-to-use                    ``bench_load_use``           marks 0-1:
                                                                    ``figure=latency``,
                                                                    ``max=3``
<= 8 cycles branch resolution to       ``bench_branch``             marks 0-1 (indirect) and
rename                                                              4-5 (conditional):
                                                                    ``figure=redirect``,
                                                                    ``max=8``
DAXPY, double, L1-resident, unrolled   ``bench_daxpy``              marks 0-1, 4096 elements:
four times: <= 2.0 cycles per element                               ``figure=cpe``, ``max=2.0``
>= 12 bytes per cycle on streaming     ``bench_stream``             marks 0-1, 65536 bytes:
loads, 30-cycle memory                 (``+axi_latency=30``)        ``figure=bpc``, ``min=12``
Reset under traffic: reset with AXI    ``reset_traffic``            ``resets under traffic``
reads and writes open, memory          (``+reset_at=3000``),        line of the log (the test
reloaded, the whole program again      ``reset_traffic_late``       fails without a reset)
against Spike                          (``+reset_at=40000``)
Interrupts from the six lines at       ``irq_random``,              ``cg_irq.cp_irq``
random, taken in M mode; SSIP set by   ``irq_random_fast``
software; time reads; mstatus.FS       (``+irq_random``,
Clean to Dirty; each at the            ``+offline=0``)
co-simulated instruction
Supervisor interrupts delegated and    ``irq_smode``                ``cg_irq.cp_irq``,
taken in S mode under Sv39, machine                                 ``cg_insn.cp_priv``
interrupts taken from S mode
Safe-state requests at random during   ``irq_random_safe``          ``safe state: N granted``
interrupts: halt, grant, resume        (``+safe_state_random``)     line of the log
Interrupt while a device load is       ``irq_dev_load``             ``cg_irq.cp_irq``; the
outstanding at the ROB head: device    (``+irq_random=60``,         program's count of
stores and loads in a loop, the load   ``+irq_mask=808``,           interrupts right after a
retires first                          ``+offline=0``)              device load (at least one)
Scoreboards fail on a divergence       ``sb_selftest_sort``,        altered entry found
                                       ``sb_selftest_traps``
AXI model and checker                  ``unit:axi_slave_checker``   four planted violations
Large random streams over a 64 KiB     ``rand_big_a``,              ``cg_insn``, ``cg_trap``
area (misses, evictions, write-backs,  ``rand_big_traps``,
overlap, calls, CSRs, traps, FP,       ``rand_big_fp``,
misaligned)                            ``rand_big_mis``
HTIF syscall proxy and console from a  ``htif_syscall``             console lines of the log
program without dv/sw (own entry,      (``sw=bare``)
tohost, fromhost)
Random snoops against the snoop        ``snoop_random``             ``snoops:`` line of the
model's checks                                                      log
Snoops on lines in the write-back      ``snoop_evict``,             ``snoop cases:`` line of
path, with committed stores in the     ``snoop_sq``,                the log (``+snoop_case``,
SQ, reserved by LR (SC outcome         ``snoop_lrsc``,              section "Snoop cases")
checked), load-load refetch on an      ``snoop_load_order``
invalidation
Lost read, write response and walk     ``fault_lost_read``,         ``lost response:`` line of
read: fault within the timeout         ``fault_late_read``,         the log (cycles measured)
measured from the trace, late          ``fault_lost_wb``,
response discarded, no ID reuse;       ``fault_lost_walk``,
timers off: watchdog fatal, safe       ``fault_lost_wb_irq``,
state with only the dropped read open  ``fault_lost_wdt``
RVC expansion of every compressed      ``unit:decode_seed1``,       counts per unit class in
parcel; decode of random 32-bit words  ``unit:decode_seed2``        the log
against an independent model
Bus interface: ID allocation and       ``unit:biu_app_1``, ``_2``,  ``requests:`` and ``drop``
reuse, reordering, WRAP, timers,       ``unit:biu_mgmt_1``, ``_2``  lines of the log
late-response discard, quarantine,
idle (four requesters with reference
queues, the AXI slave model); writes
the slave stalls (no AW, W stopped
part way): answer window from the
port handshake, fill beats
Front end, exact return-stack repair:  ``unit:fe_app_ras_1``,       ``return stack:`` line of
wrong paths that return, return and    ``_2``,                      the log (pop-pop-push
call before their branch resolves (12  ``unit:fe_mgmt_ras_1``       wrong paths at least 20)
cycles after decode); every correct-
path return after the warm-up is
predicted
Front end, training on the correct     ``unit:fe_app_rand_1`` to    ``predictor updates sent:``
path: updates of wrong-path branches   ``_5``,                      and ``training applied:``
(masked by the older mispredicted      ``unit:fe_mgmt_rand_1`` to   lines (each kind sent)
one) and in the cycle of a commit      ``_3``
flush never reach gshare or the BTB;
every training input was sent
MMU unit bench, random: lookups on     ``unit:mmu_app_1`` to        event counts of the log
every port against the Sv39/PMP        ``_4``, ``unit:mmu_mgmt_1``  (each must be nonzero)
model, PTE changes with SFENCE.VMA,    to ``_4``
control, PMP and A/D-update changes,
flushes, L2 TLB parity flips, reset
under traffic
MMU unit bench, what the TLBs hold:    ``unit:mmu_app_tlbs_1``,     exact and bounded lookups
every lookup's micro-TLB hit or miss   ``_2``,                      per sequence, L2 TLB hits,
and every miss's walker reads against  ``unit:mmu_mgmt_tlbs_1``,    walks by start level,
a model of the micro-TLBs, L2 TLB and  ``_2``                       ambiguous fills (log; each
walk cache (exact where the            (``tb_elm_mmu_tlbs``)        kind must occur)
specification fixes the outcome,
capacities as bounds where
replacement is the implementation's):
repeat lookups of 4 KiB, 2 MiB and 1
GiB pages; walk-cache reuse (same 2
MiB region: one read; same 1 GiB
region: two); the L2 TLB shared by
both sides; each SFENCE.VMA form with
two ASIDs, global leaves and a global
pointer; faults, which fill nothing;
micro-TLB and L2 TLB set capacity
Commit unit bench (``dv/unit/commit``  ``unit:cm_app_1``,           ``commit bench: cover``
and the section below): retirement,    ``_irq``, ``_csr``,          lines of the log (each
ROB pointers, exception record, traps  ``_exc``, ``_long``,         must be nonzero; the
and delegation, xRET, WFI, FENCE.I,    ``_race``;                   ``_long`` tests also every
SFENCE.VMA, every CSR's access and     ``unit:cm_mgmt_1``,          interrupt and exception
write rules, counters, interrupt       ``_irq``, ``_csr``,          cause)
choice and timing, against a           ``_exc``, ``_long``,
cycle-level model; retire throughput   ``_race``
MMU array fault injection              ``safety_mmu_inject``        the program's checks (exit
(``msafeinj`` IDs 4-7: instruction                                  code names the failed one)
and data micro-TLB, L2 TLB, walk
cache), single- and double-bit: the
access's result, FIRED, one corrected
record with source, syndrome and
entry index
Fetch PMP and fetch permission per     ``fetch_boundary``           the Spike comparison (every
instruction: a region boundary inside                               retired instruction, mepc
a 16- or 32-byte window, jumps into a                               and mtval of each fault)
hole, RVC and 32-bit instructions
ending at or crossing a region
boundary and a page boundary (Sv39,
next page not executable or unmapped)
Squashed device loads and faulting     ``dev_squash``               ``lsu cases:`` and
loads make no bus access; every read                                ``device-space reads:``
of device space a single beat with                                  lines (section "LSU
AxCACHE 0, one per device load                                      ordering and device cases")
Load-load coherence of one address     ``snoop_load_same``          ``lsu cases:`` line
under invalidations and a second
agent's writes
One device read per device load: a     ``dev_read_once``            ``lsu cases:`` and
read-sensitive register, unrelated                                  ``read-sensitive register:``
invalidations                                                       lines
The first LR or AMO after power-up,    ``first_lr``,                ``lsu cases:`` and
100 starts with random LSU stage       ``first_amoor``,             ``power-up starts:`` lines
payloads (Application)                 ``first_amoadd``
FENCE behind a full store queue: no    ``fence_sq_full``            ``fence order:`` line
read behind it before the older
stores are written
Random streams with a FENCE every 10   ``rand_fence_a``,            ``cg_insn.cp_cls`` Fence,
to 20 instructions, ECALL and CSR      ``rand_fence_b``             ``cg_trap``
writes (the LSU's assertions)
=====================================  ===========================  ===========================

Measurements. The testbench prints, for each pair of report marks 2k and 2k+1 written by
``elm_mark()``, the cycles between the retirement of the two marks on the trace, the mcycle
and minstret differences the program read, and their ratio; the loads retired between the
marks with the cycles of the first and the last; and the branch-resolution-to-rename latencies
of the mispredictions resolved between the marks (``elm_tb_perf``). The runner computes each
benchmark's figure from these lines (``figure=`` in ``dv/tests/top.list``) and prints it in
both configurations; in the Application configuration a figure that misses its target fails
the test (the targets are the requirements', use case 5; the Management configuration is not
bound by them):

- ``ipc``: instructions / cycles of marks 0-1 (``bench_sort_hash``, second run of the kernel,
  caches and predictors warm).
- ``latency``: (cycle of the last load - cycle of the first load) / (loads - 1) between marks
  0 and 1 of ``bench_load_use``, whose 1024 loads form one dependent chain: each load retires
  one load-to-use latency after the previous one, and the marks' own cycles are left out.
- ``redirect``: the largest latency, in marks 0-1 and 4-5 of ``bench_branch``, from the cycle
  a mispredicted branch's redirect leaves the execution unit to the first cycle rename
  dispatches the instruction at the correct-path address. Mispredictions during which the
  I-cache sent a bus read (the correct path, or a next-line prefetch, missed) are printed
  apart and not compared: their latency is the memory's.
- ``cpe``: cycles of marks 0-1 / 4096 elements (``bench_daxpy``: eight passes over 512-element
  vectors after a warm-up pass).
- ``bpc``: 65536 bytes / cycles of marks 0-1 (``bench_stream``: 64 KiB of LD, every line a
  D-cache miss, memory latency 30 cycles from the address handshake, no back-pressure).

Safety and bus-interface rules
------------------------------

Tests of the watchdog's fatal output across a stopped core clock, of what is open on the AXI
master at the safe-state grant, of AxPROT on every path and of the 16-cycle bound from
detection to the fault output (``doc/units/safety.rst``, ``doc/units/biu.rst``,
``doc/integration.rst``). They are written from those documents; expected values come from
the AXI model and the rules, not from the design.

=====================================  ==============================================================
Test                                   What it checks
=====================================  ==============================================================
``unit:safety_clkstop_*``              ``tb_elm_safety_clkstop``: watchdog armed, retirement stops,
(``dv/unit/safety``, nine lines)       the core clock stops (held low) and restarts after a hold.
                                       ``fault_fatal_o`` must rise within the timeout plus 120
                                       reference cycles of the last retirement with no core-clock
                                       edge, never before timeout - 1; from its rise to an
                                       acknowledge after the restart it is checked at every change
                                       (event-driven, so a gap between clock edges is seen) and at
                                       every reference-clock edge; the core domain then shows the
                                       expiry (``msafestat`` bits 10 and 14) and one fatal watchdog
                                       record; the output falls within 3 reference cycles of the
                                       acknowledge edge and stays low. Restart at 400 MHz
                                       (``_nominal``), at a fifth of the reference clock
                                       (49,000 ps: ``_slow``, ``_mgmt``, ``_ack_slow``) and at 80
                                       times it (125 ps: ``_fast``, ``_ack_fast``); the whole test
                                       at those ratios (``_slow_run``, ``_fast_run``); the clock
                                       stopped after the expiry reached the core domain with its
                                       event not yet recorded (``_pending``); an acknowledge raised
                                       while the clock is stopped must leave the output high
                                       (``_ack_*``)
``safety_wdt_clkstop``,                the requirements' use case 3 with timers off: a read dropped
``safety_wdt_clkstop_slow``,           (answered 600 cycles late, inside the drain bound, or lost
``safety_wdt_clkstop_lost``            for good in ``_lost``); the core clock stops 100 cycles after
                                       the drop for 700 reference cycles (``+clk_stop``,
                                       ``elm_tb_clk_rst``) and restarts at 400 MHz or a fifth of
                                       the reference clock (``+clk_restart_ps=49000``).
                                       ``fault_fatal_o`` must rise while the clock is stopped
                                       (``+fatal_in_stop``) and stay high until its acknowledge;
                                       the safe state is requested (FATAL_SAFE) and granted; at the
                                       grant no AXI ID may be open at the ports
                                       (``+safe_open=none``) or, with the read lost for good,
                                       exactly its ID
``safety_grant_open``                  timers on, a read and a write-back response lost for good
                                       (load access fault, bus-error interrupt, two bus-timeout
                                       records), then the safety manager requests the safe state
                                       at the program's mark (``+safe_state_at_mark=0``): at the
                                       grant the IDs open at the ports are exactly the two dropped
                                       transactions' IDs
``axi_prot_paths``                     AxPROT of every AR and AW (``+prot_paths``): I-cache
                                       refills, D-cache refills, a walker read that misses the
                                       D-cache, a write-back, device loads from U (MPRV, MPP = U)
                                       and from M, each path counted and required
``safety_dc_bound``                    a double-bit injection into a dirty D-cache word, timers
                                       off, a device load at the ROB head answered 200 cycles late:
                                       the load of the corrupted word behind it detects the error
                                       while the head waits (its address starts from a CSR read
                                       just before the device load, which issues only at the ROB
                                       head, and goes through three dependent divisions, so that
                                       the load executes after the device load has left and before
                                       its answer in both configurations); the cycles from
                                       detection to ``fault_uncorrected_o`` are measured and
                                       checked against 16, at least one of them with the head
                                       blocked (``+fault_latency_blocked``); the exception, FIRED
                                       and the record (source 3, the word's address) are checked by
                                       the program
``safety_dc_wb_inject``                a double-bit injection into a dirty D-cache word that no
                                       instruction reads; the line is evicted and the error found
                                       as it is written back: the precise hardware-error exception
                                       at the ROB head (``mtval`` the word's address), FIRED and an
                                       uncorrected record of source 3 checked by the program, the
                                       output within 16 cycles by ``elm_tb_fault_latency``; the
                                       program then writes the doubleword again (memory received
                                       the corrupt word)
=====================================  ==============================================================

Checks that run in every top-level test (``dv/tb``):

* ``elm_tb_safe_check``: ``fault_fatal_o`` never falls before an acknowledge has risen; while
  ``safe_state_grant_o`` is high, the AXI IDs open at the master port (counted by
  ``elm_axi_checker`` from AR/R and AW/B, plus a valid AR or AW not yet accepted) equal the IDs
  of the transactions the AXI model dropped and has not answered (none with
  ``+safe_open=none``).
* ``elm_tb_fault_latency``: for every error event at the safety unit's inputs (array ports, bus
  timeout, write-back bus error, watchdog expiry) whose output was low, the cycles from
  detection (the event's cycle minus the owner's register stage the specification gives: 1,
  0 for the watchdog) to the rise of the output of its severity; a figure above 16 fails the
  test. Each figure is printed (``fault latency:`` lines) with whether the ROB head was a
  waiting device load. The D-cache write-back path registers its event twice; the unit's input
  does not show it, so that path's figure is one cycle short.
  Its number of array ports is a testbench constant, checked against the width of the unit's
  port at time 0 (``doc/known_issues.rst``).
* AxPROT (``+prot_check`` or ``+prot_paths`` only): ``elm_tb_prot_paths`` names the path of
  every master AR and AW by the bus interface's requester port that handed over the same
  address (a D-cache refill of a line a walker asked for within 4,096 cycles is a walker read)
  and the effective data privilege of a device access from the CSR state; ``elm_axi_checker``
  compares AxPROT with the rule of ``doc/units/biu.rst`` and counts per path (``AxPROT
  checked:`` line). It is off by default because the rule is new: on the RTL before the rule
  every AR fails it.

The safety manager model (``elm_tb_safety``) gives the fatal acknowledge a new edge every 64
cycles while the output stays high, as ``doc/integration.rst`` asks of a manager whose first
edge came before the watchdog's record.

Results of the clock-stop bench (``BUILD_DIR=... python3 dv/scripts/run_tests.py -j 2
--unit-only --filter clkstop``): on the RTL before the fatal hand-over rule, ``_nominal``,
``_fast``, ``_fast_run`` and ``_ack_fast`` pass and five lines fail, listed in
``dv/tests/known_fail.list``: ``_slow``, ``_mgmt``, ``_slow_run`` and ``_ack_slow`` with
``fault_fatal_o fell 3161518 ps after it rose, before its acknowledge`` (a gap of about 70 ns
after the restart at a fifth of the reference clock), ``_pending`` with ``fault_fatal_o not high
184 reference cycles (msafewdt + 120) after the last retirement`` (the output never rose while
the clock was stopped). With the hand-over rule (the record count crossing back) all nine
pass, and so do the 26 other safety unit tests.

Top-level results, Management configuration only (``BUILD_DIR=... python3
dv/scripts/run_tests.py -j 2 --top-only --cfg management --filter safety_``, then ``--filter
fault_lost`` and ``--filter axi_prot``; the Application configuration was not run):

=============================  =========================================  ================================
Test                           RTL before the rules                       RTL with the rules (scratch merge)
=============================  =========================================  ================================
``safety_wdt_clkstop``         pass                                       pass (grant 206 cycles after the
                                                                          fatal fault, no ID open)
``safety_wdt_clkstop_slow``    fails: ``fault_fatal_o fell 8684776 ps     pass (grant 211 cycles after,
                               after it rose, before its acknowledge``    no ID open)
``safety_wdt_clkstop_lost``    pass (exactly the dropped read's ID open)  pass (ID 2 open, the dropped
                                                                          read's)
``safety_grant_open``          pass                                       pass (IDs 1 and 3 open, the two
                                                                          dropped transactions'; grant 6
                                                                          cycles after the request)
``axi_prot_paths``             fails: ``ARPROT 101 on a fetch refill``,   pass: ``AxPROT checked: 17 fetch
                               the rule gives 111                         refill, 257 data refill, 1 walker
                                                                          read, 193 write-back, 4 device (1
                                                                          from U), 0 unnamed, 0 wrong``
``safety_dc_bound``            fails: the safety unit's                   the same failure
                               ``a_flags_uncorrectable`` on port 4 (FP
                               register file), not analysed
``fault_lost_*``, ``safety_``  as before, except ``safety_rf_inject``     the same
``csr``, ``_ic_parity``,       (exit code 30) and ``safety_mmu_inject``
``_ic_inject``                 (exit code 259), which fail in both runs
=============================  =========================================  ================================

On the scratch merge the testbench also compared the core's ``axi_open_ids_o`` with the IDs
open at the ports in every grant cycle (a check the branch without that port cannot compile):
no difference. The measured detection-to-output figures of these runs (``fault latency:``
lines): bus timeouts (source 16) 4 cycles, the watchdog (source 18) 3 cycles; no figure was
measured with the ROB head blocked (``safety_dc_bound`` stops before its load).
With the monitor's port count a constant (``doc/known_issues.rst``) and the program's FIRED
check reading ``msafeinj`` as the register description gives it (DOUBLE stays set after the
fire, so bits 2:0 read 6), ``safety_dc_bound`` passes in Management (``BUILD_DIR=build/<name>
python3 dv/scripts/run_tests.py -j 2 --top-only --cfg management --filter safety_dc_bound``):
4 cycles from detection to ``fault_uncorrected_o`` with the ROB head a waiting device load.
Planted copies, Management, the same runner: the monitor's earlier parameter
(``$bits(u_dut.u_safety.arr_err_i)``) in place of the constant stops ``safety_rf_inject`` at
time 0 on ``a_err_port_width`` (``arr_err_i holds 146 bits, not 584``); the D-cache data
array's ``inj_fire_o`` tied low fails ``safety_dc_bound`` with exit code 3 (the FIRED check)
and ``+fault_latency_blocked`` (no event with the head blocked). Before the program delayed
its corrupted load, the unplanted run failed ``+fault_latency_blocked`` the same way (the one
event, 4 cycles, came before the device load was sent).
In the Application configuration the three divisions alone were not enough: the program of
that revision, run on this revision's Application testbench with the arguments of its list
line, fails ``+fault_latency_blocked`` (0 of the 1 measured events with the head blocked; the
one figure 4 cycles; not traced: the divisions start as soon as they are renamed, however long
older instructions hold the ROB head). The chain now starts from a CSR read (``mhartid``, its
value masked to 0) placed just before the device load: a CSR instruction issues only at the
ROB head, so the divisions start when the device load is about to become the head. With that,
``run_tests.py --top-only --cfg CFG --filter safety_`` passes ``safety_dc_bound`` in both
configurations: 1 event measured, 4 cycles from detection to ``fault_uncorrected_o``, with the
ROB head a waiting device load (Application and Management).

A planted copy of the scratch merge with two bugs in ``elm_core`` (the safety unit's
``.bus_idle_i(biu_idle)`` -> ``.bus_idle_i(1'b1)``: the grant ignores the bus; and
``fault_uncorrected_o`` driven through a 16-cycle delay between the unit and the port), run with
the same command: ``safety_wdt_clkstop`` and ``_slow`` fail with ``tb: safe state granted with
AXI IDs 2 open at the ports, expected none`` (``elm_tb_safe_check``), ``_lost`` with ``tb: safe
state granted without a uncorrected fault`` (granted before the drain bound abandoned the read),
``safety_grant_open`` with ``tb: fault output 1 not raised 16 cycles after the detection of
source 16`` (``elm_tb_fault_latency``); ``safety_dc_bound`` stops at the assertion above first.

Planted copies of that RTL, each against the nine lines:

==========================================================  ====================================
Planted bug (old text -> new text)                          Caught by
==========================================================  ====================================
``elm_safety_wdt``: ``rec_cnt_q + RecCntWidth'(recorded_i)``  ``_slow``, ``_mgmt``, ``_slow_run``,
-> ``rec_cnt_q + RecCntWidth'(expired_o)`` (hand-over at     ``_ack_slow`` (gap before the
the expiry's arrival, before the record)                     acknowledge), ``_pending`` (no rise
                                                             while stopped); with the RTL's own
                                                             fall assertion removed, the bench's
                                                             monitor reports each first
``elm_safety``: ``fault_q[2] | wdt_fatal_ref`` ->            ``_nominal``, ``_fast``,
``fault_q[2]`` (no reference-clock flop)                     ``_fast_run``, ``_ack_fast``,
                                                             ``_pending`` (no rise within the
                                                             bound)
``elm_safety_wdt``: ``CoreLossCycles = 112`` -> ``126``      ``_nominal``, ``_fast``,
                                                             ``_fast_run``, ``_ack_fast`` (no
                                                             rise within timeout + 120)
``elm_safety``: ``fault_q[2] | wdt_fatal_ref`` ->            ``_ack_slow``, ``_ack_fast`` (the
``fault_q[2] | (wdt_fatal_ref & ~ack[2])`` (an acknowledge   output fell at the acknowledge
while the clock is stopped lowers the output)                raised while stopped); first by the
                                                             RTL's own fall assertion, by the
                                                             bench's monitor with it removed
==========================================================  ====================================

Hardware-error request of a register read and the commit flush (``doc/units/safety.rst``,
"Precise hardware-error request"): the rule is checked in every test by the unit's assertion
``a_hw_err_flushed`` (no request of a register read in the cycle after ``flush_i``). Runs on
the RTL with the rule
(``python3 dv/scripts/run_tests.py --top-only --cfg CFG --filter NAME``, the loaded machine):
``safety_`` (10 tests), ``trap_`` (8), ``zicsr``, ``smode`` (3) and ``irq_smode`` pass in
both configurations, except ``safety_dc_bound`` (Application), a listed known failure as
before. Unit benches: ``cm_`` 12 of 12 pass; ``safety`` 34 of 35 pass, ``safety_one_rand_1``
fails because the bench leaves ``flush_i`` unconnected (``doc/known_issues.rst``). On a scratch
merge with the branch that holds the tests written from the specification (Management):
``csr_epc_reset_s1/s2/s4/s7`` pass (listed there as known failures of the RTL before the
reset); ``safety_rf_store_dist`` takes one exception at each of distances 0 to 18, then at
distance 19 an exception whose ``mepc`` is outside the attempt code (exit code 169), not
analysed.

Planted bug (deliberate test bug, in a scratch copy of the tree, never in the product):

==========================================================  ====================================
Planted bug (old text -> new text)                          Caught by
==========================================================  ====================================
``elm_safety``: ``hw_err_drop``                             ``a_hw_err_flushed`` (hardware-error
``= hw_err_vld_q && hw_err_uop_q && flush_i`` ->            request of a flushed register read
``hw_err_drop = 1'b0`` (a register read's request           left), in a scratch bench of the
outlives the flush)                                         unit alone: a register-file event,
                                                            then ``flush_i`` in the next cycle;
                                                            the same bench on the product RTL
                                                            ends with no request after the
                                                            flush, none from an event in the
                                                            flush cycle, and a D-cache request
                                                            kept across a flush until its
                                                            acknowledge
==========================================================  ====================================

The unit bench drives ``flush_i`` and its model holds the rule (``dv/unit/safety``, written from
"Precise hardware-error request"): a register read's request (an event of source 8 or 9, on
any port) ends at the flush; a register-file event in the flush cycle sets none; a request of
no instruction, or a register read's request that such an event found waiting or came with in
the same cycle, stays across a flush until its acknowledge (its ``tval`` unchanged); an event
of no instruction in the cycle of the flush that ends a register read's request sets a new one.
``tb_elm_safety``'s commit model flushes in 4 % of the cycles at random and in 70 % of the cycles
after a hardware-error acknowledge (the trap's flush); trapping register-file events come in
3 % of the cycles and five times as often in flush cycles; none comes
in the cycle after a flush (the issue unit reads no register in a flush cycle, so the unit's
``a_hw_err_flushed`` treats a request there as a design error). ``+test=hwerr`` checks the
directed cases (the request ended by the flush; none from an event in the flush cycle; a
D-cache request kept across a flush; a register read's request kept once a D-cache event joined
it, and once one came with it on a higher port; a D-cache event in the flush cycle that ends a
register read's request; a register-file event in the acknowledge cycle ended by the trap's
flush; a flush with no request), then 5,000 random cycles. ``tb_elm_safety_clkstop`` flushes in
one core cycle in eight (a generator of its own, so the clocks' random sequences stay those of
each seed) and requires ``hw_err_req_o`` low throughout (no event is driven). Run: ``python3
dv/scripts/run_tests.py --unit-only --filter safety``: 35 of 35 pass (``safety_one_rand_1`` among
them); the six random lines count 2,590 to 3,096 register-read requests each, 286 to 387 of
them ended by a flush, 1,006 to 2,172 requests of no instruction kept across a flush and 1,119
to 1,304 register-file trap events in a flush cycle.

Planted bugs (deliberate test bugs, each in a scratch copy of the tree, never in the product),
run with ``--unit-only`` on ``safety_app_hwerr``, ``safety_app_rand_1``,
``safety_mgmt_rand_1`` and ``safety_one_rand_1``; in the first two the unit's own
``a_hw_err_flushed`` was removed as well, so that the bench's model is what reports:

==========================================================  ====================================
Planted bug (old text -> new text)                          Caught by
==========================================================  ====================================
``elm_safety``: ``hw_err_drop = hw_err_vld_q &&              all four: ``safety_app_hwerr`` at
hw_err_uop_q && flush_i`` -> ``hw_err_drop = 1'b0`` (a       its first flush case ("register
register read's request outlives the flush)                  read: ended by the flush:
                                                             hw_err_req_o valid 1"), the random
                                                             lines on ``hw_err_req_o.valid``
                                                             (expected 0, got 1) within 116
                                                             cycles
``elm_safety``: ``trap_ev[p] = ... && arr_err_i[p].trap      all four: ``safety_app_hwerr``
&& !(trap_uop[p] && flush_i)`` -> without the flush term     ("register-file event in the flush
(a register-file event in the flush cycle sets a request)    cycle"), the random lines on
                                                             ``hw_err_req_o.valid`` within 191
                                                             cycles
``elm_safety``: ``hw_err_uop_d = hw_err_uop_q &&             all four: ``safety_app_hwerr``
!trap_kept_any`` -> ``hw_err_uop_d = hw_err_uop_q`` (an      ("register read, then an event of
event of no instruction does not keep a waiting register     no instruction: kept at the
read's request)                                              flush"), the random lines on
                                                             ``hw_err_req_o.valid`` (expected
                                                             1, got 0) by cycle 9,610
``elm_safety``: ``hw_err_drop = hw_err_vld_q &&              all four: ``safety_app_hwerr``
hw_err_uop_q && flush_i`` -> ``hw_err_vld_q && flush_i``     ("event of no instruction: kept at
(the flush ends every request)                               the flush"), the random lines on
                                                             ``hw_err_req_o.valid`` (expected
                                                             1, got 0) by cycle 1,949
==========================================================  ====================================

Races
-----

The five races of the specification's verification section are directed tests
(``dv/tests/cases/race_*.c``, lines ``race_*`` of ``dv/tests/top.list``; the second race is two
tests). ``elm_tb_perf`` counts each race from core signals by hierarchical reference, and each
test names its counter with ``+race=``: a test whose race never happened fails ("tb: race NAME
never occurred"), so none can pass vacuously. The counters are printed in every test's log.

======================  ======================  ===================================================
Test                    Counter (``+race=``)    The event counted
======================  ======================  ===================================================
``race_snoop_refill``   ``snoop_refill``        an invalidating snoop reaches its ordering point
                                                (``snoop_inv``) on a line for which, while the
                                                snoop waited in ``SnpWait`` for the line's refill,
                                                a load was answered ``DcHit`` from that refill
                                                (the critical chunk served it before the line was
                                                valid). Also printed: how many of them marked an
                                                older load for refetch (``ev_snoop_o``).
``race_flush_ecc``      ``flush_ecc``           a mispredict redirect (``br_redirect``) in the cycle
                                                a D-cache lookup answers ``DcConflict`` because of a
                                                data ECC error (a double-bit error in a refilling
                                                chunk or a clean line, or an error event not
                                                taken): the replay and the flush meet.
``race_walk_squash``    ``walk_squash``         a data-side walk of a page in ``+race_walk_va``
                                                (pages that only loads on a mispredicted path
                                                touch) reaches its refill after a mispredict
                                                redirect or commit flush that came while it ran.
``race_sfence_ad``      ``sfence_ad``           ``SFENCE.VMA`` performed (``sfence_req_t.valid``)
                                                while a walker is in its A/D compare-and-set
                                                (``Cas``/``CasWait``) or the walker port holds the
                                                PTE line for it.
``race_mis_fault``      ``mis_fwd_fault``       a load crossing a page that overlapped, at its first
                                                pass, at least two older stores still in the store
                                                queue, and whose second-part translation then ended
                                                in a load page fault.
``race_irq_device``     ``irq_dev``             an enabled interrupt becomes pending
                                                (``irq_valid``) while a device load's read is
                                                outstanding; the test also fails when a commit
                                                flush drops a device load whose read was sent.
======================  ======================  ===================================================

Spike comparison: ``race_snoop_refill``, ``race_walk_squash`` (Spike never executes the
squashed loads) and ``race_mis_fault`` (``isa=rv64gc_zicclsm``) against the reference trace and
the co-simulation; ``race_sfence_ad`` (``isa=rv64gc_svadu``) and ``race_irq_device``
(interrupts) with the co-simulation only (``+offline=0``); ``race_flush_ecc`` has none
(the fault-injection CSR is not in Spike): the program checks every value and that its
injections fired, and the memory scoreboard checks every load.

How each program makes its race likely: ``race_snoop_refill`` reads eight lines that the snoop
model invalidates at random (``+snoop_pct=15``), in pairs of an older load waiting for a divide
and a younger load of the same line; ``race_flush_ecc`` arms a double-bit injection before
each load miss and runs 24 branches on random bytes behind the load; ``race_walk_squash`` puts
two loads after a call whose return the return stack mispredicts, with the callee's return
address waiting for 0 to 15 multiplies; ``race_sfence_ad`` clears the A bits of four pages,
then fences behind stores that drain and 0 to 7 square roots, while loads whose address waits
for 0 to 15 multiplies walk and set A; ``race_mis_fault`` stores two values into the last bytes
of a page and loads across into an unmapped page or a user page (from S mode);
``race_irq_device`` loops over device loads and stores in the HTIF page while the interrupt
model raises the machine lines at random.

Run here (``python3 dv/scripts/run_tests.py -j 2 --top-only`` on the ``race_*`` lines, Verilator
5.052, random AXI timing from the runner's fixed per-test seeds, both configurations); the
counter values of each log's ``race counters:`` line:

=========================  ==============================  ======================================
Test                       Application                     Management
=========================  ==============================  ======================================
``race_snoop_refill``      pass, ``snoop_refill`` 70       pass, 65
``race_flush_ecc``         pass, ``flush_ecc`` 24          pass, 4
``race_walk_squash``       pass, ``walk_squash`` 314       pass, 235
``race_sfence_ad``         pass, ``sfence_ad`` 13          not run (``cfg=application``): 0 in
                                                           160 rounds, ``doc/known_issues.rst``
``race_mis_fault``         pass, ``mis_fwd_fault`` 57      pass, 96
``race_irq_device``        pass, ``irq_dev`` 393           pass, 410
``race_irq_device_mei``    pass, ``irq_dev`` 205           pass, 207
=========================  ==============================  ======================================

``race_irq_device`` found that ``mip`` read the machine software line as SEIP and the
supervisor external line as MSIP, so an enabled machine software interrupt was never taken;
``elm_csr`` reads each line at its named position now, and the test passes in both
configurations (the ``irq_dev`` figures of its two rows are from that run). The same program
with the machine external line only, ``race_irq_device_mei``, stays as a second seed of the
race.

Planted changes (scratch copies of the RTL, Management configuration), old text, new text and
what caught them:

- ``rtl/frontend/elm_fe_predict.sv``: returns predicted by the return stack
  (``CfReturn, CfCallRet: dir = ras_i.top_valid;`` became ``dir = 1'b0;``). Every retired
  instruction still matched Spike; ``race_walk_squash`` failed with "tb: race walk_squash never
  occurred (counter 0)" (no load ran on the mispredicted return path).
- ``rtl/dcache/elm_dcache_dc1.sv``: no load hit through a refilling MSHR (``&& 1'b0`` added to
  the chunk-hit condition). Spike and the snoop model matched; ``race_snoop_refill`` failed
  with "tb: race snoop_refill never occurred (counter 0)".
- ``rtl/dcache/elm_dcache_snoop.sv``: a snoop no longer waits for a refill of its line
  (``&& !refilling`` removed from ``go``). ``race_snoop_refill`` failed on the snoop model's
  check ("hit on a line invalidated and not read on the bus since").
- ``rtl/commit/elm_commit.sv``: a head load may be interrupted with its device read sent
  (``&& !dev_busy_q`` removed from ``ld_head_quiet``). ``race_irq_device`` failed on the
  assertion ``a_irq_load_quiet`` before the end-of-test check of flushed device reads ran.

Snoop cases
-----------

Use case 4 of the specification (random snoops on lines being refilled, evicted, reserved or
pending in the store queue; a memory scoreboard checking every load, SC outcome and the final
image) has one directed test per case besides ``snoop_random`` and ``race_snoop_refill`` (the
refill case): ``dv/tests/cases/snoop_*.c``, lines ``snoop_*`` of ``dv/tests/top.list``, both
configurations, random AXI timing. ``elm_tb_perf`` counts each case from core signals by
hierarchical reference and prints ``snoop cases:`` in every log; ``+snoop_case=NAME`` fails a
test whose case never occurred ("tb: snoop case NAME never occurred (counter 0)"). The snoop
model sends Clean and CleanInvalidate only to lines a program may write, Invalidate (which
discards dirty data) only to its code or read-only data; ``+snoop_page_lines=N`` restricts the
random lines to the first N lines of each 4 KiB page of the range.

====================  =================  ===================================================
Test                  Counter            The event counted
====================  =================  ===================================================
``snoop_evict``       ``wbb``            a snoop's ordering point (the line-state update of
                                         ``elm_dcache_snoop``) while its line is in the
                                         write-back buffer: an evicted dirty line waiting for
                                         its readout, its AW and W, or its B
``snoop_sq``          ``sq_pend``        a snoop's ordering point while the store queue holds
                                         a committed store of its line that is not yet
                                         written to the cache
``snoop_lrsc``        ``lr_resv``        an invalidating snoop's ordering point
                                         (``snoop_inv``) on the line of an LR that has
                                         retired while its SC has not
``snoop_load_order``  ``load_order``     a head refetch (commit's ``EvRefetch``) of a load
                                         that the LQ's search on a line invalidation marked
                                         (``snoop_mark``): the flush that orders the older
                                         load after a younger one that read the line
====================  =================  ===================================================

How each program makes its case likely: ``snoop_evict`` writes 12 lines in each of four sets
(stride 4 KiB, more lines than ways in both configurations), so that nearly every store evicts
a dirty line, and reads back what the previous round wrote; the snoop model cleans those four
sets (``+snoop_page_lines=4``). ``snoop_sq`` stores in bursts of eight into four lines that
the snoop model cleans and invalidates at a high rate, so that a store's drain waits for the
refill of its line while the stores behind it retire; it reads the values back (forwarded or
from the cache). ``snoop_lrsc`` increments four counters with LR.D/SC.D loops whose LR and SC
are apart by three dependent divides and a load of another doubleword of the reserved line
whose address depends on the divides (so it comes late in the window and refills the line when
a snoop took it); a failed SC retries. ``snoop_load_order`` pairs
an older load whose address waits for two divides with a younger load of the same line that
issues at once, on two read-only lines that the snoop model invalidates at a high rate.

Checks: the co-simulation and the reference trace compare every retired instruction with Spike
(``snoop_lrsc``: the co-simulation only, below); the memory scoreboard checks every load value
and, after the clean sweep at the end, the AXI memory against Spike's image; the snoop model
checks every response (hit, dirty only after the B of the write-back, never before a
write-back of the line open at the request, no hit on a line invalidated and not read since)
and every byte the AXI master writes (a value the byte has held).

SC outcomes. A snoop that invalidates a reserved line makes the SC fail on the core but not in
Spike, which has no snoops: the reference trace of a separate Spike run would diverge at the
first such SC, so ``snoop_lrsc`` runs with ``+offline=0``. The co-simulation steps Spike with
the core and, for an SC that failed on the core, drops Spike's reservation first, so both run
the retry loop the same way and every other instruction is still compared; it does not judge
the outcome. The snoop model does (``elm_tb_snoop``, from the retire trace, on with the
snoops): an SC that succeeds without an LR of the same address since the last SC, or after an
invalidating snoop of its line that was accepted after the LR retired and answered before the
instruction ahead of the SC retired, fails the test ("SC ... succeeded after an invalidating
snoop of its line"). The window is conservative: the snoop's ordering point lies between its
acceptance and its response, the LR performs before it retires and the SC performs at the ROB
head, after the instruction ahead of it retired. With ``+sc_fail_cause=1`` (``snoop_lrsc``,
whose program has nothing else that can clear the reservation: no other access to the
reserved sets, no trap, no eviction) an SC that fails must have an invalidating snoop of its
line that may have reached its ordering point after the LR (accepted before the SC retired,
answered at most 16 cycles before the LR retired or later). A failed SC makes no memory
access, so its trace entry has no address: the check takes the LR's. The final counters are
then the same on both sides, and the memory scoreboard checks the LR values and the final
image.

Run here (``python3 dv/scripts/run_tests.py -j 2 --top-only --cfg management --filter snoop``,
Verilator 5.052, random AXI timing from the runner's fixed per-test seeds); the counters of each
log's ``snoop cases:`` line and the snoop model's ``snoop SC check:`` lines:

========================  =========================================================================
Test                      Management
========================  =========================================================================
``snoop_evict``           pass, ``wbb`` 56 of 4035 ordering points (``sq_pend`` 50), 35533
                          instructions
``snoop_sq``              pass, ``sq_pend`` 1194 of 2374 ordering points, 49390 instructions
``snoop_lrsc``            pass, ``lr_resv`` 77; 316 LR, 240 SC succeeded, 76 failed (72 of them
                          with an invalidating snoop of the line after the LR)
``snoop_lrsc_cause``      known failure: an SC failed with no invalidating snoop of its line
                          after its LR (``doc/known_issues.rst``)
``snoop_load_order``      pass, ``load_order`` 426 refetches (1233 cycles with load marks)
``race_snoop_refill``     pass (``snoop_refill`` 14; ``load_order`` 75)
``snoop_random``          pass
========================  =========================================================================

The same tests in the Application configuration (``--cfg application``, same runner and
seeds):

========================  =========================================================================
Test                      Application
========================  =========================================================================
``snoop_evict``           pass, ``wbb`` 31 of 3625 ordering points (``sq_pend`` 1087)
``snoop_sq``              pass, ``sq_pend`` 1047 of 1660 ordering points
``snoop_lrsc``            pass, ``lr_resv`` 58; 299 LR, 240 SC succeeded, 59 failed (58 of them
                          with an invalidating snoop of the line after the LR)
``snoop_lrsc_cause``      known failure, as in Management
``snoop_load_order``      pass, ``load_order`` 398 refetches (2144 cycles with load marks)
``race_snoop_refill``     pass (``snoop_refill`` 83; ``load_order`` 154)
``snoop_random``          pass
========================  =========================================================================

``snoop_lrsc_cause`` found that ``elm_dcache_dc2`` clears the reservation for every SC that
reached DC2 without a DC1 port conflict (``sc_clear_o``), also for one answered ``DcConflict``
for another reason, such as an open Clean snoop of its line, so its replay fails; the D-cache
document clears it only for an SC answered ``DcHit`` or ``DcMiss``. With ``sc_clear_o`` also
requiring one of those two answers, in a scratch copy of the RTL, the test passed.

Planted changes (scratch copies of the RTL in the build folder, each enabled by a plusarg of
the copy, Management configuration), old text, new text and what caught them:

- ``rtl/dcache/elm_dcache_snoop.sv``: a snoop that finds its line in the write-back buffer
  answers at once (``state_d = wbb_done_i[wbb_idx] ? SnpRsp : SnpWbb;`` became ``state_d =
  SnpRsp;``). ``snoop_evict`` failed on the snoop model's check ("SnoopClean of line ...:
  answered dirty before the write-back's B response").
- ``rtl/dcache/elm_dcache_dc2.sv``: an SC succeeds on a hit of the reserved address whether the
  reservation is still valid or not (``res_valid_i &&`` became ``(res_valid_i || 1'b1) &&``
  in ``sc_fail``). ``snoop_lrsc`` failed on the snoop model's SC check ("SC at pc ...366 to
  ...80110000 succeeded after an invalidating snoop of its line (accepted in cycle 453,
  answered in 460) that followed its LR (cycle 356)"). With the program's first version, whose
  load of the reserved line did not wait for the divides (its refill came early in the
  window, before the snoops that cleared the reservation), it survived; the program was
  changed.
- ``rtl/dcache/elm_dcache_dc2.sv``: a write whose DC1 tag hit was invalidated since is
  performed (``stale_wr`` forced to 0) together with no snoop freeze (``frozen`` forced to 0):
  ``snoop_sq`` failed on the co-simulation (a load of ``0x8012_0020`` returned a value that a
  later store had replaced in Spike's memory). Each of the two alone survived (below).
- ``rtl/lsu/elm_lsu_lq.sv`` (mutant 3 of ``dv/mutants/mutants.tsv``): the load-load search
  marks nothing (``&& younger_read;`` became ``&& 1'b0;``). Spike and the snoop model still
  matched; ``snoop_load_order`` failed with "tb: snoop case load_order never occurred
  (counter 0)".
- Survived: ``rtl/dcache/elm_dcache.sv``, the reservation kept when its way turns invalid
  (``|| 1'b1`` added to the valid-bit term of ``res_valid_d``) survived ``snoop_lrsc`` (both
  program versions): the refill of the reserved line after the invalidation allocates into the
  reserved way, which clears the reservation as well, so the SCs still failed. No snoop freeze
  alone (``frozen`` forced to 0) survived ``snoop_sq``, and so did the stale-write check alone
  (``stale_wr`` forced to 0): a drain whose DC1 hit a snoop then invalidated is refused by
  either, so each covers the other for snoops.

LSU ordering and device cases
-----------------------------

Directed tests of the LSU's ordering and device-access rules (lines ``dev_squash`` to
``rand_fence_b`` of ``dv/tests/top.list``; ``dv/tests/cases``). ``elm_tb_lsu_check``
(``dv/tb/elm_tb_lsu_check.sv``) counts each case from core signals by hierarchical reference
and prints ``lsu cases:`` in every log; ``+lsu_case=NAME`` fails a test whose case never
occurred ("tb: lsu case NAME never occurred (counter 0)"). It also counts every AXI read of
device space (an address outside main memory) and prints ``device-space reads:``; a read that
is not a single beat with AxCACHE 0 from the device port fails the test (every top-level test
of the core testbench), with ``+dev_read_count`` so does a count of such reads other than the
number of retired device loads (machine mode without translation), and with ``+dev_count_reg`` a
retired load of the AXI model's read-sensitive register that does not return its own read
count. ``+fence_probe=LO:HI`` fails a demand read of a line in the range (lines only loads
behind a FENCE read) while the store queue holds a committed store.

========================  ====================  ================================================
Test                      Counter               The event counted
========================  ====================  ================================================
``dev_squash``            ``dev_dc1_branch``,   a first-pass device load in DC1 killed by a
                          ``dev_dc1_flush``,    branch (a flush); a first-pass load that DC1
                          ``fault_dc1_kill``    found faulting or missing the micro-TLB, killed
``snoop_load_same``       ``inv_load_dc1``      a line invalidation (``snoop_inv``) with a load
                                                of that line in DC1
``dev_read_once``         ``dev_issue_marked``  a load marked on an invalidation while it waited
                                                for its first pass (``LqIssue``), which that
                                                pass then found to be a device access
``first_lr``,             ``stale_amo``         an LR or AMO in DC2 of one pipe while another
``first_amoor``,                                pipe's invalid DC2 stage holds a ``PipeAmo``
``first_amoadd``                                payload
``fence_sq_full``         ``fence_full_sq``     the head fence checked with the SQ full and the
                                                fence's SQ index equal to the SQ head
``amo_store_drain``       ``amo_store_wait``    cycles in which the head sequencer's AMO is
                                                drained (quiet, empty pipes) but for an older
                                                committed store not yet written
========================  ====================  ================================================

How each program makes its case likely: ``dev_squash`` runs unrolled blocks (each branch new to
the predictor, so predicted not taken) of a load of a new line, an always-taken branch on its
value and a device load on the fall-through path whose address comes through 0 to 3 adds
(also only on that path, and a load of a locked PMP region in its place), then an ECALL or a
faulting load at the head with a device load behind it whose address waits 0 to 7 adds
(``+forbid_read`` on the PMP region). ``snoop_load_same`` pairs an older load of the shared
word whose address waits for a miss with a younger load of the same word that hits, while the
second agent (``+agent=1``) writes the word with a value counting up (an Invalidate each time)
and the snoop model cleans and invalidates the line (``+snoop_clean``); the program fails
when the younger load returns an older value. ``dev_read_once`` loads a pointer to the
read-sensitive register from lines the snoop model invalidates, then the device load, then a
younger load crossing a doubleword, with Invalidate and CleanInvalidate of unrelated lines.
``first_*`` (``sw=bare``, Application only: the Management configuration has one address
pipe) make an LR.D, AMOOR.W.AQ or AMOADD.D the program's first memory access, to a line not
held, with ``+powerup_runs=99``: the testbench resets the core after each exit and runs the
program again, 100 starts in all, the LSU's pipe-stage payload registers (not reset) written
with random values while reset is asserted (``tb_elm_core``, "Repeated power-up"); a start
that hangs ends on the retire watchdog. ``fence_sq_full`` runs rounds of 20 to 28 SD to new
lines, FENCE and a load of a probe line (one per page) with every read and write answered 100
cycles after its address (``+axi_latency=100``), so the drains miss and the SQ stays full.
``rand_fence_a`` and ``rand_fence_b`` are random streams of ``dv/gen/elm_gen.py`` with the
feature ``fence`` (a FENCE every 10 to 20 draws, ECALL and CSR writes between); their check is
the Spike comparison and the design's assertions, ``a_fence_ok_holds`` among them. ``amo_store_drain``
(``dv/tests/top.list`` after ``amo_acquire_order``) stores to a line not yet held and then
performs an AMO on another line and one on the stored line, 48 times; the stores' refills keep
the SQ from draining while the AMOs wait at the head.

Run here on the revision before the LSU's mends (Verilator 5.052, this testbench, the
runner's fixed per-test seeds and arguments, Management configuration): the first failure
reason (the runner's ``reason:`` line) and the counters of the ``lsu cases:`` line.

========================  ==========================================================================
Test                      Management
========================  ==========================================================================
``dev_squash``            fail, "tb: 4 AXI reads of device space not a single non-cacheable device
                          beat" (each an AR of 0x4000_0f40, len 3, WRAP, AxCACHE 0xF, not from the
                          device port); also 517 device reads for 513 retired device loads and one
                          read of the PMP region; ``dev_dc1_branch`` 2, ``dev_dc1_flush`` 6,
                          ``fault_dc1_kill`` 7
``snoop_load_same``       fail, "tb: program exit code 2" (a younger load returned an older value);
                          ``inv_load_dc1`` 8
``dev_read_once``         fail, "tb: program exit code 2" (a device load returned two reads above
                          the one before; one of 21 retired loads of the register did not
                          return its read count)
``fence_sq_full``         fail, "tb: 48 reads behind a fence with committed stores still queued"
                          (every probe read, 8 committed stores queued at each);
                          ``fence_full_sq`` 35
``rand_fence_a``          fail, "%Error: elm_lsu.sv:1508: Assertion failed in
                          tb_elm_core.u_dut.u_lsu.a_fence_ok_holds" (seed 12023; of 25 seeds of
                          the feature, with an earlier build of this testbench, this one fired
                          it, the others ran to their end without it)
========================  ==========================================================================

The same five tests with the LSU's mends merged (Management): all pass; ``dev_squash``
(``dev_dc1_branch`` 5, ``dev_dc1_flush`` 1, ``fault_dc1_kill`` 10; every device read a single
non-cacheable beat, as many as retired device loads), ``snoop_load_same`` (``inv_load_dc1``
167), ``dev_read_once`` (``dev_issue_marked`` 29; 400 loads of the register, each its read
count), ``fence_sq_full`` (``fence_full_sq`` 4582; 48 probe reads, none with a committed store
queued), ``rand_fence_a``. ``dev_read_once``'s first version, with the crossing load as the
only younger load, failed there on its counter (0): with the mend a load in DC2 counts as
having read the line only with a hit, so its device loads were never marked; the younger load
of another invalidated pointer line was added.

Application configuration, on the revision before the mends (same testbench and runner
arguments): ``first_lr``, ``first_amoor`` and ``first_amoadd`` fail, "tb: no instruction retired
for 20000 cycles", at start 23, 19 and 13 of 100, each at the first start with ``stale_amo``
counted (1). ``dev_squash`` fails, "tb: 1 AXI reads of device space not a single non-cacheable
device beat" (``dev_dc1_branch`` 12, ``dev_dc1_flush`` 24, ``fault_dc1_kill`` 11);
``snoop_load_same`` and ``dev_read_once`` fail, "tb: program exit code 2" (``inv_load_dc1`` 13;
``dev_issue_marked`` 1); ``fence_sq_full`` fails, "tb: 14 reads behind a fence with committed
stores still queued", with ``fence_full_sq`` 0: in this configuration the early reads come
without the counted state, so after the mend the test would fail on its counter (not analysed);
``rand_fence_a`` passes (the assertion did not fire in this configuration). Not run: the
Application tests with the mends merged (that build did not finish here). The random streams of
the feature ``fence`` with the generator's ``fault`` traps (loads of 0x3000_0000 and
0x1_0000_0000 on mispredicted paths) made cacheable reads of device space in 8 of 25 runs. With
the kill mended, none of the 267 core-testbench logs of a ``make test`` run on a fresh clone
(revision eb2801d, both configurations) counted such a read, and the check fails every
top-level test in which one occurs (it was a plusarg of ``dev_squash`` and ``dev_read_once``
only before).

The check was shown to fail on a deliberate test bug, planted in a scratch copy of the tree
(never in the product): ``rtl/lsu/elm_lsu.sv`` with DC1's kill of a device lookup gated by the
operation's own DC1 kill, so that a first-pass device load squashed in DC1 by a flush or a
branch reaches DC2 unkilled and its miss allocates a refill, and with the assertion
``a_dc1_kill``, which checks the same kill from the design's side, taken out so that the
testbench check is seen on its own (the copy was not run with the assertion in). Management
configuration, the runner's seeds; the unchanged tree passes each test (``dev_read_once``,
``dev_squash``, ``irq_dev_load``, ``litmus_mp_fence``, ``litmus_mp_amo``, ``smode_delegation``,
all with 0 such reads). The planted change, in ``dc1_kill_next``: ``(s1x[p].exc_valid ||
s1x[p].dev)`` became ``(s1x[p].exc_valid || (s1x[p].dev && !(flush_i ||
br_killed(s1_q[p].mask, br_update_i))))``.

========================  ===================================================================
Test                      First failure reason on the planted copy
========================  ===================================================================
``irq_dev_load``          "tb: 1 AXI reads of device space not a single non-cacheable device
                          beat" (an AR of 0x4000_0800, len 3, WRAP, AxCACHE 0xF, not from the
                          device port; ``dev_dc1_flush`` 66)
``litmus_mp_fence``       the same, 3 reads (``dev_dc1_branch`` 15)
``litmus_mp_amo``         the same, 4 reads (``dev_dc1_branch`` 5)
``smode_delegation``      the same, 3 reads
``dev_squash``            the same, 5 reads; also 518 device reads for 513 retired device loads
========================  ===================================================================

Litmus tests
------------

Use case 4, "Stay coherent": the core against a second coherent agent of the L2 model
(``+agent=1``, ``dv/agents/elm_tb_l2_agent.svh``, run by ``elm_tb_snoop``). The agent runs the
program's script ``elm_agent_script`` (``dv/tests/cases/elm_agent.h``: write, write a pair in
one line, write a new version of a random line, read and log, poll, loop, random delay, write
the log into the program's memory). A write takes the line from the core with a
CleanInvalidate (Invalidate or CleanInvalidate at random for lines the core never writes) and
writes the AXI model's memory in the cycle the response is taken: the core issues no refill of
the line while the snoop is open (``doc/integration.rst``), so a copy the core keeps after that
is stale. A read cleans the line with a Clean and reads the memory in the response cycle. The
agent sets ``elm_agent_present`` when it loads the script; the programs end at once on Spike
(marchid 5), which has no agent, and fail with code 9 on the core without it.

The programs (``dv/tests/cases/litmus_*.c`` with ``litmus_mp.h``, ``litmus_sb.h``,
``litmus_lb.h``; lines ``litmus_*`` of ``dv/tests/top.list``, both configurations,
``compare=off`` because Spike cannot know the agent's writes) count every outcome, print the
counts, exit with code 3 on an outcome RVWMO forbids and with code 4 when fewer than
``LITMUS_MIN_WINDOW`` (5) iterations fell in the racy window:

- MP, the agent writes data then flag (two lines; then both in one line by one snoop), the core
  reads the flag, then the data: ``ld; fence r,r; ld`` / ``amoor.d.aq`` of the flag (which
  writes back what it read) / ``lr.d.aq`` of the flag. Forbidden: data < flag; racy window:
  data > flag.
- MP, the core writes data then flag, the agent reads the flag, then the data: ``sd; fence
  w,w; sd`` / ``amoswap.d.rl`` of the flag / ``lr.d`` and ``sc.d.rl`` of the flag. Forbidden:
  data < flag; racy window: data > flag.
- SB, each writes its word, then reads the other's: ``sd x; fence rw,rw; ld y`` /
  ``amoswap.d.aqrl`` of x / ``lr.d`` and ``sc.d.aqrl`` of x, then ``ld y``. Forbidden: both
  reads old; racy window: both new.
- LB, each reads the other's word, then writes its own: ``ld x; fence r,w; sd y`` /
  ``amoor.d.aq`` of x and ``amoswap.d.rl`` of y / ``lr.d.aq`` of x and ``lr.d``, ``sc.d.rl``
  of y. Forbidden: both reads new; racy window: both old.

SB and LB iterations are started by the core (it writes ``start`` = k, which the agent polls)
and end when the core sees the agent's write of the iteration; the agent logs its reads and
writes the log into ``agent_log`` at the end. The memory scoreboard checks every load of an
agent-written word against the values the word held in the load's window (the memory
scoreboard's row above) and, after the clean sweep at the exit, the AXI memory against its
shadow; the snoop model checks every response, every SC outcome and every written-back byte
(the agent's values included).

``race_snoop_refill_agent`` runs ``race_snoop_refill`` with the agent, which writes a new
version of a random one of the eight lines every 10 to 100 cycles (upper half of each word; the
lower half keeps the word's tag): a younger load that returns an older version than the older
load of its pair fails the test (code 2: the older load was performed after the invalidation,
so the younger one had to be refetched), and ``+snoop_case=load_order`` requires refetches of
marked loads.

The memory scoreboard applies its window check to a load only when it knows the agent is on
(``agent_on``). The testbench used to copy that flag from ``elm_tb_snoop`` in its initial block,
which ran before ``elm_tb_snoop``'s own initial block read ``+agent``: the flag stayed 0, every
load of an agent-written word was compared with the newest value, and all nine litmus tests
failed on the first load that returned the previous version within its window ("returned ...31,
memory holds ...32"; those runs printed no count of agent-word loads). The flag is now set each
cycle by the agent hand-over (``agent_glue`` in ``dv/tb/tb_elm_core.sv``), before the trace is
checked. ``litmus_sb.h`` had the agent read x a few cycles after its write of y, before the
core's fenced write of x could land: both threads saw the other's write once in 200 iterations
(``litmus_sb_fence``, Management, code 4). The agent now waits 0 to 80 cycles between the two.

Run here (``BUILD_DIR=build/litmus python3 dv/scripts/run_tests.py -j 4 --top-only --filter
litmus``, then ``--filter race_snoop_refill``): the nine litmus tests and
``race_snoop_refill_agent`` pass in both configurations, one seed each; no forbidden outcome;
the racy-window counts run from 10 to 26 (SB, LB) and from 0 (``litmus_mp_amo``'s one-line
phase) to 150 per MP phase. The outcome counts of each test are listed in
``doc/known_issues.rst`` (Verification). The agent starts the MP one-line phase once the core
sets ``ready2`` (before, it had finished that phase while the core still read the first one,
which then ran one iteration).

Planted bugs run (deliberate test bugs, each edited into a scratch copy of the tree, never into
the product; Management configuration):

- ``dv/agents/elm_tb_l2_agent.svh``: the agent's writes (``AgWrite``, ``AgWritePair``) take
  the line with a Clean instead of a CleanInvalidate (``req_op = 2`` became ``req_op = 1``), so
  the core keeps a stale copy. Caught by ``litmus_mp_fence`` (memory scoreboard, final program:
  "load at pc ...376 from ...bc0 returned ...00, a value the bytes did not hold in cycles
  752-821 (now ...04)"; the program before the ``ready2`` poll failed the same way). ``race_snoop_refill_agent`` passed with it: its agent writes with ``AgWriteLine``
  (an Invalidate or a CleanInvalidate), which the planted bug does not touch.
- ``rtl/lsu/elm_lsu_lq.sv``: the load-load search marks nothing (``viol_d = viol_d |
  snoop_mark;`` became ``viol_d = viol_d;``). Caught by ``race_snoop_refill_agent`` (program
  exit code 2, the version check: a younger load returned an older version than the older load
  of its pair; and "snoop case load_order never occurred"). It survived ``litmus_mp_fence``,
  ``litmus_mp_amo`` and ``litmus_mp_lrsc`` (both program versions); the likely reason (not measured) is that their
  ``fence r,r``, ``amoor.d.aq`` and ``lr.d.aq`` keep the data load from being performed before
  the flag load, so the litmus tests do not depend on the LQ's load-load search.
- Not run: the ``fence_ok`` planted bug of ``rtl/lsu/elm_lsu.sv`` (FENCE completes at once).

D-cache unit tests of the line rules (``dv/unit/dcache``, ``tests.list``), written from the
D-cache document's sections "Writes into a poisoned line" and "Line holds":

- ``dc_app_poison_write``, ``dc_mgmt_poison_write`` (``+test=poison_write +poison_rule=1``):
  four lines of a range whose refills answer SLVERR with zero data while write-backs are taken
  (memory that a refill could not read, as after the bus interface's time-out answer). A store
  that write-allocates each line, a load (poisoned), a store that hits it, evictions of the
  sets, an LR and SC, a clean sweep. Checks: no write-back of such a line; every byte of it
  keeps memory's value in the AXI image (the bytes no store wrote, which the core never had,
  and with the rule also the stores' own bytes, which are not performed); one
  ``bus_err_irq_o`` pulse per store; the SC fails; the scoreboard's load checks (poisoned).
  The bench's model follows the rule in every D-cache test (a drain answered ``DcHit`` with
  ``poisoned`` is not performed and expects one pulse; an SC on a line whose refills fail is
  expected to fail): ``+poison_rule`` defaults to 1, and ``+poison_rule=0`` turns the rule off
  in the model for a planted-bug run only.
- ``dc_app_amo_snoop``, ``dc_mgmt_amo_snoop`` (``+test=amo_snoop``): the bench raises
  ``amo_window_i`` with no snoop open (so the grant, ``amo_window_gnt_o``, is given at once; the
  bench does not read it), sends the AMO's read pass and its write pass, and lowers the window after
  the write. A Clean or CleanInvalidate of the line accepted two cycles into the window, or in its
  first cycle, must not be answered or invalidate the line before the window falls; the write pass
  must be performed within 2000 cycles; the response, within 400 cycles after the window, is dirty,
  and the snoop model finds the AMO's value in the memory image. Lines dirty, clean and absent (the
  read pass refills it). The write-back error cases of the other directed tests use a range whose
  refills succeed and whose write-backs fail, so that they hold with and without the rule.

Run when these tests were added (``run_tests.py --unit-only --filter dc_``): on the RTL of that
time these four tests and the 17 other D-cache tests above passed (21 of 21; the 14 failures of
that run were the defect tests below, whose defects have since been mended).

D-cache unit tests of the defects, since mended (``dv/unit/dcache``, ``tests.list``, one test per
file ``dc_test_<test>.svh``, whose header gives the case and the checks), written from the D-cache
and integration documents and the defect descriptions in ``doc/known_issues.rst``. The bench places
the walker port (``elm_dcache_ptw``) between the LSU model and the cache as ``elm_core`` does; its
walker-port agent (``dc_tb_ptw``, a class of its own) queues PTE reads and A/D compare-and-set
requests and checks every answer against the reference model: one answer per request within 20,000
cycles, a read returns the drained image, ``cas_ok`` exactly when the doubleword equals the compare
value at the answer (then the write is performed in the reference images), otherwise ``rdata`` is
the doubleword's value. Tests drive exact lookups per pipe and cycle ("raw" lookups, the LSU model
idle) where a case needs one cycle, and flip stored bits through hierarchy where no stimulus makes
the fault (a tag bit in one pipe's copy: the injection hook writes every copy). A hierarchical read
of the design only times the stimulus or counts the case (named in each header); the expected values
come from the reference model.

- ``dc_app_ad_drain`` (Application): 24 walker compare-and-set writes of one PTE (last pipe)
  beside raw store drains on pipe 0 in every cycle; a drain answered ``DcHit`` is performed in
  the model, every drained word and the PTE are read back, memory after a clean sweep equals
  the model. Case: a walker write hit and a pipe-0 drain in one DC2 cycle.
- ``dc_app_clean_abort_snoop``, ``dc_mgmt_clean_abort_snoop``: a clean sweep ended before
  ``clean_done_o`` (B responses 1,200 cycles late); a Clean snoop of a line whose write-back
  from the sweep waits for its B must answer after that B with ``hit`` = ``dirty`` = 1, and the
  snoop model finds no clean answer for a line it holds dirty until the B.
- ``dc_app_wbb_order``, ``dc_mgmt_wbb_order``: two write-backs of one line in the buffer (an
  ended sweep's, held behind another line's write-back at a blocked AW, and an eviction's after
  a new store, in the lower entry): each write-back is checked against the line's versions
  oldest first, no AW of the line while its previous write-back waits for B (AXI4 orders
  nothing between IDs), memory ends with the newer version.
- ``dc_app_tag_drop_drain`` (Application): the tag of a clean line's way flipped in pipe 0's
  copy only; a load of the set on pipe 0 and a store drain into the line on pipe 1 in one AG
  cycle (6 trials), and the drain one cycle earlier so that its DC3 write falls in the cycle
  of the drop (6 trials): the store reads back, unless its loss is reported as an
  uncorrectable event (DC3 case only).
- ``dc_app_snoop_tag_wait``, ``dc_mgmt_snoop_tag_wait``: a Clean snoop of a dirty line with
  every write-back entry waiting for a late B, another (clean) way of the set with a tag
  parity error: exactly one tag event, correctable, and the answer hit and dirty.
- ``dc_app_snoop_evict_bound``, ``dc_mgmt_snoop_evict_bound``: three Clean snoops of dirty
  lines under raw misses with dirty victims on pipe 0 in every cycle: each answered within the
  bound of the test's header (``snoop_bound()``: 9 + the entry wait + 35 + 3 + 3 x 5 + 35 =
  101 cycles with the entry wait ``SnpWbbPrio`` = 4 of ``doc/integration.rst``, "Snoop
  channel"; ``+snp_wbb_wait=N`` sets another).
- ``dc_app_ad_evict``, ``dc_mgmt_ad_evict``: the PTE line evicted by a miss of its set between
  the compare-and-set's read and write, and the PTE changed in memory by another agent while
  the line is out of the cache: the walker-port agent fails a ``cas_ok`` = 1 answer, and the PTE
  read back and the final memory must hold the other agent's value.
- ``dc_app_poison_flip``, ``dc_mgmt_poison_flip``: for each of the 72 stored bit positions, a
  dirty word given a double-bit error and kept poisoned by a partial store, then one more flip
  at that position: two loads must still take ``ecc_err`` with uncorrectable events only (no
  corrected event, no scrub of the word as good data). The test does not check which code
  marks a poisoned word.

Run here (``BUILD_DIR=build/dc-tests python3 dv/scripts/run_tests.py -j 2 --unit-only
--filter dc_``, 35 tests): on the D-cache RTL that has these defects (the revision whose
``doc/known_issues.rst`` lists them as open) the 21 tests above pass and the 14 defect tests
fail, each for its defect (first failure line; none is in ``dv/tests/known_fail.list``):

=============================  ==============================================================
Test                           First failure on the RTL with the defects
=============================  ==============================================================
``dc_app_ad_drain``            ``elm_dcache_dc2`` assertion ``a_one_write``: "two writes hit
                               in DC2 in one cycle"
``dc_*_clean_abort_snoop``     "snoop SnoopClean of line ...8307e080: clean response, the
                               line holds dirty data"
``dc_*_wbb_order``             "write-back 1 of line ...8307f1c0 word 2: 0002000000000003,
                               version 1 of the line is 5d854fc0d66028ff (write-backs of one
                               line out of order)"
``dc_app_tag_drop_drain``      "load data 640bae461ab998cf, drained image d7a0000000000000"
                               (the store into the dropped way lost)
``dc_*_snoop_tag_wait``        "one tag parity error gave 389 err_o events while the snoop
                               waited 1205 cycles for a write-back entry" (Management: 441,
                               1255)
``dc_*_snoop_evict_bound``     "snoop latency 122 cycles under steady dirty evictions, bound
                               101" (Management: 497)
``dc_*_ad_evict``              "walker port: compare-and-set of ...830b0610 answered cas_ok 1:
                               the doubleword holds 3d87ffa83cf2cd1e, compare value
                               3d87ffa8375fcd1e (a write over a PTE that changed after the
                               read)"
``dc_*_poison_flip``           "double-bit error not flagged by ecc_err" on the load after one
                               more flip at bit 0 of the poisoned word
=============================  ==============================================================

Run on copies outside the repository, with the same bench (the runner command above, the
copy's own build folder):

- D-cache RTL with the rules that fix the defects (the one-write, tag-drop, write-back order,
  snoop ordering, snoop tag event, snoop write-back priority, compare-and-set restart and
  poison-code rules that ``doc/units/dcache.rst`` states for them), in two versions of those
  fixes: 35 of 35 pass on each; the largest snoop latency under dirty evictions is 64 cycles
  (Application) and 67 (Management), bound 101;
- the same, with a planted bug in the walker port's read answer (``rdata`` bit 0 inverted):
  ``dc_app_ad_drain`` and ``dc_app_ad_evict`` fail in the walker-port agent ("walker port: read
  of ... returned ...81, the cache holds ...80");
- the same, with the walker port's compare forced equal: ``dc_app_ad_evict`` fails (first on
  the port's own ``a_cas_write_after_read``, "compare-and-set write without a new equal read");
  ``dc_app_ad_drain`` passes (its compare values always equal the PTE);
- the RTL with the defects, with the snoop model's clean-answer check turned off:
  ``dc_app_clean_abort_snoop`` fails on its own check ("answered 6 cycles after acceptance,
  before the B of the line's write-back from the ended sweep"); the write port model's check of
  one line's write-backs in flight failed on that RTL in a variant of ``wbb_order`` without the
  second line held at AW ("AW of line ...8307f1c0 while its previous write-back waits for
  B");
- the RTL with the defects built without assertions (``--no-assert`` in the runner's Verilator
  line): ``dc_app_ad_drain`` fails in the bench instead of on ``a_one_write``, at the read-back
  of a lost drain ("load data d4a10000000000e4, drained image d4a100000000011c").

The directed test's check of a poisoned word's syndrome (``dc_*_directed``) now checks only
that the word reads as uncorrectable, which the specification requires; which code marks a
poisoned word is the design's choice.

Walker port: registered lookup select and the lock's refusals
-------------------------------------------------------------

``elm_dcache_ptw`` gives the last pipe's AG slot to a walker lookup by a select register and
finds LSU lookups of the locked PTE doubleword's page offset in DC1, killing them in DC2
(``doc/units/dcache.rst``, "Walker port"). New checks: the port's assertions
``a_locked_dw_refused``, ``a_lsu_answered`` and ``a_sel_ready``, and the unit tests
``dc_app_ad_lsu`` and ``dc_mgmt_ad_lsu`` (``dv/unit/dcache/dc_test_ad_lsu.svh``): 16 walker
compare-and-sets of one PTE doubleword, each beside a walker read of its line, while raw lookups
on every pipe in every cycle store to and load the PTE doubleword, store to the same page offset
in another page and load an unwritten doubleword of the PTE line; the expected values come from
the reference model and the walker-port agent, and the refusals, a performed PTE store and both
compare outcomes must occur.

Run (``run_tests.py --unit-only --filter dc_mgmt_ad_lsu``, a scratch copy of revision c8a9ff4):
``dc_mgmt_ad_lsu`` passes: 248 cycles of raw lookups, 16 reads, 16
compare-and-sets (8 written, 8 not equal), lookups of the PTE doubleword 50 answered ``DcHit``
(14 stores performed) and 74 ``DcConflict``, of the other page's doubleword 26 and 36.

Run on revision d319370 (``run_tests.py --unit-only --filter dc_``): 41 of 41 pass, the 39
earlier D-cache unit tests and both ``ad_lsu`` tests; ``dc_app_ad_lsu``: 190 cycles, 16 reads,
16 compare-and-sets (10 written, 6 not equal), lookups of the PTE doubleword 38 ``DcHit`` (6
stores performed) and 152 ``DcConflict``, of the other page's doubleword 21 and 74.

Top level on revision e707bb6, Management (``run_tests.py --top-only --cfg management``):
``--filter sv39`` 10 of 10 pass, ``--filter rand_vm`` 6 of 6 pass (among them
``rand_vm_svadu_a``, ``rand_vm_svadu_a_snoop_pt`` and ``rand_vm_svadu_b_snoop``).
Application, revision d319370: ``race_sfence_ad`` passes (``--filter race_sfence_ad``);
revision df08ec4, ``--filter rand_vm``: 5 pass, ``rand_vm_svadu_a_snoop_pt`` fails as its listed
known failure (a snoop of a page-table line not accepted within 2,000 cycles).
Application, revision d60a93f, ``--filter sv39``: 10 of 10 pass.

Planted bugs (deliberate test bugs, each in that scratch copy of the tree, never in the product;
each line of ``rtl/dcache/elm_dcache_ptw.sv`` took its planted form when a plusarg named it, one
build of the Management bench), each run with ``dc_mgmt_ad_lsu``:

==============================================================  ================================
Planted bug (old text -> new text)                              Caught by
==============================================================  ================================
DC2 kill of a lookup of the locked page offset removed:         ``a_locked_dw_refused``: "an LSU
``if (conf2_q[p]) dc_kill_o[p] = 1'b1;`` -> (nothing)           lookup of the locked doubleword
                                                                was not refused"
its ``DcConflict`` answer removed (the kill kept):              ``a_locked_dw_refused`` (the same
``if (conf2_q[p] || disp2_q[p])`` -> ``if (disp2_q[p])``        message)
a displaced lookup not answered ``DcConflict``:                 the bench: "raw load of
``if (conf2_q[p] || disp2_q[p])`` -> ``if (conf2_q[p])``        ...830e0308 (pipe 0) returned
                                                                40def7262a8c88d3, the cache
                                                                holds 3b63f54ea0b598be" (the
                                                                walker's answer taken as the
                                                                LSU's)
a displaced lookup left without an answer:                      ``a_lsu_answered``: "an LSU
``if (!disp2_q[Last]) lsu_rsp_o[Last].valid = 1'b0;`` ->        lookup got no response in DC2"
``lsu_rsp_o[Last].valid = 1'b0;``
the next select from the present lock wait:                     ``a_sel_ready``: "walker select
``(lock_wait_d == '0)`` -> ``(lock_wait_q == '0)`` in           of a slot that is not ready to
``send_ready_next``                                             send"
==============================================================  ================================

D-cache sweep end, failed refills after a trap, snoop write-back wait
----------------------------------------------------------------------

Assertions of these rules (``doc/units/dcache.rst``: "Clean sweep (FENCE.I)", the poisoned-line
row of "Protection and containment", "Ordering"): ``a_reserve_readout`` and ``a_evict_held``
(``elm_dcache_clean``: every write-back buffer entry the sweep reserves gets its readout, also
when ``clean_req_i`` falls in the reserving cycle), ``a_no_poison_after_trap`` (``elm_dcache``:
no poisoned answer after an exception for a refill whose error came before it, through the
refilling MSHR's chunks or the line it completes), ``a_wb_at_req_dirty`` and
``a_wb_at_req_err`` (``elm_dcache_snoop``: a line in the write-back buffer at the snoop's
acceptance is answered hit and dirty, ERROR for a SLVERR/DECERR B of it, also when that B came
while the snoop waited).

Planted bugs (deliberate test bugs, each applied to a scratch copy of the tree, never to the
product; Management configuration):

==============================================================  ========================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_dcache_snoop``, SnpAct commit: the flags noted since the  ``unit:dc_mgmt_snoop_wb_hold``:
acceptance left out (``rsp_hit_d = hv || wbb_hit ||             ``a_wb_at_req_dirty`` at cycle
wb_seen_q;`` -> ``rsp_hit_d = hv || wbb_hit;``, the same for    1615 ("a line in the write-back
``rsp_dirty_d``; ``|| wb_err_q`` removed from ``rsp_err_d``)    buffer at the request answered
                                                                clean"); the same test passes
                                                                on the unplanted tree
``elm_dcache_clean``, request term: the reserving cycle not     ``fencei_irq_sweep`` and
excepted (``&& !reserve_o`` removed)                            ``fencei_irq_sweep_snoop``:
                                                                ``a_reserve_readout`` ("entry
                                                                reserved without its readout")
``elm_dcache_mshr``: the discard flag never set at a trap       ``refill_err_slverr``:
(``drop_d = drop_q | err_q;`` -> ``drop_d = drop_q;``)          ``a_no_poison_after_trap``
                                                                (pipe 0, "poisoned answer after
                                                                the exception for a refill that
                                                                failed before it")
==============================================================  ===============================

The snoop row ran with the first form of the snoop mend and of its assertion, which also
counted an entry whose B reached the buffer in the cycle after the acceptance (an AXI B in the
request's cycle): ``snoop_evict`` (Management) then failed ("SnoopCleanInvalidate of line
...80109080 accepted in cycle 11037: answered dirty before the write-back's B response"). The
mend and the assertion now leave that entry out; ``snoop_evict`` passes. The planted snoop copy
was not run again with the second form.

Not run: planted copies for ``a_evict_held`` and ``a_wb_at_req_err``.

Run on this revision: the D-cache unit bench, 35 of 35 pass (``dv/scripts/run_tests.py
--unit-only --filter dc_ -j 3``: the 14 Management tests; the Application bench's build timed
out on the loaded machine and its 21 tests passed in a second run, ``--filter dc_app``);
``make lint-verilator lint-slang``, Verible's format check of the changed files and ``make
elab`` pass (``make elab`` on the first form of the snoop mend). Top-level tests, Management
only, on a scratch merge with the tests written for these rules from the specification:
``fencei_irq_sweep``, ``fencei_irq_sweep_snoop``, ``refill_err_slverr``,
``refill_err_decerr``, the six ``fault_`` tests and the lines whose names contain ``snoop``
(``snoop_random``, ``snoop_evict``, ``snoop_sq``, ``snoop_lrsc``, ``snoop_lrsc_cause``,
``snoop_load_order``, ``race_snoop_refill``, ``race_snoop_refill_agent``) pass, and so do
``dc_mgmt_snoop_wb_hold`` and the other Management snoop unit tests, ``csr_flush``,
``safety_dc_bound`` and the nine ``litmus_`` tests. Not run: the Application configuration at
the top level, and the Application unit bench on the second form of the snoop mend.

D-cache sweep, refill-error and write-back-snoop cases
-----------------------------------------------------

Three rules of the D-cache and integration documents, one test each (written from
``doc/units/dcache.rst``, "Clean sweep" and "Protection and containment", and
``doc/integration.rst``, "Snoop channel"); each counts its case and fails when the case never
came.

- ``fencei_irq_sweep`` (top level, both configurations) and ``fencei_irq_sweep_snoop``
  (both configurations, with random Clean and CleanInvalidate on the data and Invalidate on the
  first code lines, ``+snoop_pct=3``): a FENCE.I clean sweep ended by an interrupt. Rounds of 32
  stores to distinct lines and FENCE.I; the interrupt model raises the machine external line
  4 to 70 cycles after the sweep's first write-back AW (``+irq_clean_aw=4:70``, one fixed-seed
  draw per sweep, armed again only after a sweep that ended with ``dc_clean_done``); the
  handler waits for the line to fall and returns to the FENCE.I. Checks: every FENCE.I retires
  (the testbench's 20,000-cycle watchdog), the co-simulation checks every interrupt where the
  core took it, the final memory image after the testbench's clean sweep equals Spike's (every
  dirty line written back), and the program requires one interrupt per round and at least 10
  of the 40 taken at the FENCE.I (exit codes 3 and 4).
- ``refill_err_slverr``, ``refill_err_decerr`` (top level, both configurations, compare=off:
  Spike's memory answers the loads): a failed refill that completes after the trap. The AXI
  model answers the first refill of each line of the area with SLVERR (DECERR) on every beat,
  the critical chunk one cycle after the AR and the other beats 2 to 8 cycles apart
  (``+axi_refill_err``); later reads of the line answer OKAY. 48 rounds, each a load of a new
  line whose address waits for the refill counter read before it; the handler counts the trap,
  checks mcause 5, mepc and mtval and returns to the load. The program requires per round one
  access fault and two refill requests (``mhpmcounter3`` on event 2: the failed refill and the
  refetch); exit code 100 + the rounds with another trap count. The AXI model counts the load
  access faults taken while a failed refill still had beats to send and fails a run with none.
- ``dc_app_snoop_wb_hold``, ``dc_mgmt_snoop_wb_hold`` (D-cache unit bench,
  ``dc_test_snoop_wb_hold.svh``): a snoop of a line whose eviction's write-back waits at AW.
  24 rounds, each in a set of its own: a store dirties line x, stores 4 KiB apart fill the set
  and, with the write port holding AWREADY low, evict dirty lines until x's write-back AW waits
  (other lines' AWs are let through); a load of x allocates its refill, which waits for the
  write-back's B; then Clean or CleanInvalidate of x is accepted, and AWREADY stays low 20 to 60
  cycles from x's AW (fixed seed). Half of the rounds use a line whose write-backs are answered
  SLVERR. Checks: every response hit 1, dirty 1, and ERROR exactly for SLVERR; the snoop model's
  checks; ``bus_err_irq_o`` once per failed write-back. The case (snoop accepted with x's AW
  held and the load waiting in ``DcMiss``) must come in every round.

Run records (first failure, the runner's reason, on this repository's RTL):

==================================  ==============================================================
Test                                First failure (Management configuration)
==================================  ==============================================================
``fencei_irq_sweep``                "tb: no instruction retired for 20000 cycles (cycle 34105)":
                                    the FENCE.I of sweep 8, run again after the interrupt, never
                                    retires; the co-simulation matched up to there (8 interrupts)
``fencei_irq_sweep_snoop``          "SNOOP: SnoopClean of line 000000008002cc80 not accepted
                                    within 2000 cycles (cycle 10684)": the FENCE.I of sweep 4
                                    hangs, the snoop open meanwhile waits for the sweep's end
``refill_err_slverr``               "tb: program exit code 148": every one of the 48 rounds took
                                    two access faults; the AXI model counted 48 failed refills,
                                    96 load access faults, 48 taken before the failed refill's
                                    last beat
``refill_err_decerr``               the same (exit code 148, 96 faults for 48 failed refills)
``dc_app_snoop_wb_hold``            round 0: "snoop SnoopClean of line 0000000080460040, accepted
                                    in cycle 244 while its write-back waited at AW (B SLVERR):
                                    answered hit 1 dirty 0 resp SnoopRespOkay, expected hit 1
                                    dirty 1 resp ERROR" (Application)
``dc_mgmt_snoop_wb_hold``           round 0: the same for line 0000000083100040, B OKAY: "hit 1
                                    dirty 0 resp SnoopRespOkay, expected hit 1 dirty 1 resp OKAY"
==================================  ==============================================================

The top-level runs used the Management testbench built from this revision's testbench sources
before their formatting (the same code; the interrupt model's fall count with ``+irq_random``
and ``+irq_clean_aw`` together, which no test uses, was corrected after the build), run with the
runner's arguments and seeds. The Application testbench build did not finish on the loaded
machine (over an hour), so the Application runs of the four top-level tests have not been
made. The unit runs are ``run_tests.py --unit-only --filter snoop_wb_hold``, and
``dc_app_snoop_wb_hold`` once more on this revision's bench (built with ``-O0``, run with the
runner's plusargs): the same first failure. On a copy outside the repository with the snoop
rule mended in the RTL (the response takes every write-back of the line in the buffer after the
request, also when its B came while the snoop waited), ``dc_mgmt_snoop_wb_hold`` and
``dc_app_snoop_wb_hold`` pass: 24 of 24 rounds reached the case (11 and 12 with SLVERR), every
response hit 1, dirty 1, ERROR exactly for SLVERR. On the same copy with the sweep and refill
rules mended as well (Management testbench built with ``-O0``, the runner's arguments and
seeds), the four top-level tests pass: ``fencei_irq_sweep`` and ``_snoop`` with all 40
interrupts taken at the FENCE.I, the co-simulation and the final image matching (1,686 snoops
in ``_snoop``); ``refill_err_slverr`` and ``_decerr`` with 48 access faults for 48 failed
refills, each taken before the failed refill's last beat.

Snoops during the clean sweep
-----------------------------

Rule of ``doc/units/dcache.rst``, "Clean sweep (FENCE.I)", "Snoops during the sweep": a snoop
waits for at most one step of the sweep (``StepBound`` = 2 + MSHRs x (beats per line + 1)
cycles: 42 in Application, 12 in Management), never for the sweep's end.

- ``rand_vm_svadu_a_snoop_pt`` (top level, Application): the Sv39 stream with hardware A/D
  update and Clean and CleanInvalidate snoops of the page-table lines. Trace of the failing run
  (a scratch copy of the tree with print statements in ``elm_core``; same failure, same cycle):
  the program ends and the testbench's final clean sweep starts in cycle 62,101; a Clean of the
  page-table line 0x80010040 is accepted in that cycle and waits in SnpWait, because a snoop
  waited for the whole sweep. The A/D lock is free and no MSHR is busy then; the sweep is not
  stopped but slow: the 32 KiB cache's dirty lines go through the four write-back entries, each
  up to its B under the random AXI timing, about 50 cycles per set (sets 29 to 39 between
  cycles 63,500 and 64,000). The L2 model's next request is refused for 2,000 cycles and the
  run aborts, which is why the sweep "does not finish". Management has fewer dirty lines per
  set (2 ways) and its sweep ends within the 2,000 cycles.
- ``dc_app_snoop_sweep_bound``, ``dc_mgmt_snoop_sweep_bound`` (D-cache unit bench,
  ``dc_test_snoop_sweep_bound.svh``): every way of 32 sets (Application; 48 sets in Management)
  dirty, B responses 60 cycles after the last W beat; during the sweep Clean snoops of an
  absent line, a clean line and a dirty line of the last swept set, one after the other. Each
  must be answered while the sweep runs, within 9 (``doc/integration.rst``, "Snoop channel")
  + ``StepBound`` cycles, the dirty one also within its write-back entry, readout, AW and B
  (+ 65 + 3 + 3 x 5 + 65); the sweep must then finish with memory equal to the reference.

Run records:

* ``rand_vm_svadu_a_snoop_pt`` (Application, ``run_tests.py --top-only --cfg application
  --filter rand_vm_svadu_a_snoop_pt``): on the RTL before the rule it fails, "SNOOP:
  SnoopClean of line 0000000080010040 not accepted within 2000 cycles (cycle 64097)" (7,294
  snoops, 7,293 responses); with the rule it passes in 65,736 cycles: 7,763 snoops (408 hit,
  117 dirty; the failing run had taken 7,294 when it stopped in the final sweep), the final
  sweep finished, final image equal to Spike's, the co-simulation matching.
* ``dc_app_snoop_sweep_bound``, ``dc_mgmt_snoop_sweep_bound`` (``run_tests.py --unit-only
  --filter snoop_sweep_bound``): on the RTL before the rule (a copy of the tree with this
  bench) both fail on their first snoop, "snoop Clean of the absent line
  00000000830c0a00 answered 4488 cycles after its request during the clean sweep, bound 51
  (one sweep step 42)" (Management: 1688 cycles, bound 21); with the rule both pass: the
  absent, clean and dirty lines answered in 7, 6 and 76 cycles (bounds 51, 51, 199;
  Management 21, 21, 169) while the sweep ran, the sweep done after 4,505 cycles and 256
  write-backs (Management 1,705 and 96), memory equal to the reference.
* With the rule, the D-cache unit bench (``--unit-only --filter dc_``, 41 tests) passes; at the
  top level ``snoop_random``, ``snoop_lrsc``, ``snoop_lrsc_cause``, ``rand_vm_svadu_a``,
  ``rand_vm_svadu_b_snoop``, ``race_sfence_ad``, ``fencei_irq_sweep`` and
  ``fencei_irq_sweep_snoop`` pass in Application (``_snoop``: 1,539 snoops, 40 interrupts at
  the FENCE.I, co-simulation and final image matching), and ``snoop_random``, ``snoop_lrsc``,
  the three ``rand_vm_svadu`` lines, ``fencei_irq_sweep``, ``fencei_irq_sweep_snoop``,
  ``snoop_evict``, ``snoop_sq``, ``snoop_load_order``, ``race_snoop_refill`` and
  ``race_snoop_refill_agent`` in Management.
* ``make lint`` and ``make elab`` pass with the rule.
* The core testbench's final clean sweep (after the program's exit) forces the walker port's
  hold (``u_dut.u_dcache_ptw.hold_i``) one cycle before the clean request, as a FENCE.I at the
  head raises ``dc_clean`` (the hold) before the LSU's request: a compare-and-set that holds the
  A/D lock outside the pipe drops it, so snoops do not wait on the lock for the whole sweep
  (with the request alone the lock stayed, its lookups never sent). Runs with that testbench
  (``run_tests.py --top-only --cfg <configuration> --list`` of a list holding the
  ``dv/tests/top.list`` lines of these four tests):

  - Application, all pass: ``rand_vm_svadu_a_snoop_pt`` (67,316 cycles; 7,888 snoops, 395 hit,
    127 dirty; 91 compare-and-set requests seen; final image 18,432 doublewords equal to
    Spike's), ``sv39_store_ad_window_snoop`` (149,380 cycles; 11,669 snoops, 1,081 hit, 313
    dirty; 256 compare-and-set requests; 29,184 doublewords equal), ``fencei_irq_sweep`` and
    ``fencei_irq_sweep_snoop`` (1,574 snoops; 40 interrupts at the FENCE.I; images equal);
  - Management, all pass: ``rand_vm_svadu_a_snoop_pt`` (70,828 cycles; 8,309 snoops, 412 hit,
    123 dirty; 87 compare-and-set requests; 18,432 doublewords equal),
    ``sv39_store_ad_window_snoop`` (217,924 cycles; 17,822 snoops, 823 hit, 229 dirty; 256
    compare-and-set requests; 29,184 doublewords equal), ``fencei_irq_sweep`` and
    ``fencei_irq_sweep_snoop`` (2,084 snoops; images equal);
  - the co-simulation matched in all eight runs. No run shows an A/D lock held when the final
    sweep started (the testbench does not count it), so none shows the hold was needed.

Planted bug for ``a_step_bound`` (a deliberate test bug, applied to a scratch copy of the tree
with the rule, never to the product; Application):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_dcache``, readout request of the sweep: ``.cln_rd_req_i   ``unit:dc_app_snoop_sweep_bound``:
(cln_rd_req),`` -> ``.cln_rd_req_i (cln_rd_req && ((wbb_busy &  ``a_step_bound`` ("a sweep step
~(NumWbb'(1) << cln_rd_wbb)) == '0)),`` (the readout waits for  lasted more than 42 cycles")
the B of every other write-back in the buffer)                  before any snoop check
==============================================================  ===============================

Planted bug for the extended ``a_snoop_clean_excl`` (a deliberate test bug, applied to a
scratch copy of the tree, never to the product; the copy's tests are the product's
``snoop_sweep_bound`` lines with their seeds, run with ``run_tests.py --unit-only`` in the copy):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_dcache_clean``, ClnRead, the tag-read condition:          ``unit:dc_app_snoop_sweep_bound``
``!look0_i && !fill_last_i && !snp_busy_i`` ->                  and ``dc_mgmt_``:
``!look0_i && !fill_last_i`` (the sweep's tag read no longer    ``a_snoop_clean_excl`` ("clean
waits for a snoop's line-state phase)                           sweep and snoop act on lines at
                                                                once"), at time 85,915 (cycle
                                                                8,591; Management 32,385, cycle
                                                                3,238), the first failure of each run
==============================================================  ===============================

Random streams under Sv39
-------------------------

The seed feature ``vm`` of ``dv/gen/elm_gen.py`` (seeds ``rand_vm_a``, ``rand_vm_b``,
``rand_vm_fp_traps`` in ``dv/gen/seeds.list``, random AXI timing as every top-level test) runs
the random stream in U mode. The generated program builds, in machine mode, two Sv39 page
tables (ASIDs 1 and 2) with the kernel's 1 GiB identity pages, the user code pages and eight
user data pages: s0's page (read, write), a page mapped to another frame in each ASID, a
read-only page, a page not mapped in ASID 1, a supervisor page, a page not mapped, a page with A
clear and a page with D clear. It delegates illegal instruction, breakpoint, ECALL from U and
the three page faults to S mode and enters the stream in U mode through an S-mode start. Loads,
stores, AMOs and (with ``fp``) FP loads and stores go through s0 and through s2-s4, which the
stream moves at random to the middle of the data pages; the faults are taken in S mode, whose
handler skips the instruction. ECALL from U switches the ASID (satp ^= sscratch) and executes
SFENCE.VMA for the new ASID. Spike checks every retired instruction.

Run here (both configurations, random AXI timing): ``rand_vm_a``, ``rand_vm_b`` and
``rand_vm_fp_traps`` pass (about 25,000 to 35,000 retired instructions each, 2,200 to 4,200 of
them in U mode, 270 to 690 delegated page faults and 45 to 95 ASID switches, from Spike's
reference traces). With them, the existing ``--filter sv39`` and ``--filter rand`` tests passed
in both configurations on the testbench with the race counters, apart from the known failures
of ``dv/tests/known_fail.list`` (``irq_random``, ``irq_random_fast``, ``irq_random_safe`` in
Application).

Ordering violations (``ev_viol_o``, the runner's result line) in those runs: at most 0.4 per
thousand instructions (``rand_big_mis``: 16 in Application, 0.399 per 1000; 6 in Management,
0.150); 0 to 0.33 in the other random streams, 0 to 0.03 in the Sv39 programs.

Register errors, trap registers and A/D updates under snoops
------------------------------------------------------------

Tests written from ``doc/units/safety.rst`` ("Register files", "Precise hardware-error
request"), ``doc/registers.rst``, the privileged specification and ``doc/units/dcache.rst``
("Line holds"); expected values come from those rules and from Spike.

=====================================  ==============================================================
Test                                   What it checks
=====================================  ==============================================================
``safety_rf_store_dist``               An attempt arms one physical register (``msafeinjx``, the
(``compare=off``, self-checking)       candidates in turn, each kept in memory before its arm),
                                       writes twelve registers x, and runs for each x ``add t2, x,
                                       t1``, D NOPs, ``sd x, 0(a0)``, D = 0 to 23 in turn; the ADDs
                                       read the array (16 NOPs after the writes). The attempt ends
                                       with the disarm and a FENCE.I, whose flush squashes what ran
                                       ahead of the disarm, so only the attempt's candidate can be
                                       corrupt. For each D the first hardware-error trap must be
                                       the only one: the handler fails with exit code 100 + D when
                                       it is entered with ``mepc`` = its own address (a second
                                       exception before its first instruction retired), 150 + D
                                       for ``mepc`` outside that distance's attempt code (its
                                       disarm and FENCE.I included), 170 + D for ``mtval`` neither
                                       0 (the ADD's own exception, ``mepc`` an ``add t2, x, t1``)
                                       nor the attempt's candidate (the store's request taken
                                       first), 130 + D for a request still pending
                                       (``msafestat[11]``), 200 + D when no trap came within 1,000
                                       attempts; code 42 when no distance trapped at its ADD. The
                                       handler writes the attempt's registers before its first
                                       branch (a mispredicted path must not read the corrupt one);
                                       a failure prints the trap registers and the candidate, a
                                       pass the number of traps at the ADD and by the request.
``safety_rf_wrong_path``               One register-file error read on a mispredicted path of the
(``compare=off``, self-checking)       trap handler gives one exception. An attempt arms one
                                       physical register (candidates in turn, as above), writes
                                       ``s2`` and ``a1`` and runs ``add t2, x, t1`` for each: the
                                       ADD of the corrupt one takes its own exception. The handler
                                       (a fresh copy per variant, so the predictor has never seen
                                       it) jumps through ``jr`` to ``ld t5``, ``andi``, ``beq t5,
                                       zero, skip`` (always taken, predicted not taken); the fall-
                                       through stores ``s2`` and ``a1`` (wrong-path memory-queue
                                       readers); at ``skip`` it writes both, notes the trap, runs
                                       16 branches on a CSR read (every branch tag is used again,
                                       so a request kept with the mispredicted tag would be shown
                                       there) and returns. Variant 0: the load's line is alone in
                                       its 4 KiB page and not cached (the branch resolves long
                                       after the stores' reads); variant 1: the line is cached.
                                       Exit codes (v the variant): 10 + v a second exception in the
                                       handler, 20 + v a trap after the noted one, 30 + v
                                       ``mcause`` not 19, 40 + v ``mepc`` not an ADD of the attempt,
                                       50 + v ``mtval`` not 0, 60 + v a request pending after the
                                       attempt (``msafestat[11]``), 70 + v a wrong-path store in
                                       memory, 80 + v no trap in 2,000 attempts, 90 + v the record
                                       counting fewer than two reads (no wrong-path store read the
                                       register: the scenario did not occur). A request of a
                                       register that the injection corrupted while the disarm took
                                       effect, taken at the disarm or the FENCE.I with ``mtval``
                                       the candidate, is accepted (as in ``safety_rf_store_dist``).
``csr_epc_reset_s<N>``                 From the power-up state of ``+verilator+seed+N``, the first
(co-simulated)                         CSR reads of the program are ``sepc`` and ``mepc``: bit 0 of
                                       each must read 0 (exit codes 1, 2). The co-simulation
                                       compares every bit of ``mepc`` and ``sepc`` with Spike's from
                                       the first retirement on (``dv/cosim/elm_cosim.cc``; Spike's
                                       own write of the core's reset value keeps bit 0 zero).
``rand_vm_svadu_a``,                   Feature ``svadu`` of ``dv/gen/elm_gen.py``: the ``vm``
``rand_vm_svadu_a_snoop_pt``,          stream with ``menvcfg.ADUE`` = 1 (Spike with ``_svadu``),
``rand_vm_svadu_b_snoop``              and at every ASID switch the kernel writes each mapped data
                                       leaf of both ASIDs again with A and D clear and fences every
                                       address space, so the walkers' compare-and-set updates recur.
                                       ``_snoop_pt``: random Clean and CleanInvalidate on the first
                                       four lines of each page-table page (the leaf PTE lines),
                                       ``_snoop``: on the frames and tables; Invalidate on user code
                                       lines. The snoop model's write check now takes, for each
                                       compare-and-set request of the walkers (its physical address
                                       only), the values the PTE's low byte may take: each value it
                                       has held that is a valid leaf, with A or with A and D set.
``unit:dc_app_ad_snoop``,              Clean and CleanInvalidate of a PTE line against the walker
``unit:dc_mgmt_ad_snoop``              port's compare-and-set (A and D set, compare value the PTE),
(``dv/unit/dcache/dc_test_ad_snoop``)  the line dirty, clean or absent before, the snoop started 3
                                       cycles before to 12 cycles after the compare-and-set (96
                                       cases): the lock is never taken while a snoop is open; a
                                       snoop open under the lock gives no response and no
                                       invalidation notice until the lock has ended, is answered
                                       within 400 cycles of its end, hit and dirty, and memory holds
                                       the written PTE after its response; a snoop answered before
                                       the lock answers for the line as it was and memory holds the
                                       old PTE. Both orders must occur.
=====================================  ==============================================================

Runs (``dv/scripts/run_tests.py --top-only --cfg management --filter NAME``; the Application
configuration and the unit benches were not run: their Verilator builds passed the 3,600 s
limit of the runner on the loaded machine):

* ``safety_rf_store_dist`` (Management, the RTL before the safety unit's mend): fails, exit code
  107: distances 0 to 6 each took one exception; at distance 7 the handler was entered a second
  time with ``mepc`` = its own address (17,223 cycles, 9 traps; with the stray-trap rule below,
  21,523 retired instructions, the same exit code). Listed in ``dv/tests/known_fail.list`` (exit
  code 100 to 123). On a scratch merge with the safety unit's mend (Management): the first
  version of the program exited with 169 (distances 0 to 18 passed; at 19 a trap with ``mtval``
  0 at ``mepc`` 0x8000035c, a branch of the attempt dispatcher reading a register written after
  the disarm while the injection was still armed), so such traps now count as strays and the
  attempt repeats; the program with that rule then stopped on the testbench's fault-latency
  monitor, "fault output 1 not raised 16 cycles after the detection of source 8" (not analysed).
* ``safety_rf_store_dist`` on the merged revision with the flush rule extended to the cycle
  after the flush (``run_tests.py --top-only --filter safety_rf_store_dist``): the trace of the
  Management run showed the first failure of the stray-trap version (exit code 157) to be a
  store's request taken at the attempt's last instruction after the store had retired (its ADD
  had issued right behind its ``li`` and read a bypass, so it had no exception of its own;
  ``mepc`` 0x80000fac, one past the disarm). The program now takes such a request (``mtval``
  the armed register, ``mepc`` outside the handler) as the attempt's one exception. With that,
  Management passes (24 distances, 272 us) and Application fails with exit code 152 (listed
  known failure: the trace shows one exception, ``mtval`` 0x22, taken in the attempt
  dispatcher for a register written after the disarm while the injection was armed, which the
  program cannot match because the disarm cleared ``msafeinjx``'s register field); a scratch build of the Management testbench with debug print
  statements (other power-up values) failed on the fault-latency monitor ("fault output 1 not
  raised 16 cycles after the detection of source 8"), and a second such build passed.
* ``safety_rf_store_dist``, the program mended (this revision): the previous program, run on
  this revision's Application testbench with the arguments of its list line, fails with exit
  code 152 as listed. The armed register is now the candidate the program keeps in memory (the
  disarm clears ``msafeinjx``'s register field), and each attempt ends with a FENCE.I after
  the disarm, so that nothing that executed ahead of the disarm with the injection still armed
  retires; the traps of the dispatcher the previous program counted as strays no longer occur
  and would fail it (code 150 + D). A first version of this program, whose handler printed its
  counts through ``elm_puts`` at the end, failed in Management with exit code 168: a trace of
  a scratch testbench copy with print statements showed, after an ADD's exception for the
  corrupt ``s2`` (physical register 29, still mapped to ``s2``: the free list never gave it
  out again), the handler's ``beq s0, t4, all_done`` mispredicted into ``elm_puts``, whose
  prologue ``sd s2, 16(sp)`` read the corrupt register on the wrong path; its request stayed
  after the branch's squash and was taken in the handler (``mtval`` 0x1d), the behaviour
  ``doc/known_issues.rst`` lists for a reader squashed by a branch misprediction. The handler
  now writes the attempt's registers before its first branch. With that,
  ``run_tests.py --top-only --cfg CFG --filter safety_`` passes all eleven tests in the
  Application configuration, ``safety_rf_store_dist`` with 24 traps (13 at the ADD, 11 by the
  store's request; 156,161 cycles), and all eleven in Management, ``safety_rf_store_dist``
  with 24 traps (19 at the ADD, 5 by the store's request; 182,152 cycles). ``make lint``
  passes.
  Planted bug (deliberate test bug, a scratch copy of the tree, never in the product):
  ``elm_safety``'s ``hw_err_drop = hw_err_vld_q && hw_err_uop_q && flush_i`` ->
  ``hw_err_drop = 1'b0`` (a register read's request outlives the flush that squashes its
  reader), with the unit's ``a_hw_err_flushed`` removed so that the program is what reports:
  on that tree's Management testbench with the list line's arguments the program fails with
  exit code 106 (distance 6: the handler entered a second time with
  ``mepc`` its own address, ``mtval`` 0x1e, the attempt's candidate: the store's request that
  the ADD's trap should have dropped).
* ``csr_epc_reset_s1``, ``_s2``, ``_s4``, ``_s7`` on that merge (Management): pass.
* ``csr_epc_reset`` with ``+verilator+seed+1`` to ``+12`` (Management, same RTL, the
  co-simulation comparing every bit): seeds 1, 4, 5, 9, 12 fail with "CSR 141" (``sepc``
  7060b98ea3c6db6f against Spike's ...6e for seed 1), seeds 2, 3, 7, 11 with "CSR 341"
  (``mepc``), seeds 6, 8 and 10 pass (bit 0 of both zero). The list keeps seeds 1, 2, 4 and 7
  (Management), each a known failure. With the same co-simulation ``rv64i_alu`` and the three
  ``rand_vm_svadu`` lines failed the same way at their first retirement (the default seed 1
  leaves ``sepc`` bit 0 set).
* ``rand_vm_svadu_a``, ``rand_vm_svadu_a_snoop_pt``, ``rand_vm_svadu_b_snoop`` (Management, the
  co-simulation then still clearing bit 0 of ``mepc`` and ``sepc``): pass. ``_a``: 23,356
  retired instructions, 324 traps, 33 SFENCE.VMA, 1,050 cycles of A/D compare-and-set;
  ``_a_snoop_pt``: 8,246 snoops (409 hit, 123 dirty), 40,640 written bytes checked, 89
  compare-and-set requests seen by the snoop model, 1,464 cycles of compare-and-set; ``_b_snoop``:
  28,280 retired, 7,124 snoops (457 hit, 275 dirty), 45,120 bytes checked, 222 compare-and-set
  requests; final image equal to Spike's in each.
* ``unit:dc_mgmt_ad_snoop``: its first run failed at cycle 12 on a test bug, "refill of
  00000040830c0020 outside memory" (the case's line number, an unsigned expression with the
  negative offset, widened to 64 bits before the sum wrapped); mended (a signed line number, the
  cases now at ``DirBase`` + 0xd0000), not run again.
* ``unit:dc_app_ad_snoop``, ``unit:dc_mgmt_ad_snoop`` after that mend, on the merged revision
  (``run_tests.py --unit-only --filter dc_``, all 39 D-cache unit tests): pass. In the
  Application configuration ``rand_vm_svadu_a`` and ``rand_vm_svadu_b_snoop`` pass and
  ``rand_vm_svadu_a_snoop_pt`` fails (a snoop of a page-table line is not accepted within 2,000
  cycles; listed known failure). Not run: the snoop streams with the A/D-update learning
  removed (which would show the old "a value the byte never held" report).

Planted copies for three assertions, each one line in a scratch copy of the tree (deliberate
test bugs, never in the product); none was run to its end: the Verilator builds of the copies
passed the runner's 3,600 s limit (the D-cache bench) or failed on the loaded machine (the core
testbench), so none of the three is shown to fire:

==============================================================  ====================================
Planted bug (old text -> new text)                              Test to run
==============================================================  ====================================
``elm_dcache_snoop``, ``a_prio_held``:                          ``unit:dc_mgmt_snoop_evict_bound``
``if (need_wb && (ask_q != AskW'(SnpWbbPrio)))``
``ask_d = ask_q + 1'b1;`` -> ``if (need_wb)``
``ask_d = ask_q + 1'b1;`` (the priority drops one cycle after
it is reached)
``elm_dcache_snoop``, ``a_snoop_after_wb``: SnpWbb              ``unit:dc_mgmt_directed``
``if (wbb_left == '0) state_d = SnpRsp;`` ->
``state_d = SnpRsp;``
``elm_lsu_lq``, ``a_lock_no_snoop``: ``elm_dcache_hold``        ``rand_vm_svadu_a_snoop_pt``
``assign held_o = amo_window_gnt_o || ptw_lock_valid_i;`` ->    (Management)
``assign held_o = amo_window_gnt_o;`` (a snoop acts under the
A/D lock)
==============================================================  ====================================

Hardware-error exception behind a stalled head access
-----------------------------------------------------

Tests written from ``doc/units/safety.rst`` ("Register files", "Precise hardware-error
request", "The 16-cycle bound per path"), ``doc/units/commit.rst`` ("Interrupts": when the ROB
head may trap) and the requirements' use case 2 (the exception, the record and the output
within 16 cycles of detection). One program body (``dv/tests/cases/safety_hwerr_head.h``),
four modes; self-checking (``compare=off``: Spike has no model of the safety CSRs).

=====================================  ==============================================================
Test                                   What it checks
=====================================  ==============================================================
``safety_hwerr_head_dev_lost``         FP physical register P armed (``msafeinjf``, BIT0 = 5); fa0
(``+axi_drop_read=40000800``,          written until FIRED reads 1 (each write depends on the CSR
``+fault_timeout=256``,                read before it, so the last write took the flip); then a
``+fault_cause=5``)                    CSR read at the ROB head starts two divisions (a5, a6), the
                                       device load ``ld s3`` at the head is dropped, and ``fsd fa0,
                                       0(a6)`` reads fa0 while the load waits. ``msafebto`` = 256:
                                       the load's access fault (mcause 5, ``mepc`` the load,
                                       ``mtval`` the address, s3, a5 and a6 unwritten, no request
                                       pending: the trap's flush ends the reader's request) within
                                       the AXI model's window, then exactly one hardware-error
                                       exception (mcause 19) with ``mepc`` the first division, the
                                       second or the reader and the state precise there (the
                                       destinations of the instructions older than ``mepc`` written,
                                       of none younger), ``mtval`` P, no request left, an
                                       uncorrected record {source 9, address P}; the handler writes
                                       fa0 and returns, the store then writes the handler's value; a
                                       bus timeout record with the device address
``safety_hwerr_head_dev_late``         the same with the device read answered 600 cycles late,
(``+axi_late=600``)                    ``msafebto`` = 1024: no access fault; s3 holds the device
                                       word at the exception
``safety_hwerr_head_miss_late``        the same with a cacheable head load whose refill is answered
(``+axi_drop_read=80100000``,          600 cycles late: the waiting load is interruptible, so the
``+axi_late=600``)                     exception comes before it (``mepc`` the load, s3, a5, a6
                                       unwritten); it executes again after the handler and returns
                                       the line's zero
``safety_hwerr_head_dev_wdt``          ``_dev_lost``'s dropped device read with the timers off and
(``+axi_drop_read=40000800``,          ``msafewdt`` = 256: the load never completes; the watchdog's
``+safe_state_end``)                   fatal fault takes the safe state (the test ends at the
                                       grant, ``fault_lost_wdt``'s checks); the program must not
                                       get past the load (exit code 17)
=====================================  ==============================================================

In all three ``elm_tb_fault_latency`` checks the rise of the output of each event's severity
against 16 cycles (``+fault_latency_blocked`` in the device cases: one measurement with a
device load waiting at the head) and, with ``+hw_exc_bound``, the cycles from the first detection of the trapping
event to the cycle commit decides the hardware-error trap against the requirement's 16 cycles
(``hw-exception latency:`` lines; a figure above 16 is reported at the end of the test, after
the program's exit code, so that a failed program check is the first failure reason; a
detection still unanswered fails the test too, reported when the safety unit halts the core,
before the safe-state grant's report, or at the end).

Run (``BUILD_DIR=build/<name> python3 dv/scripts/run_tests.py -j 2 --top-only --filter
safety_hwerr_head``, both configurations):

=====================================  ===========================  ===========================
Test                                   Management                   Application
=====================================  ===========================  ===========================
``safety_hwerr_head_miss_late``        pass: 3 cycles               pass: 3 cycles
``safety_hwerr_head_dev_late``         known failure: 537 cycles    known failure: 550 cycles
                                       (mepc the second division)   (before the retire rule:
                                                                    exit code 0x110, ``mepc``
                                                                    the instruction after the
                                                                    reader)
``safety_hwerr_head_dev_lost``         known failure: 429 cycles    known failure: 433 cycles
                                       (access fault 266 cycles     (access fault 266 cycles
                                       after the read's address)    after the read's address)
``safety_hwerr_head_dev_wdt``          known failure: not taken in  known failure: not taken in
                                       the 968 cycles to the halt   the 969 cycles to the halt
                                       (grant 1,030 cycles after    (grant 1,030 cycles after
                                       the fatal fault)             the fatal fault)
=====================================  ===========================  ===========================

The record and ``fault_uncorrected_o`` came 4 cycles after each detection in every run. In
the Application run of ``_dev_late`` the reader's store was performed with the corrupt word
(a scratch copy of the program that printed the scratch word at the failure read
``0x4008000000000020``, 3.0 with bit 5 flipped): the device load at the head retired in one
group with the two divisions and the store while the request was pending (``mepc`` and the
stored word show it; the retire trace was not read). Mended in ``elm_commit``: while the
request is pending only the head retires. After the mend ``_dev_late`` takes the exception 550
cycles after the detection with the program's checks passing (Application; the Management
figure is unchanged) and the other three tests give the figures above (``--top-only --filter
safety_``, both configurations: 26 passed, 5 known failures and ``_dev_late``
(Application) failing with the 550-cycle figure, which its known-failure line now names); the copy without the mend (a
deliberate test bug in a scratch copy) fails ``_dev_late`` (Application) first on the new
assertion ``a_hw_err_head_only``.

Planted bugs (deliberate test bugs, each one line in a scratch copy of the tree; the copy's
runner, ``--top-only --cfg <configuration> --filter safety_hwerr_head``, both
configurations):

* the hardware-error request dropped (``elm_core``: ``arr_err[ErrPortFpPrf].trap =
  rf_err_trap[1];`` -> ``= 1'b0;``): ``_miss_late``, ``_dev_late`` and ``_dev_lost`` fail with
  exit code 12 (no hardware-error exception), then ``tb: +hw_exc_bound given, but no
  hardware-error trap followed a detection``, in both configurations; ``_dev_wdt``
  (Management, with the runner's known-failure list) fails with that line after the grant's
  report, its first reason no longer its listed one;
* the exception's ``mepc`` one instruction late (``elm_commit``, ``trap_event``: ``trap.epc =
  slot[0].payload.pc + 64'd4;`` added for ``EvHwErr``): ``_miss_late`` fails with exit code
  260 (0x104: ``mepc`` the first division instead of the load) and ``_dev_lost`` with exit
  code 49 (``mepc`` the reader, whose source a6 the second division has not written), in both
  configurations; ``_dev_late`` with exit code 49 in Management and 276 in Application (0x114,
  outside its known failure's band of 272). ``_dev_wdt`` takes no hardware-error trap, so this
  copy was not run against it.

Not run: an integer register read by a memory micro-op, or an FP register read by an FPU
operation, behind a stalled head; a stalled head that is an AMO, LR, SC or a store that had the
head permission; a reader placed in the device load's retire group in the Management
configuration.

Planted copies of mended defects
--------------------------------

Each defect below has a mend in the RTL and a test written for it, most of which failed on the
revision with the defect (the records above). To show that the test still catches the defect on
the present RTL, the defect itself was put back into scratch copies of the tree in the build
folder (deliberate test bugs, never in the product), each form switched on by a plusarg of the
copy (``+plant_<name>``, a flag read with ``$test$plusargs`` in the module). ``+plant_na`` also
turns off the assertion that restates the mended rule, so that the test's own check is shown to
catch the defect as well. The copies without plusargs passed the tests they were run with
(``none`` runs: each D-cache test of the first table, ``mmu_app_1``, ``mmu_mgmt_1``,
``fe_app_rand_1``, ``fe_mgmt_ras_1``, ``amo_acquire_order``, ``litmus_mp_amo``,
``axi_prot_paths``, ``fencei_irq_sweep``, ``fencei_irq_sweep_snoop``, ``pf_page_bound`` and
``pf_page_pause``); the product's runs of these tests are the records above. Runner:
``dv/scripts/run_tests.py --unit-only`` (unit benches) or ``--top-only --cfg <configuration>``
in the copy, with the tests' own lines and seeds and the plusargs added; Verilator 5.052.

D-cache unit bench (``dv/unit/dcache``):

=================================================  ==========================================
Planted defect (old text -> new text)              First failure (with the assertion; with
                                                   ``+plant_na``)
=================================================  ==========================================
``elm_dcache_dc2``, one write per DC2 cycle: a     ``unit:dc_app_ad_drain``: ``a_one_write``
lower pipe's write no longer replays beside a      ("two writes hit in DC2 in one cycle");
last-pipe write hit (``wr_lose[p]`` forced 0)      with ``+plant_na`` ``a_no_poison_merge``,
                                                   whose first term is the same one-write
                                                   rule, and with that one off too
                                                   ``a_hit_written``; built with
                                                   ``--no-assert``, the scoreboard, "load
                                                   data d4a10000000000e4, drained image
                                                   d4a100000000011c" (the lost drain)
``elm_dcache_dc2``, no write into a way another    ``unit:dc_app_tag_drop_drain``:
pipe drops for tag parity: the other pipe's term   ``a_no_write_into_drop`` (pipe 1); the
of ``drop_wr_way`` removed                         scoreboard, "load data
                                                   640bae461ab998cf, drained image
                                                   d7a0000000000000" (the store lost)
``elm_dcache_dc2``, poison code: a poisoned word   ``unit:dc_app_poison_flip``,
written with check bits XORed with 8'h03 (weight   ``dc_mgmt_poison_flip``:
2) instead of ``PoisonSyndrome`` (8'h7F)           ``a_poison_syndrome``; the scoreboard,
                                                   "double-bit error not flagged by ecc_err"
                                                   (load op 5, after one more flip)
``elm_dcache_wbb``, one write-back of a line in    ``unit:dc_app_wbb_order``,
flight: ``send_req = full_vec & ~line_busy;`` ->   ``dc_mgmt_wbb_order``: ``a_line_order``;
``send_req = full_vec;``                           the write port model, "AW of line
                                                   ...8307f1c0 while its previous write-back
                                                   waits for B"
``elm_dcache_snoop``, a line found only in the     ``unit:dc_app_clean_abort_snoop``: the
write-back buffer (a sweep ended early) no longer  scoreboard, "SnoopClean of line
waits for its B: SnpAct's branch to SnpWbb for     ...8307e080: dirty response before the
an entry of the line never taken                   write-back's B", before the assertion;
                                                   ``dc_mgmt_clean_abort_snoop``:
                                                   ``a_snoop_after_wb``, with ``+plant_na``
                                                   the same scoreboard message
``elm_dcache_snoop``, one tag event per error:     ``unit:dc_app_snoop_tag_wait``,
the failed ways dropped only in the SnpAct cycle   ``dc_mgmt_snoop_tag_wait``:
that commits (``upd_inv_o = ev_fire ? ...`` ->     ``a_snoop_one_event``; the scoreboard,
``(ev_fire && commit) ? ...``)                     "one tag parity error gave 389 err_o
                                                   events while the snoop waited 1205 cycles"
                                                   (Management 441, 1255)
``elm_dcache_snoop``, write-back buffer priority   ``unit:dc_app_snoop_evict_bound``: "snoop
never given (``wbb_prio_o`` forced 0)              latency 122 cycles under steady dirty
                                                   evictions, bound 101"; ``dc_mgmt_``: 497
                                                   (no assertion: ``a_prio_held`` checks the
                                                   priority only once it is given)
``elm_dcache_ptw``, compare-and-set restart: a     ``unit:dc_app_ad_evict``,
write step that does not hit is sent again         ``dc_mgmt_ad_evict``:
without a new read (the ``step_d[s] = StepRead``   ``a_cas_write_after_read``; the walker-port
condition forced false)                            agent, "compare-and-set of ...830b0610
                                                   answered cas_ok 1: the doubleword holds
                                                   3d87ffa83cf2cd1e, compare value
                                                   3d87ffa8375fcd1e"
=================================================  ==========================================

The figures of the planted runs (389 and 441 events, 122 and 497 cycles, the lost store's
value) are those of the revision with the defects, with the same seeds.

MMU and front-end unit benches (``dv/unit/mmu``, ``dv/unit/frontend``):

=================================================  ==========================================
Planted defect (old text -> new text)              First failure
=================================================  ==========================================
``elm_mmu_l2``, the walker answers Retry for a     ``unit:mmu_app_1`` to ``_4``,
request accepted with translation off:             ``mmu_mgmt_1``, ``_3``, ``_4``:
``acc_bare ||`` removed from ``acc_stale``         ``a_bare_no_read`` (``elm_mmu_walker``);
                                                   with ``+plant_na`` the miss monitor, e.g.
                                                   ``mmu_app_1``: "refill D vpn 62e3280 ...
                                                   bare 1: expected Retry, got RefillFault".
                                                   ``mmu_mgmt_2`` passes with it (no request
                                                   of that run was accepted with translation
                                                   off)
``elm_utlb``, a squashed load's fault record is    all eight ``unit:mmu_*`` random tests: the
reclaimed: the data term of ``reclaim_ok``         directed sequence, "no slot free after the
forced 0                                           waiting loads were squashed (slots 1111
                                                   wait 00)" (Management: slots 11 wait 0)
``elm_fe_upd_buf``, training on the correct path:  ``unit:fe_app_rand_1``, ``_2``,
entries of a mispredicted branch's path kept       ``fe_mgmt_rand_1``: "123 (55, 141)
(``!br_killed(mask_q[e], br_update_i)`` removed    predictor updates trained from squashed
from ``valid_d``)                                  branches"
``elm_fe_upd_buf``, the output gated by the        ``unit:fe_app_upd_flush_1``: "604
commit flush of its cycle: ``&& !flush_i``         predictor updates trained from squashed
removed from ``upd_o.valid``                       branches" (604 commit flushes found an
                                                   update in the output register);
                                                   ``fe_mgmt_upd_flush_1``: 536 (536).
                                                   The random tests: below the table
``elm_fe_ras``, exact repair: a restore keeps the  ``unit:fe_app_ras_1``, ``_2``,
current top (``b_tos`` = ``tos_q`` also on a       ``fe_mgmt_ras_1``: "correct-path return
restore)                                           mispredicted after the warm-up" (cycles
                                                   1515, 1563, 1534)
=================================================  ==========================================

Commit flush in the cycle the update buffer offers an update (``fe_app_upd_flush_1``,
``fe_mgmt_upd_flush_1``: the ``random`` test with ``+flush_out=40``, after 40% of the correct-path
updates a refetch commit flush two cycles later, when the update has passed the buffer's entry
and waits in its output register). The bench's model counts every update sent before a commit
flush or a reset and not trained by the cycle before it as squashed (``doc/units/frontend.rst``,
"Training on the correct path": the flush drops every entry and gates the output), so no such
update may reach gshare or the BTB; the test fails unless at least 100 of its flushes find an
update in the output register (a count read from ``elm_fe_upd_buf``'s output valid flop, a
coverage figure only). Runs (``run_tests.py --unit-only``, Verilator 5.052):

* product, ``--filter fe_`` (all 30 front-end tests): pass; ``fe_app_upd_flush_1`` made 617
  output-cycle flushes, 606 of them with an update in the output register, and 703 sent updates
  were squashed before training, none trained (``fe_mgmt_upd_flush_1``: 639, 585, 772, none).
  The ``random`` tests with this model have 3 to 31 commit flushes each with an update in the
  output register (``fe_app_rand_1`` 10, ``fe_app_rand_3`` 31, ``fe_mgmt_rand_1`` 12); under the
  earlier model, which matched such an update to the correct-path update sent before the flush,
  the planted copy survived them;
* planted copy (the row above, the tests' own lines): ``fe_app_upd_flush_1`` fails, "604
  predictor updates trained from squashed branches", and ``fe_mgmt_upd_flush_1``, 536: each
  squashed update that trained is one offered in a flush cycle (604 and 536 such cycles). With
  this model ``fe_app_rand_1`` and ``fe_mgmt_rand_1`` (their own lines) fail on the copy too,
  "10 predictor updates trained from squashed branches" (Management 15), as many as their flush
  cycles with an update in the output register.

Core testbench (``pl_`` lines of the copy's ``dv/tests/top.list``: the tests' own lines with the
plusargs added; Management unless named):

=================================================  ==========================================
Planted defect (old text -> new text)              First failure (with the assertion; with
                                                   ``+plant_na``)
=================================================  ==========================================
``elm_lsu``, acquire of every LR, SC and AMO:      ``amo_acquire_order``: ``a_head_op_order``;
``head_op_ag12`` removed from the issue            with ``+plant_na`` "tb: amo order: 200
back-pressure (``fence_block``), so younger        loads performed before an older
memory micro-ops enter AG while the operation is   LR or AMO" (80 performed, 0 on the
in AG, DC1 or DC2                                  unchanged copy). ``litmus_mp_amo`` (second
                                                   agent): ``a_head_op_order``; with
                                                   ``+plant_na`` program exit code 3, a
                                                   forbidden outcome: 6 iterations of the
                                                   one-line phase read the data older than
                                                   the flag that ``amoor.d.aq`` returned.
                                                   ``litmus_sb_amo``, ``litmus_lb_amo`` and
                                                   ``rv64a``: ``a_head_op_order``; they pass
                                                   with ``+plant_na``
``elm_biu``, one AxPROT rule: the device port      ``axi_prot_paths``: the AXI checker,
marked privileged like a line transfer             "ARPROT 011 on a device access (addr
(``PrivPorts[p] ? priv_i : 1'b1`` -> ``1'b1``)     0000000040000100, ID 2), the rule gives
                                                   010" (the unit's own ``a_ar_prot``
                                                   compares with the planted value)
``elm_utlb``, reclaim of a squashed load's fault   ``fault_lost_walk`` passes (also with
record (as above)                                  ``+plant_na``): its head load looks up
                                                   with ``nonspec`` = 1, which takes a fault
                                                   record whatever ``reclaim_ok`` says; the
                                                   MMU bench's directed sequence catches the
                                                   defect (table above)
``elm_dcache_clean``, the sweep's end: the sweep   ``fencei_irq_sweep``:
goes idle when ``clean_req_i`` falls also in its   ``a_reserve_readout``; with ``+plant_na``
reserving and readout cycles (``plant_sweep_end``  (``a_evict_held`` off too) "tb: no
ORed into the early-end condition)                 instruction retired for 20000 cycles
                                                   (cycle 34169)", as on the revision before
                                                   the mend (cycle 34105 there);
                                                   ``fencei_irq_sweep_snoop``:
                                                   "SnoopClean of line ...80030700 not
                                                   accepted within 2000 cycles"
``elm_dcache_snoop``, SnpAct's branch to SnpWbb    ``snoop_evict`` (with ``+plant_na``):
never taken (as in the D-cache table)              "SnoopCleanInvalidate of line
                                                   ...80103040 ... answered dirty before the
                                                   write-back's B response";
                                                   ``fencei_irq_sweep_snoop`` passes with it,
                                                   with and without ``+plant_na``
``elm_dcache_ptw``, compare-and-set restart (as    passes ``sv39_svadu``, ``rand_vm_svadu_a``,
in the D-cache table), with ``+plant_na``          ``rand_vm_svadu_a_snoop_pt`` and
                                                   ``sv39_store_ad_window_snoop``: no top-level
                                                   test makes a write step miss
                                                   (``doc/known_issues.rst``); the unit
                                                   bench's ``ad_evict`` catches it
``elm_lsu``, stream prefetch bounded to its page   Application: ``pf_page_bound`` passes (111
(Application only): the line carried into the      prefetch lookups; the lookups past the
page number (``pf_line`` the page's first line     page end find the MSHRs held and are
plus ``pf_next_q``, the same for ``pf_va``)        dropped, ``doc/known_issues.rst``);
and ``!pf_next_d[PfIdxW]`` removed from the        ``pf_page_pause``: "tb: 1 stream-prefetch
lookup's valid                                     AXI reads in a forbidden range" (line
                                                   ``a000_1080``, the page after stream 1, in
                                                   cycle 381)
``elm_lsu``, prefetch lookups checked like loads:  Application: ``pf_page_bound`` and
``PipePrefetch`` left out of the DC1 kill          ``pf_page_pause``: ``a_dc1_kill``; with
(``dc_kill1_d``: no kill of a prefetch that DC1    ``+plant_na`` "1 stream-prefetch AXI reads
found faulting or in device space)                 in a forbidden range" (line ``9000_0980``
                                                   of the locked PMP region). Past main
                                                   memory nothing is read: the page bound
                                                   stops stream 2 at the last line of main
                                                   memory, so this case does not show the
                                                   main-memory check on its own
=================================================  ==========================================

The write-back path of the 16-cycle bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``safety_dc_wb_inject`` (row above in "Safety and bus-interface rules"): on this revision it
passes in both configurations (``run_tests.py --top-only --cfg <configuration> --filter
safety_dc_wb_inject``): one hardware-error exception with ``mtval`` the word's address, the
record, ``fault latency: source 3, level 1, 4 cycles from detection`` (the monitor counts this
path one cycle short, ``doc/known_issues.rst``). Planted copy (``elm_core``: the D-cache's
write-back event passed on as ``uncontained`` without ``trap``, as before the path's rule):
caught by ``elm_core``'s ``a_dc_wb_err_trapped``; with that assertion off as well
(``+plant_na``): the event is fatal (``fault latency: source 3, level 2``), the fatal request
takes the safe state (granted with no AXI ID open), no exception comes and the test fails on "tb:
no instruction retired for 20000 cycles (cycle 23367)".

The store's A/D-update window and prefetch bounds with free MSHRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sv39_store_ad_window`` and ``_snoop`` (``dv/tests/cases/sv39_store_ad_window.c``, both
configurations, Spike with ``_svadu`` in lock step): 256 rounds, each a store to a page whose
leaf has A = 1 and D = 0 (the walker's compare-and-set sets D with the store at the ROB head)
and, in program order right behind it, a load of that leaf PTE, which must return D set; the
program's header gives the timings it varies (which of the two addresses waits for 0 to 15
multiplies, the page-table line evicted from the D-cache in half of the rounds). ``_snoop``
adds Clean and CleanInvalidate of the first line of every page of the program's page pool
(``+snoop_page_lines=1``): the page-table lines of the data pages and the data words.
``doc/known_issues.rst`` names the hole this probes: the LQ's search of the A/D lock's line
marks only loads older than a load that read the line, and a store's update has none.

Runs (``run_tests.py --top-only --cfg <configuration> --filter sv39_store_ad_window``):

==============================  ==================================================================
Version of the program          Result
==============================  ==================================================================
leaves mapped with A = 0, the   Application, both lines: co-simulation mismatch at the kernel's
kernel's read-modify-write      read of a leaf in its first round (core ``...3047``, A set; Spike
setting A                       ``...3007``): the walk of a younger load of that page set A before
                                the older read, a speculative A update that the privileged
                                specification allows and Spike does not model; a defect of the
                                program, so the leaves are now mapped with A set
A set, no eviction, the PTE     Management: both pass (256 compare-and-sets; ``_snoop`` 11,410
load delayed only               snoops, 873 hit, 234 dirty). Application: pass; ``_snoop`` fails,
                                "SnoopInvalidate of line ...80000000 not accepted within 2000
                                cycles" and the final clean sweep does not finish
with the eviction and the       Management: both pass (``_snoop`` 17,336 snoops, 839 hit, 226
late-store rounds (the present  dirty, 256 compare-and-set requests seen by the snoop model;
program)                        60,388 instructions in lock step, final image equal to Spike's).
                                Application: pass (60,388 in lock step); ``_snoop`` fails the same
                                way ("SnoopClean of line ...80004000 not accepted within 2000
                                cycles", 10,808 snoops of which one is never answered, in the
                                testbench's final clean sweep), a listed known failure; on a
                                scratch copy of a revision whose snoops wait for at most one
                                sweep step, both lines pass in Application
==============================  ==================================================================

Planted copies (scratch copy, Management, the test's own line with the plusarg): the micro-TLB
lets a store whose entry has D = 0 hit without the update (``elm_utlb``: ``&& !sel.d`` term
defeated): ``sv39_store_ad_window`` fails on the co-simulation at the first PTE load, "x14 =
...1c47, Spike ...1cc7" (D clear on the core). The LQ's search of the A/D lock's line removed
(``inv_valid = snoop_valid_i || ad_lock_valid_i`` -> ``snoop_valid_i``, the row of "Micro-TLB
miss parking" that ``sv39_svadu`` catches): both lines pass, as the search has no load to mark
for a store's update. No counter shows that a PTE load fell between the store's last refetch
and the compare-and-set (``doc/known_issues.rst``). In the late-store rounds the multiplies that delay the store's
address are older than the store and retire before it reaches the ROB head, so they delay its
first pass only; after each refetch the store's pass comes first again.

``pf_page_pause`` (``dv/tests/cases/pf_page_pause.S``, both configurations): the three streams of
``pf_page_bound``, each followed by about 40 dependent divisions with no memory access, with the
same ``+forbid_read``, ``+forbid_pf_read`` and ``+pf_min``. Application (product RTL): pass, 97
prefetch lookups, reads by source 75 stream prefetch, 22 demand load, 18 fetch, 1 device, no read
in a forbidden range (one demand read of the page after stream 1, a wrong-path load, allowed);
``pf_page_bound`` on the same build: 97 lookups, 41 prefetch reads. Management (no prefetcher):
pass. The planted copies it catches are in the core table above.

Results
-------

The last whole ``make test`` recorded, ``bash .ci/run`` on a fresh clone of an earlier revision
(``doc/known_issues.rst``, "Targets not met or not measured", CI run time): 464 tests (the unit
tests and the runs of the ``dv/tests/top.list`` lines), 463 passed, 0 failed and 1 known failure,
``bench_stream`` (Application, 6.208 bytes per cycle against the target of at least 12, inside its
band). ``dv/tests/known_fail.list`` is the list of the known failures and ``doc/known_issues.rst``
gives their reasons; a test not in that list passed. ``make nightly`` (``dv/tests/nightly.list``:
the Management runs of the benchmarks and FP sweeps, ``reset_traffic_late``, two large random
streams and ``rand_big_wbcheck``) was not part of that run.

So every test of this plan's FP, benchmark, random-FP and reset rows that ``make test`` runs passed
there, ``bench_stream`` excepted. Benchmark figures, Application
(``run_tests.py --top-only --cfg application --filter bench_`` on revision 9fa8f76, section "Bus
interface: registered grants"; the README's figures): ``bench_load_use`` 2.995 cycles per load
(target at most 3), ``bench_branch`` 8 cycles from branch resolution to rename (at most 8),
``bench_sort_hash`` 1.989 IPC (at least 1.6), ``bench_daxpy`` 1.792 cycles per element (at most
2.0), ``bench_stream`` 6.208 bytes per cycle (at least 12: missed), ``bench_alu_chain`` 1.036
cycles, ``bench_fma_chain`` 3.958 cycles. Management (printed, not checked; the runner's run of
section "CI run time", ``--cfg management --filter bench_``): ``bench_load_use`` 2.999,
``bench_branch`` 5, ``bench_fma_chain`` 4.070, ``bench_alu_chain`` 1.328. In ``bench_branch`` a
misprediction whose correct path missed the I-cache is printed apart and not compared (section
"Features, tests and cover points", Measurements).

Earlier runs kept for their figures (Verilator 5.052, random AXI timing): ``rand_big_a``,
``rand_big_traps``, ``rand_big_fp``, ``rand_big_mis`` retire about 40,000 to 50,000
instructions each; ``htif_syscall`` prints the console lines ``syscall proxy: SYS_write`` and
``*`` (41 instructions compared); ``unit:decode_seed1``, ``_seed2`` check 46,743 legal and 2,409
reserved compressed parcels and 300,000 and 600,000 random words; in ``unit:biu_*`` the first
SLVERR beat of a dropped read came up to 26 cycles after the 200-cycle timeout (the bench allows
32). The failures those runs recorded are mended: ``rand_fp_traps``, ``bench_sort_hash``
(Application; 1.007 IPC then), ``htif_vm``, ``snoop_random``, ``fault_lost_read``,
``fault_late_read``, ``fault_lost_walk``, ``fault_lost_wb``, ``reset_traffic`` and
``c_list_recursion`` (the store-queue assertion ``a_cmt_order``) pass in the fresh-clone run
above; ``bench_sort_hash`` in Management is a ``make nightly`` line, not run there.

Planted bugs (each applied to a scratch copy, never to the product) and the check that caught
them:

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_decoder``: LR with rs2 != 0 accepted                      ``unit:decode`` (32-bit words)
(``illegal || (rs2 != RegZero)`` -> ``illegal``)
``elm_decoder``: JALR return also with rd != x0                 ``unit:decode`` (cf_kind)
(``rd == RegZero && rs1_is_link`` -> ``rs1_is_link``)
``elm_rvc_expand``: C.LWSP with rd = x0 legal                   ``unit:decode`` (RVC sweep)
(``illegal_o = (rd_full == RegZero)`` -> ``1'b0``)
``elm_rvc_expand``: C.LWSP offset bits 7:6 swapped              ``unit:decode`` (RVC sweep)
(``cinsn_i[3:2]`` -> ``cinsn_i[2], cinsn_i[3]``)
``elm_biu_table``: no quarantine after a timeout                ``unit:biu`` (ID tracker, slave
(``... ? EntryFree : EntryQuarantine`` -> ``EntryFree``)        ID-reuse check, read data)
``elm_biu_resp``: B local ID not restored                       ``unit:biu`` (requester queues)
(``port_b_o.id = lid_i[b_ext]`` -> ``'0``)
``elm_biu_table``: timers off                                   ``unit:biu`` (no SLVERR, late
(``timer_on = (timeout_q != '0)`` -> ``1'b0``)                  response delivered)
``elm_biu_table``: expiry 40 cycles late                        ``unit:biu`` (answer window)
(``>= timeout_q`` -> ``>= timeout_q + 40``)
``elm_dcache_wbb``: last write-back beat corrupted               ``rand_big_wbcheck``
(``w.data = w_word`` -> ``(beat_q == LineBeats - 1) ?``         (``+wb_check=1``, snoop model:
``{w_word[127:1], ~w_word[0]} : w_word``)                       bytes the line never held)
``elm_asap7_ram_pkg``: ForceMacro ignored by the flop rule       ``unit:elm_ram_asap7`` (ram_1p
(``!force_macro && (words * bits <= MaxFlopBits)`` ->            64x63: 0 macros, expected 3)
``(words * bits <= MaxFlopBits)``)
Testbench: HTIF host given the trace's virtual address          ``htif_vm_ram`` (never exits: the
(``u_htif.store(pa, ...)`` ->                                   trace retires past the end of the
``u_htif.store(r.mem_addr, ...)``)                              reference)
Test input: ``+fault_timeout=200`` for a program that           ``fault_lost_read`` window
programs 256                                                    (263 cycles outside [196, 232])
Runner: reference without the instructions below 0x8000_0000    ``htif_vm`` (trace retires past
(the former filter)                                             the end of the reference)
Runner: ``rand_big_mis`` reference with ``--isa=rv64gc``        reference holds 836 misaligned
                                                                traps the core does not take
Known-failure list: failure text of another reason, and a       ``verdict()`` of the runner:
pass, for a listed test                                         FAIL and UNEXPECTED PASS
==============================================================  ===============================

MMU unit bench of what the TLBs hold (``tb_elm_mmu_tlbs``, ``dv/unit/mmu``): the model
(``mmu_tb_tlbm``, ``mmu_tb_tlbs``) keeps each structure's entries as held (the specification
fixes that the structure has them) or maybe (a victim the specification leaves to the
implementation may have removed them). Exact: a micro-TLB or walk-cache fill takes the first
invalid entry, a 4-way L2 TLB set holds four pages, each SFENCE.VMA form removes what
``doc/units/mmu.rst`` ("SFENCE.VMA") says (the L2 TLB's rs2-only form every non-global entry),
global entries survive an ASID fence, an L2 TLB hit makes no walker read, a walk starts below
the deepest walk-cache pointer of its VPN and reads one PTE per level, and faults fill neither
TLB. Bounded: after a fill into a full set (the micro-TLBs' and walk cache's round-robin
victim, any L2 TLB victim), every outcome the model allows passes, and a set may never be seen
to hold more pages than it has ways. The L2 TLB's choice of a free way is not stated in
``doc/units/mmu.rst``; the model assumes a fill into a set with a free way evicts nothing.
Last run (``dv/scripts/run_tests.py --unit-only --filter mmu_``, as ``make test`` runs it):
``unit:mmu_app_tlbs_1``, ``_2``: pass, 430 lookups, 325 checked exactly and 103 as bounds, 18
L2 TLB hits, walks from level 0/1/2: 68/11/36; ``unit:mmu_mgmt_tlbs_1``, ``_2``: pass, 250
lookups, 217 exact and 31 bounded, 18 L2 TLB hits, walks 35/8/36. Each sequence's counts are
printed in the log.

Planted bugs of the MMU bench, in copies of ``rtl/mmu`` in the build folder (never in the
product): the first as the one-line change itself; all five also in one copy in which each
changed line takes its planted form when a plusarg names it (one build per bench top, the
unchanged form passing). They are not rows of ``dv/mutants/mutants.tsv``: that table holds the
30 lines drawn once with shuf, and its verdict counts them; these are chosen to show what the
random MMU tests (``unit:mmu_app_1`` to ``_4``, ``unit:mmu_mgmt_1`` to ``_4``) cannot see. Each
fails all four ``tlbs`` tests (``mmu_app_tlbs_*`` and ``mmu_mgmt_tlbs_*``, the first check
that fails is named below); the eight random tests passed with every one of them, except
``mmu_app_3`` with the walk cache disabled, which failed its event count ("a page size never
hit"), not a check.

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_utlb`` line 513, SFENCE.VMA clears every micro-TLB entry  ``unit:mmu_*_tlbs_1``, ``_2``:
(``sf_inv[e] = sfence_i.valid && (...) && (...)`` ->            a global page lost after an
``sf_inv[e] = sfence_i.valid``)                                 rs1-only fence of another page
``elm_mmu_l2`` line 123, every SFENCE.VMA flash-clears the L2   ``unit:mmu_*_tlbs_1``, ``_2``:
TLB (``sfence_i.valid && ((`` ->                                a fetch walks a page the L2
``sfence_i.valid || 1'b0 && ((``)                               TLB must still hold
``elm_mmu_walk_cache`` line 126, SFENCE.VMA clears every walk-  ``unit:mmu_*_tlbs_1``, ``_2``:
cache entry (as for ``elm_utlb``)                               a walk reads one level more
                                                                than the kept pointer allows
``elm_mmu_l2`` line 322, the walk cache never hits              ``unit:mmu_*_tlbs_1``, ``_2``:
(``.wc_hit_i (wc_hit[gw])`` -> ``.wc_hit_i (1'b0)``)            two reads for a 2 MiB page
                                                                below a cached pointer
``elm_mmu_l2tlb`` line 251, the L2 TLB never hits               ``unit:mmu_*_tlbs_1``, ``_2``:
(``found_q && !p_inval_q`` -> ``1'b0``)                         a fetch of a page the data side
                                                                filled walks
==============================================================  ===============================

Micro-TLB miss parking and the MMU's context rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Checks of the loads parked on a micro-TLB miss (``doc/units/lsu.rst``, "Loads parked on a
micro-TLB miss" and "Load-load ordering on line invalidations") and of the MMU rules of
``doc/units/mmu.rst`` ("Micro-TLB", "L2 TLB, walk cache and walkers"):

* ``fault_lost_walk`` (top level, both configurations): the head load whose micro-TLB miss found
  the one data miss slot taken by a younger load's dropped walk must trap within the window
  (T+252 to T+288). On the RTL before parking it failed in Management (trap at T+302: the head
  load refetched every 12 cycles). Its report prints the race counter ``tlb_park`` (loads parked
  on a data micro-TLB miss, ``elm_tb_perf``).
* ``sv39_svadu`` and ``race_sfence_ad`` (top level, co-simulated with Spike): a kernel load of a
  PTE after the access whose walk sets its A bit must return the updated PTE. The race counter
  ``ad_mark`` (cycles of a walker A/D lock in which the LQ marked an older load because a
  younger one had read the locked line) shows that the case happened.
* MMU unit bench, miss monitor (``mmu_tb_miss_mon``): ``RefillRetry`` exactly when an
  SFENCE.VMA came after the acceptance, translation was off for the access at the acceptance,
  or satp (mode, ASID, root) changed after the lookup response that allocated the request's
  slot and up to its acceptance (the bench tells the monitor each allocation from the port
  responses: ``TlbMiss``, not killed, no flush, a slot without an open request). A walk accepted
  before a satp change must fill as usual, with the context of its acceptance. The report
  prints the retries for each reason and fails when no request was retried for a satp change.
* MMU unit bench, directed sequence at the end of every test (``tb_elm_mmu``,
  ``directed_reclaim``): every data miss slot holds the fault record of a speculative load;
  while those loads wait (``ls_wait_i`` high) a further speculative miss must get
  ``TlbMissFull``; once they are squashed (``ls_wait_i`` low, no flush) it must get ``TlbMiss``
  (a reclaimed slot). The report prints both counts and fails when they are zero.
* MMU unit bench stimulus: a PTE change between a compare-and-set's read and its write comes by
  chance (``+race``, 15 % by default) and, in a run that has had none, on its eighth
  compare-and-set, so that the event check "no failed compare-and-set" does not depend on the
  draw (``unit:mmu_mgmt_1`` had 17 compare-and-sets and no race with this revision's RTL). The
  random draw is taken first, so runs that had a race keep their stimulus.
* Assertions: ``a_full_no_usable`` (``elm_utlb``: ``TlbMissFull`` only when no slot is Idle,
  reclaimable by that lookup or taken by a lower port), ``a_bare_no_read`` (``elm_mmu_walker``:
  a walk accepted with translation off or marked stale reads no PTE and fills nothing),
  ``a_park_ready`` and ``a_pin_slot`` (``elm_lsu_lq``: a parked load is in ``LqReady`` and never
  a replay candidate), ``a_lock_no_snoop`` (``elm_lsu_lq``: no snoop invalidation in a cycle of
  the walker's A/D lock), ``a_xl_replay_clean`` (``elm_lsu_dc1``).

Planted bugs for these checks (each in a scratch copy of the tree, never in the product;
not rows of ``dv/mutants/mutants.tsv``):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_mmu_l2``: no Retry for a request queued across a satp     ``unit:mmu_app_1``, miss monitor:
change (``acc_stale``: ``acc_bare || acc_req.stale``            "cyc 951 refill I vpn 0e08fff
``|| pend_stale_q[side_idx] || satp_change_i`` ->               ... satp change cyc 918 ...
``acc_bare``)                                                   expected Retry"
``elm_utlb``: slots in Request are never marked stale at a      ``unit:mmu_app_4``, miss monitor:
change (``slot_stale_d[s] = 1'b1`` -> ``1'b0``)                 "cyc 15228 refill D vpn 69efc00
                                                                ... satp change cyc 15212 ...
                                                                expected Retry"; it survived
                                                                ``unit:mmu_app_1`` and ``_2``
                                                                with an earlier bench that took
                                                                the first offer, not the
                                                                allocation, as the queue start
``elm_utlb``: a record of a load that a live load waits for is  ``unit:mmu_app_1``, directed
reclaimable (``!wait_i[s] &&`` removed from ``reclaim_ok``)     sequence: "miss while every slot
                                                                holds a waited record got
                                                                TlbMiss"
``elm_lsu_lq``: the A/D lock's line is not searched             ``sv39_svadu`` (Application),
(``snoop_valid_i || ad_lock_valid_i`` -> ``snoop_valid_i``)     co-simulation at cycle 110142:
                                                                ``x15=...2407``, Spike
                                                                ``...2447``; the memory
                                                                scoreboard: "returned
                                                                ...2407, memory holds ...2447".
                                                                ``sv39_svadu_self`` (its own
                                                                checks, other timing) passes
==============================================================  ===============================

The assertion ``a_lock_no_snoop`` was not shown to fire (its planted copy, "Register errors,
trap registers and A/D updates under snoops", was not run to its end).

Results on this revision (``dv/scripts/run_tests.py`` with ``--top-only --cfg <configuration>``
on the lines of ``dv/tests/top.list`` whose names contain ``sv39``, ``race_``, ``rand_vm``,
``mmu``, ``bench_``, ``smode`` or ``fault_``; ``--unit-only --filter mmu``):

* Application: 39 tests; 38 passed, 1 known failure (``bench_stream``, 6.143 bytes per cycle), 0
  failed; every test ran.
* Management: 35 tests; 35 passed, 0 known failure, 0 failed; every test ran.
* Unit: ``--unit-only --filter mmu``: 12 passed, 0 failed (the MMU unit bench on this RTL).

The Application core testbench of these runs was built before the satp-change compare moved
from ``elm_utlb`` and ``elm_mmu_l2`` into ``elm_mmu`` (one registered compare for both instead
of one in each, the same function; lint, slang and the MMU unit bench ran after the move); the
Management one after it.

LSU kills, load-load classification, device marks, DC2 capture and FENCE checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Assertions of the rules in ``doc/units/lsu.rst`` ("Address pipes", "Load-load ordering on line
invalidations", "FENCE"): ``a_dc1_kill`` (``elm_lsu``: a lookup whose DC1 translation failed or
lies outside main memory has ``dc_kill_o`` in DC2, also when DC1 dropped its operation),
``a_fence_drained`` (``elm_lsu``: no fence completes while a committed store is in the SQ),
``a_snoop_mark`` (``elm_lsu_lq``: the load-load marks against a restatement of the rule with
pairwise position compares), ``a_dev_unmarked`` (``elm_lsu_lq``: no device entry is marked),
``a_cap_live``, ``a_cap_valid``, ``a_ev_valid`` and ``a_hd_last`` (``elm_lsu_dc2``: the
head-sequencer capture and pass outcome come from valid stages only). ``a_fence_ok_holds``
(``elm_lsu``) leaves out flush cycles.

Planted bugs for these checks (deliberate test bugs, each in a scratch copy of the tree under
the build folder and enabled by a plusarg of the copy, never in the product):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_lsu``: the kill decoded from the DC2 payload under        not run (no core testbench
``s2_vld_q`` (``dc_kill1_q[p]`` -> the DC2 expression before    build finished)
the DC1 kill was registered)
``elm_lsu``: ``fence_ok``'s full-SQ term without the            not run
committed-head rule (``sq_drained &&`` -> ``(sq_drained ||
1'b1) &&``)
``elm_lsu_lq``: the classification before DC1 and DC2 loads     not run
were told apart (``in_dc2_i`` counted as read, the DC2 late
terms off)
``elm_lsu_lq``: no clear of a device entry's mark               not run
(``viol_d = viol_d & ~dev_d;`` removed)
``elm_lsu_dc2``: the capture assigned for every PipeAmo         ``a_cap_live`` in cycle 1359 of a
payload (``else if (live)`` -> ``else``, ``hu_cap_amo_o =       scratch bench of the module
live``)                                                         (below)
``elm_lsu_dc2``: the outcome from invalid stages                ``a_ev_valid`` in cycle 20 of
(``s2_vld_i[p] &&`` removed, the last-pipe guard restored)      that bench
==============================================================  ===============================

Run on this revision: ``make lint`` (Verilator -Wall, slang, Verible) and ``make elab`` passed in
both configurations. The core testbench builds of both configurations, for the product and for
the planted copy, were stopped by the runner's build limit of 3,600 seconds with 8 of 99
(Management) and 8 of 126 (Application) object files compiled, on a machine with no free
memory and its processes paused; no top-level test ran on this revision and no planted bug of
``elm_lsu`` or ``elm_lsu_lq`` was run. The two ``elm_lsu_dc2`` rows ran in a scratch bench of
that module alone (Application configuration, not part of the project): random DC2 payloads,
valids, D-cache answers and head-sequencer inputs for 20,000 cycles, with at most one valid
LR/SC/AMO pass and valid head-sequencer passes only on the last pipe (an invalid stage holds
any payload, as after power-up). The product's module passed it; each planted copy failed it
at the assertion named. ``a_cap_valid`` and ``a_hd_last`` were not shown to fire. The tests to
run: ``snoop_load_order``, ``race_snoop_refill_agent``, ``rv64a``,
``amo_acquire_order``, ``litmus_mp_*``, ``misaligned_access``, ``race_*``, ``rand_alu_mem_*``,
``rand_traps``, ``rand_big_a``, ``trap_access_fault``, ``irq_dev_load``, ``bench_sort_hash`` and
``bench_load_use``, in both configurations.

Assertions shown to fire on planted bugs
----------------------------------------

Fourteen assertions had not been shown to fire: ``a_prio_held``, ``a_snoop_after_wb``,
``a_wb_at_req_err``, ``a_lock_granted``, ``a_hit_onehot`` and ``a_evict_held`` of the D-cache,
and ``a_lock_no_snoop``, ``a_hold_amo``, ``a_dc1_kill``, ``a_snoop_mark``, ``a_dev_unmarked``,
``a_fence_drained``, ``a_cap_valid`` and ``a_hd_last`` of the LSU. Each was run against planted
bugs: deliberate test bugs, each one line changed in a scratch copy of the tree under the build
folder (never in the product), which break the rule that the assertion states, not the
assertion. One copy per bug, each with its own build folder (``BUILD_DIR=<copy>/build python3
dv/scripts/run_tests.py --unit-only --filter NAME`` for the D-cache bench, ``--top-only --cfg
CFG --filter NAME`` for the core testbench), Verilator 5.052, the runner's fixed seeds unless a
seed is named. The first failure line of each log is named by its time stamp as printed (the
D-cache bench counts 10 time units per cycle, the core testbench 2,500 ps per cycle) and the
check that printed it.

====================  ========================================  ====================================
Assertion             Planted bug (old text -> new text)        Test: first failure
====================  ========================================  ====================================
``a_prio_held``       ``elm_dcache_snoop``: ``if (need_wb &&    ``unit:dc_mgmt_snoop_evict_bound``:
                      (ask_q != AskW'(SnpWbbPrio))) ask_d =     [22095] ``a_prio_held``
                      ask_q + 1'b1;`` -> ``if (need_wb) ask_d
                      = ask_q + 1'b1;`` (the priority ends
                      after one cycle)
``a_snoop_after_wb``  ``elm_dcache_snoop``, SnpWbb: ``if        ``snoop_evict`` and ``snoop_random``
                      (wbb_left == '0) state_d = SnpRsp;`` ->   (Management): [1756251] and
                      ``state_d = SnpRsp;`` (note 1)            [9188751] ``a_snoop_after_wb``
``a_wb_at_req_err``   ``elm_dcache_snoop``, SnpAct:             ``dc_mgmt_snoop_wb_hold``'s bench
                      ``rsp_err_d = ((|(wbb_match &             with ``+seed=4``: [4465]
                      wbb_done_i)) && wbb_done_err_i) ||        ``a_wb_at_req_err``
                      wb_err_q;`` -> the same without ``||
                      wb_err_q`` (note 2)
``a_lock_granted``    ``tb_elm_dcache_env``, the D-cache        ``unit:dc_mgmt_lock_refill_snoop``
                      bench's copy of ``elm_core``'s            (new): [715] ``a_lock_granted``
                      walker-port connection: ``.lock_gnt_i
                      (ptw_lock_gnt),`` -> ``.lock_gnt_i
                      (1'b1),`` (note 3)
``a_hit_onehot``      ``elm_dcache_dc1``: ``assign fill_hit =   ``unit:dc_mgmt_rand_1``,
                      s1_q.fill_hit && (s1_q.fill_tag ==        ``_rand_2``, ``_snoop_1``: [22045],
                      ppn_i);`` -> ``... && ((s1_q.fill_tag ==  [224885], [8675] ``a_hit_onehot``
                      ppn_i) || (|tag_hit));`` (a refill
                      completing in the set also selected for
                      a lookup that hits another way; note 4)
``a_evict_held``      ``elm_dcache_clean``: ``ClnEvict: if      ``unit:dc_mgmt_clean_refill`` (new):
                      (rd_gnt_i) state_d = ClnRead;`` ->        [792335] ``a_evict_held``
                      ``ClnEvict: state_d = ClnRead;`` (note
                      5)
``a_lock_no_snoop``   ``elm_dcache_hold``: ``assign held_o =    ``rand_vm_svadu_a_snoop_pt``
                      amo_window_gnt_o || ptw_lock_valid_i;``   (Management): [50756251]
                      -> ``assign held_o = amo_window_gnt_o;``  ``a_lock_no_snoop``
                      (snoops act under the A/D lock)
``a_hold_amo``        ``elm_lsu_hu``, ``walker_hold_o``:        ``rv64a`` (Management): [1863751]
                      ``(kind_q == HkSc));`` -> ``1'b0);`` (no  ``a_hold_amo``
                      walker hold for an SC)
``a_dc1_kill``        ``elm_lsu``: ``dc_kill1_d[p] =            ``dev_squash`` (Management):
                      s1_vld_q[p] && (((`` -> ``dc_kill1_d[p]   [4196251] ``a_dc1_kill``
                      = s1_vld_q[p] && !flush_i && (((`` (no
                      kill for a lookup whose operation DC1
                      drops for a flush)
``a_snoop_mark``      ``elm_lsu_lq``: ``viol_d = viol_d |       ``race_snoop_refill``,
                      snoop_mark;`` -> ``viol_d = viol_d;``     ``race_snoop_refill_agent`` and
                      (no load-load marks)                      ``snoop_load_order`` (Management):
                                                                [793751], [943751] and [838751]
                                                                ``a_snoop_mark``
``a_dev_unmarked``    ``elm_lsu_lq``: ``viol_d = viol_d &       ``dev_read_once`` (Management):
                      ~dev_d;`` -> ``viol_d = viol_d;`` (a      [36776251] ``a_dev_unmarked``
                      mark taken before the first pass is
                      kept)
``a_fence_drained``   ``elm_lsu``, ``fence_ok`` with a full     ``fence_sq_full`` (Management):
                      SQ: ``return sq_drained &&`` -> ``return  [7091251] ``a_fence_drained``
                      (sq_drained || 1'b1) &&`` (note 6)
``a_cap_valid``       ``elm_lsu_dc2``, PipeAmo: ``if            ``trap_misaligned`` (Management):
                      (s.exc_valid) begin`` -> ``if             [508751] ``a_cap_valid``
                      (s.exc_valid && 1'b0) begin`` (an LR, SC
                      or AMO with an exception handed to the
                      head sequencer; note 7)
``a_hd_last``         ``elm_lsu_ag``: ``localparam int          ``rv64a`` (Application): [428751]
                      unsigned Last = NumAgus - 1;`` -> ``...   ``a_hd_last``
                      Last = 0;`` (head-sequencer passes,
                      drains and prefetches on pipe 0)
====================  ========================================  ====================================

Notes to the table:

1. In the D-cache bench the same copy fails first on the bench's snoop model, which checks each
   response at its handshake, sampled just before the clock edge at which the assertion
   samples: ``unit:dc_mgmt_directed`` ("dirty response before the write-back's B", cycle 1953,
   and the same with ``+seed=2`` to ``+seed=11``); with ``+seed=12`` ``a_snoop_after_wb`` fired
   first ([19685]), as it does when the response is not taken in its first cycle.
   ``unit:dc_mgmt_snoop_wb_hold`` passes with this copy: its snoops wait in SnpWait for a
   refill that follows the entry's B, so none reaches SnpWbb with its line in the buffer.
2. With the listed seed (46) the bench's snoop model fails first at the handshake of the same
   response (round 1, cycle 324, "write-back error not given in the response"), and so it does
   with ``+seed=`` 1 to 3, 5 to 7, 9, 10 and 12; with ``+seed=4``, 8 and 11
   ``a_wb_at_req_err`` fired first ([4465], [1595], [5755]). The seeds ran the copy's bench
   binary directly, with the runner's ``+verilator+seed+1 +verilator+rand+reset+2``.
3. ``elm_dcache_ptw``'s lock rises only with ``lock_gnt_i`` (``a_lock_take_gnt``), so only a
   fault of the grant's connection reaches ``a_lock_granted``; the D-cache bench connects the
   walker port as ``elm_core`` does. The same fault in ``elm_core`` (``.lock_gnt_i(ptw_lock_gnt),``
   -> ``.lock_gnt_i(1'b1),``) fails ``rand_vm_svadu_a_snoop_pt`` (Management) first on
   ``a_held_snoop_waits`` ([50736251]: the lock was taken while the snoop was past its wait);
   with ``+verilator+error+limit+4`` added to the copy's test line (a run-time option: the
   simulation goes on after the first ``$error``) ``a_lock_granted`` fails in the same cycle.
   In the bench copy, ``unit:dc_mgmt_ad_snoop`` fails first on that test's own grant check at
   the lock's take cycle (cycle 51, "A/D lock taken in cycle 51 while the snoop accepted in
   cycle 47 is open"), one cycle before the assertion's ``$past`` term sees it. The new test
   ``lock_refill_snoop`` (``dv/unit/dcache/dc_test_lock_refill_snoop.svh``, written from
   ``doc/units/dcache.rst``, "Line holds": a hold waits for the snoop open at its request, whose
   waits are for refills among others) queues a compare-and-set while a snoop waits in SnpWait
   for the refill of its line and checks the lock's take cycle against the snoop's response
   after both are done; there the snoop still waits in the cycle after the lock is taken, and
   ``a_lock_granted`` is the first failure. On the product every lock of its 12 rounds is taken
   in the cycle after the snoop's response handshake, the earliest the grant allows.
4. Two faults of the compare gave a wrong single hit or a second copy of a line, and other checks
   failed first: the fill compare dropped (``assign fill_hit = s1_q.fill_hit;``;
   ``unit:dc_mgmt_rand_1`` and ``_rand_2``: the bench's scoreboard, "load data ..., drained image
   ...", ``_snoop_1``: "L2-rewritten line: load ...") and a lookup whose tag port a snoop took not
   reported as a conflict (``s1_q.stolen ||`` removed from ``conflict_o``; ``unit:dc_mgmt_snoop_1``:
   "store drain DcHit while the refill of line ... is on the bus", ``unit:dc_mgmt_rand_1`` passes;
   the bench binary with ``+test=random +drain_wait_fill=1``, ``+snoops=`` 40 to 80 and ``+seed=``
   13 to 18: that store-drain check twice, a write-back against the drained image twice,
   ``a_tag_hit_onehot`` once ("a lookup hits two ways") and ``elm_dcache_snoop``'s ``a_cmp_onehot``
   once; the unplanted bench passes with ``+seed=13``). The planted bug of the table is shaped to
   give only selects of two ways.
5. The clean sweeps of the other D-cache tests start on a quiet cache, so no readout waits for
   the data port: ``unit:dc_mgmt_rand_cln``, ``dc_mgmt_directed`` and
   ``dc_mgmt_clean_abort_snoop`` pass with this copy. ``clean_refill``
   (``dv/unit/dcache/dc_test_clean_refill.svh``, written from ``doc/units/dcache.rst``, "Clean
   sweep (FENCE.I)": refills of earlier misses may complete during the sweep) starts 16 sweeps
   with the refills of one miss per MSHR outstanding; on the product 6 of the 16 sweeps had a
   readout waiting for the data port, 38 cycles in all (Management; Application: 3 sweeps, 48
   cycles). The copy (Management) failed in the first of them, round 5.
6. ``rand_fence_a`` passes with this copy (its ``fence_full_sq`` case count is 0).
7. A first form, the capture from any PipeAmo payload (``end else if (live) begin`` -> ``end
   else begin``), hands the head sequencer the stale payload of the stage that its own LR, SC
   or AMO left, while it is busy: ``rv64a`` (Management), ``first_lr`` and ``first_amoor``
   (Application) fail first on ``elm_lsu_hu``'s ``a_take_idle`` ([501251], [108751],
   [173751]); with ``+verilator+error+limit+4`` on ``rv64a`` (Management) ``a_cap_valid``
   fails in the same cycle ([501251]).

The same tests on the product (a copy of this revision, the unplanted tree): ``rv64a``,
``dev_read_once``, ``dev_squash``, ``race_snoop_refill``, ``race_snoop_refill_agent``,
``snoop_load_order``, ``fence_sq_full``, ``rand_vm_svadu_a_snoop_pt``, ``snoop_evict``,
``snoop_random`` and ``trap_misaligned`` pass in the Management configuration, ``rv64a`` in
the Application configuration; the 43 D-cache unit tests (``--unit-only --filter dc_``, both
configurations, the two new tests included) pass. Not run on this revision: the other unit
benches and the other top-level tests.

Bus interface: registered grants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule (``doc/units/biu.rst``, "Registered grants"): a port's ``ARREADY``/``AWREADY`` is a
flop, high at the earliest one cycle after its valid; the ID, the busy check and the room
decided in the grant cycle hold at the accept. Checks: the unit bench's requesters fail an
address ready in the first cycle of its valid; a bench phase with the timers off in which the
slave takes AR, AW and W in 10 % of the cycles while every requester presents each request at
once, which must accept an AR and an AW on a port while the master holds one (it counts them:
71 to 77 ARs and 75 to 76 AWs in the Application runs, 26 to 35 and 18 to 19 in Management); the
assertions ``a_ar_acc_onehot``, ``a_aw_acc_onehot``, ``a_ar_no_regrant``, ``a_aw_no_regrant``,
``a_acc_room`` and ``a_acc_distinct`` of ``elm_biu``. No planted bug was caught by the phase
alone (the room bugs below are caught in the random traffic).

Run on the RTL before the change (revision 08f5c53 with the new requester check, a scratch
copy): ``unit:biu_app_1`` fails, first "BIU TB port 3: ARREADY in the first cycle of ARVALID
(cycle 2)", 3,746 such errors in the run.

Planted bugs (deliberate test bugs, each applied to a scratch copy of the tree, never to the
product); the runs name the bench (the back-pressure phase only where stated):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_biu``: a port granted again in its accept cycle           ``a_ar_no_regrant``,
(``port_req_i[p].ar_valid & ~ar_acc_port_q[p]`` ->              ``unit:biu_mgmt_1``, 13,750 ps
``port_req_i[p].ar_valid``)
``elm_biu``: AR room without the accept in progress             ``a_acc_room``, ``unit:biu_app_1``,
(``AddrRoomWidth'(ar_acc_q)`` -> ``AddrRoomWidth'(1'b0)``)      57,896,250 ps, in the random
                                                                traffic (also with the bench
                                                                before the back-pressure phase);
                                                                ``unit:biu_mgmt_1`` passes with
                                                                and without the phase: with 4
                                                                IDs and the write reservation at
                                                                most 3 reads hold IDs, so the
                                                                slice of 3 cannot overflow
``elm_biu``: AW room without the accept in progress             ``a_acc_room``, ``unit:biu_app_1``,
(``AddrRoomWidth'(aw_acc_q)`` -> ``AddrRoomWidth'(1'b0)``)      10,551,250 ps
``elm_biu``: free vector without the IDs being accepted         ``a_alloc_rd_free``
(``& ~acc_taken`` removed)                                      (``elm_biu_table``),
                                                                ``unit:biu_mgmt_1``, 23,750 ps
``elm_biu``: accept index off by one                            ``a_ar_acc_onehot``,
(``ar_acc_idx_q <= ar_gnt_idx;`` ->                             ``unit:biu_mgmt_1``, 13,750 ps
``ar_acc_idx_q <= ar_gnt_idx + 1'b1;``)
``elm_biu``: no write reservation                               ``a_acc_distinct``,
(``ar_id_ok = free_two | ...`` -> ``ar_id_ok = free_any``)      ``unit:biu_mgmt_1``, 88,750 ps
``elm_biu_table``: timers off, revision 9fa8f76                 ``unit:biu_app_1`` (SLVERR 405
(``timer_on = (timeout_i != '0)`` -> ``1'b0``)                  cycles after the handshake, no
                                                                timeout event)
``elm_biu_table``: expiry 40 cycles late, revision 9fa8f76      ``unit:biu_app_1`` (answer 267
(``>= timeout_i`` -> ``>= timeout_i + 40``)                     cycles after the handshake,
                                                                outside [200, 264])
Test input: the back-pressure phase without back-pressure       ``unit:biu_mgmt_1`` ("back-pressure
(``u_slave.ready_pct = 10;`` -> ``= 100;``)                     phase: no AR accepted while the
                                                                master held one", the same for
                                                                AW)
==============================================================  ===============================

Product runs: see ``doc/units/biu.rst`` ("What is built") for the unit bench and the
Management top-level tests. Application benchmarks, ``--top-only --cfg application --filter
bench_``, on revision 08f5c53 (before) and 9fa8f76 (after; the bench files do not enter the
core testbench): ``bench_sort_hash`` 1.908 and 1.989 IPC (137,006 and 131,367 cycles),
``bench_daxpy`` 1.792 and 1.792 cycles per element (7,339 and 7,342 cycles), ``bench_stream``
6.163 and 6.208 bytes per cycle (the listed known failure, band 5.95 to 6.35),
``bench_load_use`` 2.992 and 2.995 cycles, ``bench_branch`` 8 and 8 cycles,
``bench_alu_chain`` 1.044 and 1.036, ``bench_fma_chain`` 3.974 and 3.958 cycles per element.

AMO window request from a flop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The head sequencer raises the AMO's read-write window request from a flop in ``HuWindow``
(``doc/units/lsu.rst``, "The AMO window request"). Assertions of ``elm_lsu_hu``:
``a_win_req_state`` (the request flop equals the decode of the state it replaces in every
cycle) and ``a_window_drained`` (no window request before every older committed store is
written). Test of the case: ``amo_store_drain`` with ``+lsu_case=amo_store_wait`` ("LSU
ordering and device cases").

Planted bugs for these checks (deliberate test bugs, each in a scratch copy of the tree under
the build folder, never in the product):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_lsu_hu``, ``win_req_d``: ``HuWaitAvail, HuCalc, HuCpl``   ``a_win_req_state`` in ``rv64a``
-> ``HuWaitAvail, HuCpl`` (the request falls in the compute     and ``amo_acquire_order``
cycle)                                                          (Management)
``elm_lsu_hu``, HuDrain: ``if (drained) begin`` ->              ``a_window_drained`` in
``if (drained || (kind_q == HkAmo)) begin`` (an AMO requests    ``amo_store_drain``,
its window before the drain ends)                               ``litmus_mp_amo``, ``litmus_sb_amo``
                                                                and ``litmus_lb_amo`` (Management);
                                                                it survives ``rv64a``,
                                                                ``amo_acquire_order``,
                                                                ``snoop_lrsc``, ``snoop_random`` and
                                                                ``race_snoop_refill_agent``
==============================================================  ===============================

Run on this revision (Verilator 5.052, this testbench, the runner's seeds): ``make lint`` and
``make elab`` pass in both configurations. Management, all passing: ``rv64a``,
``amo_acquire_order``, ``amo_store_drain`` (2,689 ``amo_store_wait`` cycles), ``snoop_random``,
``snoop_lrsc``, ``snoop_lrsc_cause``, the nine ``litmus_*``, ``race_snoop_refill``,
``race_snoop_refill_agent``, ``race_walk_squash``, ``race_flush_ecc``, ``race_mis_fault``,
``race_irq_device`` and ``race_irq_device_mei``; the D-cache unit bench's 39 ``dc_*`` tests
(``--unit-only --filter dc_``, both configurations; the bench drives ``amo_window_i`` itself and
has no head sequencer). Application, all passing: ``rv64a``, ``amo_acquire_order``,
``amo_store_drain`` (2,751 cycles), ``snoop_lrsc``, ``snoop_lrsc_cause``, ``first_lr``,
``first_amoor`` and ``first_amoadd``; the benchmarks (``--filter bench_``): ``bench_load_use``
2.992 cycles, ``bench_branch`` 8, ``bench_daxpy`` 1.792 cycles per element, ``bench_alu_chain``
1.044, ``bench_fma_chain`` 3.974, ``bench_sort_hash`` 1.908 IPC (137,006 cycles), all passing, and
``bench_stream`` 6.163 bytes per cycle, its listed known failure. Not run with this revision: the
other top-level tests of both configurations (``race_sfence_ad`` among them); the whole core was
not synthesized or timed.

Registered fence check of the DC2 completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FENCE check of a DC2 completion is made in DC1 and registered (``doc/units/lsu.rst``,
"FENCE"). Assertions of its argument: ``a_fence_dc1_holds`` (``elm_lsu``: a fence that
completes in DC2 on the registered DC1 answer is satisfied by a recomputation with the state of
its DC2 cycle), ``a_fence_loads_allocated`` (``elm_lsu``: every LQ entry from the LQ head to a
DC1 fence's first younger load is live) and ``a_done_kept`` (``elm_lsu_lq``: a load leaves
``LqDone`` only with its entry).

Planted bugs (deliberate test bugs, each in a scratch copy of the tree and enabled by a plusarg
of that copy, never in the product), Management configuration, ``run_tests.py --top-only --cfg
management`` with the copies' list:

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_lsu``, ``fence_ok_dc1``:                                  ``a_fence_dc1_holds`` in
``fence_ok(s1_q[p].sq_idx, s1_q[p].rob)`` ->                    ``litmus_mp_fence`` and
``(sq_empty || fence_ok(...))`` (the DC1 check ignores the LQ   ``rand_fence_a``; ``fence_sq_full``
while the SQ is empty)                                          passes
``elm_lsu_lq``, ``entry_next``: a new case item                 ``a_done_kept`` in ``rand_fence_a``;
``LqDone: if (dc_status_i.mshr_avail) state_d[e] = LqReady;``   ``a_fence_dc1_holds`` in
(a done load goes back to ``LqReady``)                          ``litmus_mp_fence``;
                                                                ``fence_sq_full`` passes
``elm_lsu_lq``, ``entry_next``: ``valid_d[...] = 1'b1;`` ->     not caught by
``valid_d[...] = (s != 1);`` (a load in dispatch slot 1 gets    ``a_fence_loads_allocated``:
no live entry)                                                  ``rand_fence_a`` stops at
                                                                ``a_retire_done``,
                                                                ``litmus_mp_fence`` at the
                                                                retirement time-out
``elm_lsu_lq``, ``alloc_slots``: ``killed[e]`` also on a        not caught by
correct resolution of a branch in the entry's mask              ``a_fence_loads_allocated``:
                                                                ``rand_fence_a`` stops at
                                                                ``a_retire_done``,
                                                                ``litmus_*_fence`` at the retirement
                                                                time-out
``elm_lsu_ag``: a fence's ROB index recorded 8, then 12         not caught by
entries younger than its own                                    ``a_fence_loads_allocated`` (its
(``ag_o[p].rob = iss.uop.rob_idx`` -> ``rob_idx + 8``, then     earlier, dispatch-order form):
``(rob_idx + 12) % rob_entries`` for fences)                    ``rand_fence_a`` stops at the ROB's
                                                                ``a_cpl_valid_entry``,
                                                                ``litmus_mp_fence`` and
                                                                ``fence_sq_full`` at the retirement
                                                                time-out
==============================================================  ===============================

The last row was a plant for an earlier form of ``a_fence_loads_allocated`` (no load older than
a DC1 fence is dispatched in the cycle of its check); no load was dispatched within 12 ROB
entries of a fence in its DC1 cycle, so it never fired, and it was replaced by the LQ form
above, which reads the state the DC1 check reads. The LQ form was not shown to fire either: in
the two plants that lose LQ entries the lost loads retired (``a_retire_done``) or the program
hung before a fence reached DC1 with one of them in its range. A print in a further copy (the
kill plant, ``rand_fence_a``) showed the check evaluated in 21 fence DC1 cycles before that
failure, each with zero or one older entry in its range, all live; ``a_fence_loads_allocated``
stays a check that no run has seen fail.

Runs of the product (this revision), the runner of ``make test`` with a list of the lines of
``dv/tests/top.list`` named below: Management ``rv64a``, ``amo_acquire_order``,
``rand_alu_mem_a``, ``sv39_sfence``, ``sv39_sfence_asid``, ``litmus_mp_*``, ``litmus_sb_*``,
``litmus_lb_*``, ``fence_sq_full``, ``rand_fence_a``, ``fencei_irq_sweep``,
``fencei_irq_sweep_snoop``: 18 passed, 0 failed (also with the earlier form of
``a_fence_loads_allocated``). Application, the same and ``race_sfence_ad``: 19 passed, 0 failed
(20 with ``bench_sort_hash`` in the run with the earlier form). ``bench_sort_hash``
(Application): 1.908 IPC, 261,349 instructions in 137,006 cycles, before the change (a scratch
copy of the revision before it) and after it (the run with the earlier form of
``a_fence_loads_allocated``; the logic is the same); target at least 1.6. Out-of-context timing
of ``elm_lsu`` in the Application configuration (the reference flow's synthesis with
``syn/pnr.mk``, 203,193 cells, flat; OpenROAD, slow corner, ideal clock, no wires,
``syn/elm_unit.sdc``): register to ``fence_ok_s2_q`` 1.49 ns (+923 ps; from the LQ head register
through the oldest-pending encoder), register to ``fq_ok_q`` 1.50 ns (+916 ps),
``fence_ok_s2_q`` to ``mem_cpl_o`` 0.59 ns. The worst path from the LQ head register to
``mem_cpl_o``: 1.66 ns on the revision before (the same flow, 202,136 cells; not traced cell by
cell to the fence check), 1.39 ns after, where it selects the head entry's virtual address for a
completion's address fields through a 16-buffer fan-out tree of the head register, and no fence
check. The whole core has not been synthesized with this change, so the commit unit's
Application path is not re-timed.

Issue unit: dispatch from the busy tables' registered state
-----------------------------------------------------------

Rules (``doc/units/issue.rst``, "Dispatch and the busy tables"): dispatch reads the busy
tables' flops; a source's kept part (with the dispatch cycle's cancels) is written into the
entry and its taken part (the dispatch cycle's wakeups) is registered per allocation slot and
ORed in the next cycle; the branch kill acts after routing. The selection must not change
cycle for cycle: the issue unit bench (``dv/unit/issue``) and the top-level benchmarks' cycle
counts are compared before and after. Assertions: ``a_dis_wake_ready`` (a source woken in its dispatch cycle is ready in the entry's
first cycle; the hit is written out apart from ``src_next``) and ``a_first_state`` (the
entry's state in its first cycle equals ``src_next`` of the table's state with the dispatch
cycle's wakeups and cancels) per allocation slot and source, and ``a_wr_slot_onehot`` per entry
(``elm_iq_src``); ``a_kill_suffix`` per pair of valid dispatch slots and ``a_alloc_count`` (as
many allocation slots per queue as surviving slots) in ``elm_issue_dispatch``. The queues'
``a_alloc_contig`` (``elm_iq_age``, ``elm_iq_mem``) keep the allocation slots contiguous.

Planted bugs (deliberate test bugs, each one change in a scratch copy of the tree under the
build folder, never in the product), Management issue bench (``BUILD_DIR=build/issue-dispatch
python3 dv/scripts/run_tests.py --unit-only --filter NAME`` in the copy); the first failure of
each run, with the bench's time stamp (10 units per cycle):

- ``elm_iq_src``, the slot's registered wakeups not ORed in: ``src_cur[e][s] =
  src_state_t'(src_cur[e][s] | take_q[a][s]);`` -> ``src_cur[e][s] = src_cur[e][s];``.
  Caught by ``a_dis_wake_ready``, ``unit:iq_mgmt_rand_1`` at [325].
- ``elm_iq_src``, the kept part without the cancels: ``NoWake, cancel_i);`` -> ``NoWake,
  '0);`` in ``alloc_keep``. Caught by ``a_first_state``, ``unit:iq_mgmt_rand_2`` at [2955].
- ``elm_iq_src``, every slot marked as the writer of an entry: ``wr_slot_d[alloc_idx_i[a]][a]
  = 1'b1;`` -> ``wr_slot_d[alloc_idx_i[a]] = '1;``. Caught by ``a_wr_slot_onehot``,
  ``unit:iq_mgmt_rand_1`` at [315].
- Test input (``iq_tb_gen``), a younger slot without the older slots' branches: ``if
  (r.is_branch) mask[r.uop.br_tag] = 1'b1;`` -> ``mask = r.is_branch ? (br_mask_t'(1) <<
  r.uop.br_tag) : '0;``. Caught by ``a_kill_suffix``, ``unit:iq_mgmt_rand_2`` at [1205].
- ``elm_issue_dispatch``, integer allocation valid without the branch kill: ``&&
  !br_killed(int_route_uop[k].br_mask, br_update_i)`` removed. Caught by ``a_alloc_count``,
  ``unit:iq_mgmt_rand_2`` at [1175].
- ``elm_issue_dispatch``, memory routing by dispatch slot: ``mem_route_valid[n_mem] = 1'b1;``
  -> ``mem_route_valid[i] = 1'b1;``. Caught by ``a_alloc_contig`` of ``elm_iq_mem``,
  ``unit:iq_mgmt_rand_1`` at [315].

The bench stops at the first assertion, so each item names the first check that failed; the
runs do not show whether the bench's own checks would have caught the same bug.

Product runs with the change (the figures before are of the revision it starts from):
``make lint`` and ``make elab`` pass; the issue unit bench, six tests, passes in both
configurations; the 13 top-level tests named in ``doc/units/issue.rst`` ("What is built") pass
in both configurations (24 runs) with the same cycle counts before and after.

Registered ROB-head flags of the LSU
------------------------------------

The LSU's decisions at the ROB head read registered per-entry flags of the LQ and SQ
(``doc/units/lsu.rst``, "ROB-head flags"), and the last pipe's VA read port a registered entry
and offset. Assertions: ``a_head_rob_flag`` (``elm_lsu_lq``), ``a_hd_rob_flag``
(``elm_lsu_sq``), ``a_nonspec_flag`` (``elm_lsu_ag``), ``a_xl_nonspec_flag``,
``a_va_last_dc2`` and ``a_va_last_head`` (``elm_lsu``).

Planted bugs (deliberate test bugs, in one scratch copy of the tree, each enabled by a plusarg
of that copy, never in the product; ``elm_iq_head_flag``'s own ``a_head_flag`` was removed from
the copy, so that only the new assertions check the flags), Management configuration,
``run_tests.py --top-only --cfg management`` with a list of the lines of ``rand_traps``,
``rv64a``, ``dev_read_once``, ``mmu_sv39_user``, ``sv39_ad`` and ``sv39_misaligned`` plus the
plusarg (the last two bugs: ``rand_alu_mem_a``, ``sv39_misaligned``, ``dev_read_once``, and
``rv64a`` for the first of the two). First failure, at the time stamp printed (2,500 ps per cycle):

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_lsu_lq``, ``u_rob_head``: ``.alloc_valid_i (alloc)`` ->   ``a_head_rob_flag`` in
``.alloc_valid_i ('0)`` (an entry allocated in the cycle keeps  ``rand_traps`` [1253751],
the flag of its old ROB index)                                  ``rv64a`` [1076251],
                                                                ``dev_read_once`` [152941251],
                                                                ``mmu_sv39_user`` [2108751],
                                                                ``sv39_ad`` [221828751],
                                                                ``sv39_misaligned``
                                                                [2470298751]
``elm_lsu_lq``, ``u_rob_head``:                                 ``a_head_rob_flag`` in
``.head_idx_next_i (head_idx_next_i)`` ->                       ``rand_traps`` [1043751],
``.head_idx_next_i (head_idx_i)`` (the flag one cycle late)     ``dev_read_once`` [15808751],
                                                                ``mmu_sv39_user`` [1581251],
                                                                ``sv39_ad`` [218388751],
                                                                ``sv39_misaligned``
                                                                [216991251]; ``a_nonspec_flag``
                                                                first in ``rv64a`` [2001251]
``elm_lsu_sq``, ``u_rob_head``:                                 ``a_hd_rob_flag`` in all six:
``.head_idx_next_i (head_idx_next_i)`` ->                       ``rand_traps`` [901251],
``.head_idx_next_i (head_idx_i)``
                                                                ``rv64a`` [458751],
                                                                ``dev_read_once`` [311251],
                                                                ``mmu_sv39_user`` [616251],
                                                                ``sv39_ad`` [331251],
                                                                ``sv39_misaligned`` [296251]
``elm_lsu_sq``, ``u_rob_head``: ``.alloc_valid_i (alloc)`` ->   ``a_hd_rob_flag`` in
``.alloc_valid_i ('0)``                                         ``dev_read_once`` [8338751],
                                                                ``mmu_sv39_user`` [771251],
                                                                ``sv39_ad`` [219108751],
                                                                ``sv39_misaligned``
                                                                [217726251]; ``rand_traps`` and
                                                                ``rv64a`` pass
``elm_lsu_ag``, ``ag_dtlb``: ``if (uses_lq(...))`` ->           ``a_nonspec_flag`` in all six:
``if (1'b1 || uses_lq(...))`` (the LQ flag for stores, SC       ``rand_traps`` [851251],
and AMOs too)                                                   ``rv64a`` [516251],
                                                                ``dev_read_once`` [8316251],
                                                                ``mmu_sv39_user`` [743751],
                                                                ``sv39_ad`` [219871251],
                                                                ``sv39_misaligned``
                                                                [215383751]
``elm_lsu``, ``xl_replay``: ``nonspec = lq_ent_rob_head[e]``    ``a_xl_nonspec_flag`` in
-> ``nonspec = 1'b0`` (a translated replay never at the head)   ``mmu_sv39_user`` [1723751],
                                                                ``sv39_ad`` [222908751],
                                                                ``sv39_misaligned``
                                                                [2473088751]; ``rand_traps``,
                                                                ``rv64a`` and ``dev_read_once``
                                                                (no translated replay) pass
``elm_lsu``: ``s2_vld_d[Last] || hu_busy || hu_ld_take`` ->     ``a_va_last_dc2`` in
``hu_busy || hu_ld_take`` (``va_last_en``: the port not         ``rand_alu_mem_a`` [283751],
loaded with the DC2 payload's entry)                            ``rv64a`` [296251],
                                                                ``sv39_misaligned`` [313751],
                                                                ``dev_read_once`` [228751]
``elm_lsu``: ``s2_vld_d[Last] || hu_busy || hu_ld_take`` ->     ``a_va_last_head`` in
``s2_vld_d[Last]`` (``va_last_en``: the port not loaded         ``dev_read_once`` [15568751],
with the LQ head's entry)                                       ``sv39_misaligned``
                                                                [2483226251];
                                                                ``rand_alu_mem_a`` (no crossing
                                                                load) passes
==============================================================  ===============================

Runs of the product (this revision and the revision before it, fea3651, in a scratch copy),
the runner of ``make test`` with a list of the lines of ``dv/tests/top.list`` named here, both
configurations: ``rv64a``, ``amo_acquire_order``, ``amo_store_drain``, ``fence_branch_reuse``,
``litmus_mp_fence``, ``litmus_sb_amo``, ``irq_dev_load``, ``dev_squash``, ``dev_read_once``,
``race_irq_device``, ``race_irq_device_mei``, ``rand_alu_mem_a``, ``rand_traps``,
``bench_sort_hash`` and ``bench_stream`` (Application only), ``bench_load_use``,
``snoop_random``, ``fault_lost_walk``: 33 passed, 0 failed, 1 known failure (``bench_stream``)
on both revisions. The 34 logs of the two revisions are the same line for line apart from the
simulator's CPU-time line (cycles, retired instructions, traps, ordering violations, snoop and
race counters, figures). Figures, before and after: ``bench_sort_hash`` 1.989 IPC (261,349
instructions in 131,367 cycles), ``bench_load_use`` 2.995 cycles per load (Management 2.999),
``bench_stream`` 6.208 bytes per cycle (65,536 bytes in 10,557 cycles; the listed known
failure).

Out-of-context timing, Application configuration, revision fea3651 (before, a scratch copy)
and this revision (after). Synthesis: the command of ``doc/architecture.rst`` ("Cell budget")
with ``ELM_CFG_ID=0 ELM_UNIT=elm_lsu NUM_CORES=2`` (``synth_stat.txt``: 205,654 and 204,370
cells, 15,397 and 15,470 flops; 53 and 30 minutes). Timing:
``openroad -no_init -exit`` of a script that reads the slow-corner Liberty files and LEF as
``syn/sta.tcl`` does (``read_liberty``; ``read_lef`` of the technology, the R cell LEF and the
macros' LEF), ``read_verilog`` of the
flow's ``1_2_yosys.v``, ``link_design elm_lsu``, ``read_sdc syn/elm_unit.sdc``,
``set_false_path -from [get_ports rst_ni]``, then ``report_checks -path_delay max -from FROM
-to TO`` per row (FROM: ``[all_registers -clock_pins]``, the cells of a register, or ports;
TO: ``[all_registers -data_pins]`` or ports). Ideal clock, no wires. Slack in picoseconds
(output budget 1,200 ps after a register, pass-through budget 250 ps):

============================================  ==========  ==========  =========================
From -> to                                    Before      After       Worst path (after)
============================================  ==========  ==========  =========================
any register -> any register                  +906.9      +926.7      ``s1_xl_q`` to the
                                                                      forwarding select
any register -> any output                    -337.9      -312.4      ``s1_xl_q`` to
                                                                      ``ev_snoop_o``
any register -> ``mem_cpl_o``                 -256.4      -238.2      SQ head to the deferred
                                                                      store value
LQ ``head_q`` -> ``mem_cpl_o``                -256.4      no path     (before: 17 buffers, the
                                                                      head entry's VA select,
                                                                      ``tval``/``mem_addr``)
``va_last_idx_q`` -> ``mem_cpl_o``            (none)      +548.4      VA select to ``tval``
``commit_i.head_idx`` -> any output           -358.5      no path     (before: the device-load
                                                                      compare to
                                                                      ``dev_req_o``)
``commit_i.head_idx`` -> any register         +418.1      +358.1      FENCE age check to
                                                                      ``fq_ok_q``
``commit_i.head_idx_next`` -> any register    (none)      +709.1      LQ flag flop
``commit_i.head_valid`` -> any output         -155.1      -149.5      to ``dev_req_o``
LQ ``head_q`` -> ``dev_req_o``                -201.1      -223.0      head entry's address and
                                                                      size select
SQ ``head_q`` -> ``mem_cpl_o``                -182.7      -238.2      deferred store value
any register -> ``dtlb_req_o``                -145.4      -263.3      AG internal-slot choice
                                                                      to the lookup's access
                                                                      field
worst of every path group                     -1247.7     -1248.5     ``ad_lock_valid_i`` to
                                                                      ``ev_snoop_o``
============================================  ==========  ==========  =========================

The last four rows are logic this change does not alter; their differences are between the two
mappings (ABC's choices on a flat netlist of 200,000 cells), not the design. The whole core was
not synthesized with this change; ``make sta SYN_CFG_ID=0`` of it was not run.

Issue unit: the branch kill after the select
--------------------------------------------

Rules (``doc/units/issue.rst``, "Branch kill after the select"): no queue's request has a term
of the branch update (nor, in the memory queue, of the load cancel or the flush); a grant whose
entry the update kills is cleared at the RF-stage register's input and never reaches a unit; a
killed grant's select-time wakeup reaches no live consumer; the busy tables mark a killed
dispatch slot's destination busy. Assertions: ``a_killed_grant_dropped`` per port in
``elm_iq_age`` and ``elm_iq_mem`` (the granted entry's mask, read apart from the kill bits the
select uses, names the killed branch: the RF register stays empty in the next cycle) and
``a_killed_wake_dead`` per ALU in ``elm_issue`` (the integer queue's select-time wakeup of a
killed grant names no source of a valid, unkilled entry of the three queues and no source of a
surviving allocation slot that takes the dispatch cycle's wakeups; integer register 0
excepted). The bench's own checks stay as they were: no killed micro-op issued, every clean
select cycle against the select rules (cycles near a mispredict, a flush or a load cancel are
not checked there), every operand against the reference model.

Planted bugs (deliberate test bugs, each one change, or two where a second takes an older check
out of the way, in a scratch copy of the tree under the build folder, never in the product),
Management issue bench (``BUILD_DIR=build/issue-select python3 dv/scripts/run_tests.py
--unit-only --filter iq_mgmt_rand`` in the copy; the last one with ``--filter iq_``, both
configurations); the first failure of each run, with the bench's time stamp (10 units per
cycle):

- ``elm_iq_age``, the killed grant not cleared: ``&& !sel_brk[p]`` removed from
  ``rf_valid_d``. Caught by ``a_rf_entry_live`` (RF micro-op without its entry),
  ``iq_mgmt_rand_2`` at [1215] and ``iq_mgmt_rand_1`` at [2555]. With ``a_rf_entry_live``'s
  antecedent also set to 0 in the copy: caught by ``a_killed_grant_dropped`` at the same
  times.
- ``elm_iq_mem``, neither the kill nor the cancel after the select: ``!sel_drop[p] &&`` removed
  from ``rf_valid_d``. Caught by the bench (a store selected before its sources were
  available, ``iq_mgmt_rand_1`` cycle 220) and by ``a_rf_issued`` (``iq_mgmt_rand_2`` at
  [3365]). With the cancel kept (only the kill removed) and ``a_rf_issued``'s antecedent set
  to 0: caught by ``a_killed_grant_dropped`` of ``elm_iq_mem``, ``iq_mgmt_rand_2`` at [3365]
  and ``iq_mgmt_rand_1`` at [2555].
- ``elm_iq_mem``, entries allocated with an empty branch mask: ``mask_d[alloc_idx[a]] =
  alloc_uop_i[a].br_mask;`` -> ``= '0;``. Caught by the bench (payload fields differ from the
  dispatched micro-op, ``iq_mgmt_rand_1`` cycle 49; memory-queue free count 1 instead of 3,
  ``iq_mgmt_rand_2`` cycle 118); ``a_killed_wake_dead`` did not fire first.
- Test input (``iq_tb_gen``), a group's micro-ops without the masks of branches dispatched in
  earlier groups: ``br_mask_t mask = rf.tags_used;`` -> ``br_mask_t mask = '0;`` (a consumer
  outlives its killed producer). Caught by ``a_killed_wake_dead``, ``iq_mgmt_rand_2`` at
  [18845]; in the other three random tests the bench's checks came first (an operand differing
  from the reference model in both Application tests, no issue for 400 cycles in
  ``iq_mgmt_rand_1``).

Product runs (revision before: the merge the branch starts from): ``make lint`` and ``make
elab`` pass; the issue unit bench, six tests, passes in both configurations; the 14 top-level
tests of ``doc/units/issue.rst`` ("What is built", Branch kill after the select) pass in both
configurations (26 runs) before and after, with the figures and cycle counts given there; the
slot counts there come from a scratch copy with counters, not from the product. Out-of-context
synthesis and timing of ``elm_issue`` ran for the Application configuration only (figures in
the same section); the Management configuration and the whole core were not synthesized with
the change. The rest of ``make test`` was not run.

Commit unit bench
-----------------

``dv/unit/commit`` (tops ``tb_elm_commit``, Application, and ``tb_elm_commit_mgmt``, Management;
``tests.list``) drives ``elm_commit`` alone, with the ROB, CSR file, trap selection, counters and
PMP registers it instantiates, and checks it in every cycle against the reference model of
``cm_tb_pkg``, written from ``doc/units/commit.rst``, ``doc/registers.rst``, ``doc/units/mmu.rst``
("Control and SFENCE.VMA") and the RISC-V privileged specification (trap entry, delegation,
MRET/SRET, mstatus/sstatus, counter enables), not from the RTL. ``cm_tb_csr`` holds every CSR of
``doc/registers.rst``, ``menvcfg`` among them: access checks (no such CSR, privilege below
``addr[9:8]``, write to a read-only address, FP CSR with FS = Off, counter enables from S and U,
satp with TVM), read values, the write rules of every field (MPP 2 to U,
medeleg/mideleg/mie/mcountinhibit masks, xtvec bit 1, xepc bit 0, satp modes, mhpmevent above 11 to
0, PMP lock, TOR lock and W without R, the software bits of mip in a read-modify-write), FS Dirty on
FP CSR writes and FP retirements, trap entry with delegation, MRET, SRET, the interrupt choice (M
level before S level; MEI, MSI, MTI, SEI, SSI, STI, 16; delegation and mie/sie, MIE/SIE gating), and
mcycle, minstret and the eight event counters. ``cm_tb_ref`` holds the ROB (head, tail, count modulo
the size, entries, completion visibility) and the head sequencing of ``doc/units/commit.rst``.
``cm_tb_gen`` plays rename (dispatch against ``rob_free_o``, index = tail + slot), the execution
units (completions on the ports of the configuration; branches and CSR accesses on ALU 0, a CSR
access only in a cycle after the head permission was seen for it), the LSU's ``sq_drained_i``, the
six interrupt lines, ``bus_err_irq_i``, ``time_i`` and the event pulses.

Checked in every cycle: ``retire_o`` (count, rd_type, rd, pdst, stale_pdst of each slot),
``lsu_o.ld_count`` and ``st_valid``, ``lsu_o.head_idx`` and ``head_valid`` (equal to the previous
cycle's ``head_*_next``; low with an empty ROB; high with a head and no interrupt pending in the two
cycles before), ``rob_tail_o``, ``rob_free_o``, ``flush_o`` with ``redirect_o`` (target,
``from_branch``, ``cf_kind``, ``taken``) and ``ic_invalidate_o``, ``dc_clean_o``, ``sfence_o``,
``wfi_o``, ``mmu_ctrl_o`` (privilege, MPRV, MPP, SUM, MXR, ADUE, satp fields, the 16 PMP regions),
``frm_o``, ``fp_enabled_o``, ``hw_err_ack_o`` and ``safe_csr_req_o`` (never), ``trace_o`` of every
retirement and trap (pc, instruction, privilege, trap, interrupt, cause, tval, destination and
value, memory fields), and ``csr_rsp_o`` (illegal, and every known bit of the old value) in every
access cycle. Timing the model takes from the specification: a completion in cycle c is seen by the
head in c + 1, an excepting one in c + 2; an entry dispatched done (IqNone, decode exception) in
c + 1; ``retire_o`` is combinational; a head event of cycle t gives ``flush_o`` and ``redirect_o``
in t + 1, which ignores dispatch, completions and branch updates; the trace follows by one cycle;
the interrupt of cycle t is chosen from the CSR state of t - 1 and the lines of t - 2, and must be
taken in t whenever the head is interruptible (an incomplete load only under the head hold, an
incomplete store or an at-head SFENCE.VMA only if it never had the permission, a CSR access until
it has written), and never otherwise; a read of mip sees the lines of t - 1; a counter write
replaces that cycle's count; events count one cycle after their pulse; ``dc_clean_o`` rises in the
cycle after a FENCE.I is ready at the head; ``sfence_o`` comes in the cycle after the SFENCE.VMA
retires (``doc/units/mmu.rst``), with ``rs1_nz``/``rs2_nz`` from its register fields.

A run: reset (random initial state, ``+verilator+rand+reset+2``), a throughput phase of
independent single-cycle operations (as many ALU and load operations per group as the
configuration has ALU and address-pipe completion ports; mie = 0 after reset, so no interrupt),
in which 300 measured cycles must retire ``retire_width`` per cycle; an init sequence, one CSR
access at a time (reads of the reset values, the illegal fflags read with FS = Off, then writes of
every register without a reset value and of mstatus, mie, medeleg, mideleg and the counter
enables); random traffic (every micro-op kind, completion latencies 1 to 40 cycles, exceptions,
refetches, mispredicts with exception completions of the killed path in flight, slots driven in
the mispredict and flush cycles that must be ignored, completion stalls that fill the ROB,
``sq_drained_i`` low phases, line bursts, bus-error pulses, interrupt lines raised at an
incomplete store that had the permission and at a waiting WFI); a reset asserted between two
edges in the middle of traffic, the same again, and a final drain. Each test prints its cover
counters (``commit bench: cover``); each must be nonzero, and in the ``_long`` tests also every
interrupt cause (1, 3, 5, 7, 9, 11, 16), every exception cause the bench raises (1-9, 11, 12, 13,
15), an interrupt held back by an incomplete store and a counter read enabled in S but not in U.

Where the documents leave a choice open, the bench takes: SFENCE.VMA is interruptible unless its
payload has ``at_head`` and it had the permission (decode sends it to the integer queue with
``at_head``, ``doc/units/decode_rename.rst``, and ``doc/units/commit.rst`` counts it among the
at-head micro-ops; the bench also sends it without ``at_head``, which decode never does);
``sfence_o`` as ``doc/units/mmu.rst`` and ``doc/units/commit.rst`` give it; ``menvcfg`` as
``doc/units/mmu.rst`` and ``doc/registers.rst`` give it; ``dc_clean_o`` is not compared in the cycle
after a ready FENCE.I leaves the head ("until the cycle after the head changes"); writes of fflags
and frm set FS = Dirty (the privileged specification; ``doc/registers.rst`` says it of fcsr only).
Not exercised, because the documents do not fix the outcome: a write of 1 to mip bit 16, mhpmevent
values above 15, the addresses pmpcfg4-15 and pmpaddr16-63, and a CSR access in the cycle in which
an interrupt is taken.

Not driven or not checked: ``hw_err_i``, ``halt_i``, the custom CSR window 0x7C0-0x7FF and
``safe_csr_rsp_i``, device loads (``dev_ld``) and ``dev_start_i``, AMO/LR/SC, ``sfence_ops_i``
values (``sfence_o.vaddr``/``asid``), ``mmu_flush_o`` (no document specifies it),
``redirect_o.bp_meta``, ``head_valid`` low under the head hold beyond the rules above.

Run (``BUILD_DIR=build/commit-bench python3 dv/scripts/run_tests.py -j 2 --unit-only --filter cm_``,
Verilator 5.052, as ``make test`` builds and runs unit benches): 10 passed, 0 failed, 2 known
failures (``cm_app_race`` and ``cm_mgmt_race``, listed then; both pass since, below, and neither is
in ``dv/tests/known_fail.list``). Retire throughput (the throughput phase, 300 measured cycles,
counted on ``retire_o``): 4.000 per cycle in every Application test, 2.000 in every Management test
(targets 4 and 2). Random traffic, 100,000 cycles (``_long``: 400,000) each: ``cm_app_1`` 14,698
retired, 2,782 traps (228 interrupts, 2,185 to S), 1,618 CSR accesses (1,007 illegal);
``cm_app_csr`` 3,978 CSR accesses; ``cm_app_exc`` 406 interrupts, 2,065 exceptions; ``cm_app_long``
46,815 retired, 10,687 traps, every cover counter of level 2 nonzero; ``cm_mgmt_1`` 12,861 retired,
2,484 traps (294 interrupts); ``cm_mgmt_long`` 43,920 retired, 10,752 traps, every level-2 counter
nonzero; the other tests alike (each log's ``commit bench:`` lines). The traffic is trap-heavy:
about one retirement in seven cycles, most cycles spent refilling after flushes and in completion
stalls; full-width groups outside the throughput phase are counted, not measured. ``cm_app_race``
and ``cm_mgmt_race`` (``+irq_race=2``: an illegal CSR write made in the cycle before an interrupt
can be taken) first stopped on ``elm_commit``'s assertion ``a_irq_fresh``
(``[17005] %Error: elm_commit.sv:813: Assertion failed in tb_elm_commit.u_commit.a_irq_fresh``;
Management at 159015 ns): the assertion counted an illegal CSR write, which changes no state, as a
CSR state change, while the design took the interrupt in the cycle the model expects. The assertion
now leaves out writes answered illegal, and both tests pass. The other tests run with
``+irq_race=0``, which leaves that case out.

Planted bugs, each in a copy of ``rtl/`` under ``build/commit-bench/planted`` (never in the
product), built without ``--assert`` so that the RTL's own assertions (which stop several of them
first when on) do not hide the bench's checks, run on seed 1 (2 where named) with ``+irq_race=0
+cover=0``; the check named is the bench's first failing one. They ran on the bench revisions of
this branch as it grew (checks were added and the stimulus widened, none taken away); the first ten
were run again on the final bench with the same first failing check, the others were not (the
machine's load).

- retire: two stores in a group, ``rtl/commit/elm_commit.sv``: ``|| (slot[k].payload.is_store &&
  store_seen)) begin`` -> ``) begin`` (App): retire_o count (a second store retired in a group).
- retire: a younger slot retires undone, ``rtl/commit/elm_commit.sv``: ``!slot[k].done`` ->
  ``(!slot[k].done && (k == 0))`` (Mgmt): retire_o count.
- FENCE.I retires without sq_drained_i, ``rtl/commit/elm_commit.sv``: ``(sq_drained_i && dc_clean_q)
  ? EvFenceI`` -> ``dc_clean_q ? EvFenceI`` (Mgmt): retire_o (FENCE.I retired while waiting).
- EBREAK tval 0, ``rtl/commit/elm_commit.sv``: ``ExcBreakpoint: exc_tval = slot[0].payload.pc`` ->
  ``'0`` (Mgmt): trace_o tval of the trap.
- trace privilege always M, ``rtl/commit/elm_commit.sv``: ``trace_d[k].priv = priv`` -> ``PrivM``
  (Mgmt): trace_o priv.
- incomplete memory head always interruptible, ``rtl/commit/elm_commit.sv``: ``&&
  (!(slot[0].payload.is_mem && !slot[0].done) || ld_head_quiet)`` -> ``&& 1'b1`` (Mgmt): flush_o
  (interrupt at a load that had the permission, no hold).
- exceptions delegated from M, ``rtl/commit/elm_trap.sv``: ``(priv_i != PrivM) && !exc_cause_i[4]``
  -> ``!exc_cause_i[4]`` (Mgmt): redirect_o target (stvec for mtvec).
- MSI and MTI priority swapped, ``rtl/commit/elm_trap.sv``: ``IrqMTimer``/``IrqMSoft`` order swapped
  in ``PrioOrder`` (Mgmt, +irq_pm=30): trace_o cause (7 for 3).
- S interrupts ignore SIE in S, ``rtl/commit/elm_trap.sv``: ``((priv_i == PrivS) && mstatus_sie_i)``
  -> ``(priv_i == PrivS)`` (Mgmt, +irq_pm=30): flush_o (interrupt the model does not take).
- vectored offset 2 x cause, ``rtl/commit/elm_trap.sv``: ``{..., irq_cause_o, 2'b00}`` -> ``{...,
  irq_cause_o, 1'b0}`` (Mgmt): redirect_o target.
- MRET keeps MPIE, ``rtl/commit/elm_csr.sv``: ``mstatus_d.mpie = 1'b1;`` removed from the MRET
  update (Mgmt): csr_rsp rdata of mstatus.
- SRET keeps SPP, ``rtl/commit/elm_csr.sv``: ``mstatus_d.spp = 1'b0;`` removed from the SRET update
  (Mgmt): csr_rsp rdata of mstatus.
- MPP 2 becomes S, ``rtl/commit/elm_csr.sv``: ``(p == 2'b10) ? PrivU`` -> ``? PrivS`` (Mgmt, seed
  2): mmu_ctrl_o mpp.
- medeleg bit 11 writable, ``rtl/commit/elm_csr.sv``: ``16'hB3FE`` -> ``16'hBBFE`` (Mgmt): csr_rsp
  rdata of medeleg.
- write to a read-only CSR legal, ``rtl/commit/elm_csr.sv``: ``if (csr_req_i.write && (addr[11:10]
  == 2'b11))`` -> ``if (1'b0 && ...)`` (Mgmt): csr_rsp illegal.
- U counters ignore scounteren, ``rtl/commit/elm_csr.sv``: ``&& ((priv_q == PrivS) ||
  scounteren_q[addr[4:0]])`` removed (Mgmt, seed 2): csr_rsp illegal (cycle read in U).
- S reaches M CSRs, ``rtl/commit/elm_csr.sv``: ``priv_ok = (priv_q >= priv_e'(addr[9:8]))`` -> ``...
  || (priv_q == PrivS)`` (Mgmt): csr_rsp illegal (mhartid from S).
- MSIP line read unregistered, ``rtl/commit/elm_csr.sv``: ``mip_rd[3] = irq_lines_q[LineMSoft]`` ->
  ``irq_m_soft_i`` (Mgmt, +irq_pm=30): trace_o (interrupt a cycle early).
- STIP software bit not read, ``rtl/commit/elm_csr.sv``: ``stip_sw_q | irq_lines_q[LineSTimer]`` ->
  ``irq_lines_q[LineSTimer]`` (Mgmt, +csr_w=40): csr_rsp rdata of mip.
- FS not Dirty on FP retirement, ``rtl/commit/elm_csr.sv``: ``if (fs_dirty_i)`` -> ``if (1'b0)``
  (Mgmt, +csr_w=40): csr_rsp rdata of sstatus (SD, FS).
- satp takes any mode, ``rtl/commit/elm_csr.sv``: ``if (wval[63:60] == SatpBare || wval[63:60] ==
  SatpSv39)`` -> ``if (1'b1)`` (Mgmt, +csr_w=40): mmu_ctrl_o satp fields.
- fp_enabled_o only when Dirty, ``rtl/commit/elm_csr.sv``: ``(mstatus_q.fs != FsOff)`` ->
  ``(mstatus_q.fs == FsDirty)`` (Mgmt): fp_enabled_o.
- PMP W without R kept, ``rtl/commit/elm_csr_pmp.sv``: ``if (c.w && !c.r) c.w = 1'b0;`` -> ``if
  (1'b0) ...`` (Mgmt, +csr_w=40): mmu_ctrl_o pmp region cfg.
- minstret ignores IR, ``rtl/commit/elm_csr_counters.sv``: ``if (!inhibit_ir_q)`` -> ``if (1'b1)``
  (Mgmt, +csr_w=60): csr_rsp rdata of minstret.
- mcycle write plus one, ``rtl/commit/elm_csr_counters.sv``: ``mcycle_d = wdata_i`` -> ``wdata_i +
  64'd1`` (Mgmt, +csr_w=60): csr_rsp rdata of mcycle.
- event numbers off by one, ``rtl/commit/elm_csr_counters.sv``: ``{hpm_event_q, 1'b0}`` ->
  ``{hpm_event_q, 2'b0}`` (Mgmt, +csr_w=60): csr_rsp rdata of mhpmcounter3.
- time one behind, ``rtl/commit/elm_csr_counters.sv``: ``rdata_o = time_i`` -> ``time_i - 64'd1``
  (Mgmt, +csr_w=40): csr_rsp rdata of time.
- mscratch write flushes, ``rtl/commit/elm_commit_pkg.sv``: ``12'h344:`` -> ``12'h344, 12'h340:`` in
  ``csr_write_flushes`` (Mgmt): flush_o (flush the model does not expect).
- mie write does not flush, ``rtl/commit/elm_commit_pkg.sv``: ``12'h304,`` removed from
  ``csr_write_flushes`` (Mgmt): flush_o (flush missing).
- rob_free_o one short, ``rtl/commit/elm_rob.sv``: ``free_d = count_t'(NumEntries) - count_d`` ->
  ``... - count_t'(count_d != '0)`` (Mgmt): rob_free_o.
- mispredict tail plus two, ``rtl/commit/elm_rob.sv``: ``wrap_add(idx_t'(br_update_i.rob_idx),
  count_t'(1))`` and its count -> ``count_t'(2)`` (Mgmt): rob_tail_o.
- younger exception wins the record, ``rtl/commit/elm_rob.sv``: ``cand_age[o] <= cand_age[c]`` /
  ``<`` -> ``>=`` / ``>`` (Mgmt, +exc_pct=15): trace_o cause and tval of the trap.
- record kept after its entry is killed, ``rtl/commit/elm_rob.sv``: ``exc_q.valid &&
  (count_t'(age_of(...)) < count_q)`` -> ``exc_q.valid`` and ``if (br_kill && ...)`` -> ``if (1'b0
  && ...)`` (Mgmt, +exc_pct=15 +mis_pct=30): trace_o cause and tval of the trap.
- dc_clean_o never, ``rtl/commit/elm_commit.sv``: ``assign dc_clean_d = fencei_ready &&
  !head_change`` -> ``1'b0`` (Mgmt): dc_clean_o.
- sfence_o rs1_nz lost, ``rtl/commit/elm_commit.sv``: ``sf_rs1_nz_q <= (slot[0].payload.insn[19:15]
  != 5'd0)`` -> ``1'b0`` (Mgmt): sfence_o rs1_nz.
- wfi_o also while WFI retires, ``rtl/commit/elm_commit.sv``: ``wfi_o = wfi_head && (event_sel ==
  EvWait)`` -> ``wfi_head`` (Mgmt): wfi_o.
- head_valid_next always high, ``rtl/commit/elm_commit.sv``: ``lsu_o.head_valid_next = head_perm_d``
  -> ``1'b1`` (Mgmt): head_valid against the previous head_valid_next.
- ld_count zero, ``rtl/commit/elm_commit.sv``: ``ld_count + 3'(slot[k].payload.is_load)`` ->
  ``ld_count`` (Mgmt): lsu_o ld_count.
- ic_invalidate_o on SFENCE.VMA, ``rtl/commit/elm_commit.sv``: ``(event_sel == EvFenceI)`` ->
  ``(event_sel == EvSfence)`` (Mgmt): ic_invalidate_o.
- redirect not from_branch, ``rtl/commit/elm_commit.sv``: ``redirect_o.from_branch = 1'b1`` ->
  ``1'b0`` (Mgmt): redirect_o fields of a flush.
- trace result zero, ``rtl/commit/elm_commit.sv``: ``trace_q[k].rd_valid ? trace_data[k].wdata :
  '0`` -> ``'0`` (Mgmt): trace_o rd_wdata.
- FP flags not accrued, ``rtl/commit/elm_commit.sv``: ``retire_fflags | slot[k].fflags`` ->
  ``retire_fflags`` (Mgmt, +csr_w=40): csr_rsp rdata of fflags.
- retire width minus one, ``rtl/commit/elm_commit.sv``: ``k < RetireWidth`` -> ``k < RetireWidth -
  1`` in the retire selection (App, +cycles=3000 +reset_at=0): retire_o count first; with the copy's
  other checks reporting without stopping, the throughput check: 2.940 per cycle, target 4.
- st_valid never, ``rtl/commit/elm_commit.sv``: ``lsu_o.st_valid = lsu_o.st_valid ||
  slot[k].payload.is_store`` -> ``1'b0`` (Mgmt): lsu_o st_valid.
- head_idx one ahead, ``rtl/commit/elm_commit.sv``: ``lsu_o.head_idx = head_idx`` -> ``head_idx +
  1'b1`` (Mgmt): lsu_o.head_idx.
- head permission withdrawn after every retirement, ``rtl/commit/elm_commit.sv``: ``head_valid_next
  && !head_hold_d`` -> ``... && (retire_cnt == '0)`` (Mgmt): head_valid low with a head and no
  interrupt pending.
- frm_o zero, ``rtl/commit/elm_csr.sv``: ``rm_e'(frm_q)`` -> ``rm_e'(3'd0)`` (Mgmt, +csr_w=40):
  frm_o.
- trace address zero, ``rtl/commit/elm_commit.sv``: ``trace_o[k].mem_addr = trace_data[k].mem_addr``
  -> ``'0`` (Mgmt): trace_o mem_addr.
- hw_err_ack_o on interrupts, ``rtl/commit/elm_commit.sv``: ``(event_sel == EvHwErr)`` ->
  ``(event_sel == EvIrq)`` (Mgmt): hw_err_ack_o without hw_err_i.

Not caught: ``elm_rob.sv``, the mispredict removal of exception-record candidates alone
(``if (br_kill && (cand_age[c] > br_age))`` -> ``if (1'b0 && ...)``, seeds 1-3, ``+exc_pct=15
+mis_pct=30``): equivalent as far as the outputs go, by reasoning: a killed candidate can win the
record only when no older candidate is valid, and the record's in-buffer check (its age against
the count) drops it in the next cycle, before a dispatch can reuse the index; with both removed
(above) the bench catches it. Not shown to fail on a planted bug: ``safe_csr_req_o`` never valid,
the watchdog, the final-drain check, the cover counters (several failed in the bench's
development runs when their case was missing), and the trace and ``mmu_ctrl_o`` fields that no
bug above changed (pc, insn, rd, memory size and store data; priv, MPRV, SUM, MXR, ADUE).

LSU unit bench
--------------

``dv/unit/lsu`` (tops ``tb_elm_lsu``, Application, two address pipes, and ``tb_elm_lsu_mgmt``,
Management, one; ``tests.list``) drives ``elm_lsu`` alone and checks it against a reference
memory and the models of ``lsu_tb_pkg``, written from ``doc/units/lsu.rst``,
``doc/units/dcache.rst`` (lookup ports, responses, MSHRs, LR/SC reservation, clean sweep, line
holds, snoops, device port), ``doc/units/mmu.rst`` (data micro-TLB lookup port and miss slots),
``doc/units/commit.rst`` (retirement, head permission, interrupts, FENCE.I) and
``doc/units/issue.rst`` (memory queue select rules). The RTL was read for port names and types
only. One class per file:

======================  ==========================================================================
Class                   Stands for
======================  ==========================================================================
``lsu_tb_prog``         the program: blocks generated on demand and kept, so that a refetch or an
                        exception restarts it at any index with the same operations; wrong-path
                        operations after a branch that resolves as mispredicted
``lsu_tb_core``         rename (ROB index, LQ/SQ positions with phase, branch masks, checkpoints),
                        branch resolution (one per cycle; a mispredict kills the younger
                        instances and restores the tails), commit (up to ``retire_width`` per
                        cycle, one store at most, ``ld_count``/``st_valid``, registered head
                        permission and its next-cycle values, flush on an exception or refetch at
                        the head, interrupts at interruptible heads with the head hold, FENCE.I's
                        clean request) and the reference memory, written in program order at
                        retirement
``lsu_tb_issue``        the memory issue queue: random operand delays, oldest-ready select per
                        port with ``agu_ready`` of the select cycle, FENCE and at-head barriers,
                        the RF stage, kills in the queue, in select and in RF
``lsu_tb_tlb``          the data micro-TLB: answer one cycle after the lookup, ``TlbMiss`` with
                        one miss slot per port (merged by page) that walks for a random time,
                        ``TlbMissFull``, an alias page, a page that faults (``TlbNeedHead`` off
                        the ROB head, ``TlbFault`` at it), a page with D clear, random drops of
                        held pages
``lsu_tb_dcache``       the lookup ports: data as of the writes performed before the AG cycle,
                        ``DcConflict`` for a DC3 write in the AG cycle and at random, misses with
                        MSHRs (one allocation per cycle, merges, critical chunk first, a written
                        chunk is a hit for a load, writes wait for the MSHR), ``DcNoMshr``
                        periods, evictions, snoop invalidations, one write per DC2 cycle (the
                        last pipe wins), the LR reservation and SC, the AMO window grant, the
                        clean sweep; another agent's writes to one line with their invalidation;
                        ``ecc_err`` and ``poisoned`` answers for the words of the ecc test
``lsu_tb_dev``          the device port: one access at a time, random ready and latency, a read
                        value that changes with every access, a page that answers SLVERR
``lsu_tb_mem``          a sparse byte image (the D-cache model's and the reference memory); with
                        ``lsu_tb_op`` (one instruction of the program) and ``lsu_tb_rec`` (one
                        dispatched instance and what the LSU reported for it)
======================  ==========================================================================

Checked in every cycle (the first failure stops the test with ``$fatal``):

* every retiring load's value (``ld_res_o``, and the completion's ``wdata``) against the
  reference memory with every older store applied (cacheable loads, also crossing a doubleword,
  a line or a page, forwarded or not), or against the one device access made for it;
* every exception and no missing one: page faults, device errors (access fault), misaligned
  device, LR, SC and AMO accesses, a crossing access faulting in its second page (``tval`` the
  first byte of that page), ``ExcHardwareError`` for a load of a word answered ``ecc_err`` (with
  no result) and ``ExcLoadAccessFault`` for a load of a poisoned line (ecc test); no instance
  marked for refetch retires;
* every performed D-cache write (``DcHit``, not killed) is the oldest committed store not yet
  written, with its address, byte enables and bytes, once and in order, or a write of the ROB
  head's AMO (value from the reference memory and rs2), SC or crossing store;
* device accesses only for the ROB head with the permission and no committed store unwritten,
  once, with the access's address, size, strobes and data (so none for a squashed instance);
* no load returns data while an older FENCE, LR, SC or AMO has not completed; no FENCE completes
  with an older store in the ROB, a committed store unwritten or an older load incomplete;
* LR, SC (against the model's reservation: 0 when the D-cache wrote it, 1 otherwise) and AMO
  results;
* ``lq_free_o``, ``sq_free_o``, ``lq_tail_o`` and ``sq_tail_o`` against the queue occupancy of
  the model after the last edge;
* a load result or cancel only two cycles after the wakeup of its pipe for the same register,
  never both; wakeups, results and completions only for live instances (or ones squashed in that
  cycle); a plain completion at most once per instance;
* ``walker_hold_o`` with every LR and SC lookup and with the AMO window request;
* ``sq_drained_o`` never with a committed store unwritten, and under FENCE.I not before the clean
  sweep is done; no lookup while the clean sweep is requested; a clean request only with every
  committed store written;
* snoop test: for each doubleword of the line another agent writes, a retiring load returns one
  of the values written there and never an older one than an older load returned (load-load
  order of one location);
* at the end the run drains (no dispatch) and the D-cache image must equal the reference memory
  byte for byte. The LSU's own assertions are on (the runner builds with ``--assert``).

Where the documents leave the cycle open the bench takes: an SQ entry performed at the ROB head (SC,
AMO, device and crossing stores) leaves in the cycle after its store retires (``sq_free_o`` one
cycle later); a drained store's entry leaves at the end of DC3 (``sq_free_o`` two cycles after its
``DcHit``); a checkpoint freed by a resolution or a kill is given to a new branch from the next
cycle; LR, SC and AMO micro-ops carry ``mem_signed`` = 1, as decode sets it; the commit model
retires FENCE.I one cycle after it saw ``sq_drained_o`` under the clean request.

Tests (``tests.list``, each in both configurations): ``fwd`` (full overlap of every size, two stores
and cache bytes under one doubleword load, misaligned loads inside the doubleword, overlapping
stores where the youngest wins per byte, a younger store that must not forward), ``viol`` (a store
whose operands come 10 to 25 cycles late and an overlapping younger load that issues first, in a
loop with fixed instruction addresses so store sets train; a non-overlapping load beside it),
``dev`` (device loads and stores, 30 % to the SLVERR page, 8 % misaligned, between wrong-path
traffic), ``fence``, ``amo`` (every AMO of both widths, LR/SC pairs, SC to another address and
without a reservation, misaligned LR/SC/AMO), ``snoop`` (another agent writes one doubleword of its
line every 25 cycles on average, ``+extwr=40``, while an older load of the line whose address comes
late is followed by younger ones that hit), ``ecc`` (aligned loads of two doublewords answered
``ecc_err`` and of a line answered ``poisoned``, which nothing stores to, between wrong-path
traffic), ``rand_1`` (every kind of operation), ``rand_2`` (with interrupts, random snoop
invalidations, FENCE.I and two resets under traffic), ``rand_3`` (20 % conflicts, refills up to 120
cycles, micro-TLB drops, 50 % mispredicts, more misaligned, device and AMO operations). Every test
starts from random initial state (``+verilator+rand+reset+2``) and requires its case to have
happened (forwarded loads, ordering marks and ``ev_viol_o``, device loads, stores and errors,
retired fences, every AMO/LR/SC outcome, writes of the other agent and ``ev_snoop_o``,
hardware-error and poisoned-line exceptions; the random tests stores, drains, mispredicts and
misses).

Run on revision ed63b62 (``python3 dv/scripts/run_tests.py -j 2
--unit-only --filter lsu_``): 20 passed, 0 failed; each test takes 1 to 5 seconds. Also run by hand
on the same binaries, all passing: ``random`` seeds 1 to 6 (40,000 cycles, ``+irq=4 +snoops=20
+resets=2 +fencei=5``) and 21 to 23 (the ``rand_3`` settings), ``snoop`` seeds 6 to 12 (one with
``+extwr=100 +irq=3 +snoops=10``), ``ecc`` seeds 7 to 10, the directed tests seeds 2 and 3 (30,000
cycles, ``+irq=3 +snoops=10``), in both configurations. No test found an RTL defect, so nothing was
added to ``dv/tests/known_fail.list``.

Planted bugs (deliberate test bugs), each applied to a copy of ``rtl/lsu/`` and run against the
test named (Application unless stated; first failure reason), with the bench of revision 4065a41
(the ``walker_hold_o`` one with that of ed63b62); the copies were built with the runner's Verilator
flags by a one-off script outside the repository:

* ``elm_lsu_sq``: forwarding select ``last_before(cand, lo)`` -> ``first_from(cand, lo)`` (the
  oldest older store per byte); caught by ``fwd``, load value against the reference memory (cycle
  125).
* ``elm_lsu_lq``: ``viol_valid_o[p] = |match`` -> ``viol_valid_o[p] = 1'b0`` (no ordering
  violation); caught by ``viol``, load value against the reference memory: a stale value retired
  (cycle 94).
* ``elm_lsu_sq``: ``drain_data_o = data_q[ix(ptr_q)]`` -> ``data_q[ix(ptr_q)] ^ 64'h100``; caught by
  ``fwd``, store drain data against the oldest committed store (cycle 96).
* ``elm_lsu_sq``: ``drain_be_o = be_q[ix(ptr_q)]`` -> ``be_q[ix(ptr_q)] | 8'h01``; caught by
  ``fwd``, store drain byte enables (cycle 110).
* ``elm_lsu``: ``fence_ok``'s compare of the SQ head with the fence's SQ position taken out; caught
  by ``fence``, FENCE completes with 3 committed stores not written (cycle 46).
* ``elm_lsu_hu``: ``AmoMin: return lt_s ? a : b`` -> ``lt_s ? b : a``; caught by ``amo``, AMO write
  byte against the value from the reference memory (cycle 1,271).
* ``elm_lsu_lq``: ``free_d`` one less; caught by ``fwd``, ``lq_free_o`` against the LQ occupancy
  (cycle 5).
* ``elm_lsu_lq``: the device-load offer without its ROB head index compare; caught by ``dev``,
  device access for a head that is no device access (cycle 52).
* ``elm_lsu``: the LQ's ``snoop_valid_i`` tied to 0 (invalidations ignored); caught by ``snoop`` in
  both configurations, a load returns an older value than an older load returned (cycles 116 and
  104).
* ``elm_lsu_dc2``: the SC result ``{63'b0, sc_fail}`` -> ``{63'b0, 1'b0}``; caught by ``amo``, SC
  result against the D-cache model's answer (cycle 123).
* ``elm_lsu_ag``: the misaligned LR/SC/AMO exception ``misaligned(va[2:0], iss.uop.mem_size)`` ->
  ``1'b0``; caught by ``amo``, the misaligned AMO's write against its expected value (cycle 396).
* ``elm_lsu_dc2``: the ``ecc_err`` case of a load hit -> ``if (1'b0)``; caught by ``ecc``, load
  completes without ``ExcHardwareError`` (cycle 84).
* ``elm_lsu_hu``: ``walker_hold_o`` tied to 0; caught by ``amo``, AMO window request without
  ``walker_hold_o`` (cycle 84).

The LQ's own mark taken out instead (``viol_d | snoop_mark`` -> ``viol_d``) is caught first by the
LSU's assertion ``a_snoop_mark``, not by the bench.

Not covered by the bench: the walker A/D lock (``ad_lock_valid_i`` tied to 0), ``dtlb_wait_o`` (not
checked), ``walker_hold_o`` outside LR/SC lookups and the AMO window, uncorrectable data and
poisoned lines beyond plain loads (the model never answers ``ecc_err`` or ``poisoned`` outside the
ecc test's words, and no head-sequencer read meets one), snoops of a line being refilled (the other
agent writes only while no MSHR holds its line), stream prefetch bounds (prefetch lookups are
answered like loads; no check that they stay in the page), the store-set predictor's effect (a
trained load waiting for its store is not measured), over-marking (a non-overlapping load marked for
refetch is not a failure), the load-to-use and throughput figures, the D-cache's bank and way
conflict rules (conflicts are random), device-address LR, SC and AMOs (not generated), and the
interrupt model's bound (commit's hold rules only).

Co-simulation results
---------------------

Run on this machine with the co-simulation on (Verilator 5.052, random AXI timing, the
runner's per-test seeds), while eight other builds shared it:

- Management configuration, match and PASS: ``rv64i_alu``, ``rv64i_branch``,
  ``rv64i_load_store``, ``rv64m``, ``rv64a``, ``rv64c``, ``zicsr``, ``rv64dc_fcsr``,
  ``trap_illegal``, ``trap_ecall``, ``trap_ebreak``, ``trap_misaligned``,
  ``trap_access_fault``, ``trap_slverr``, ``trap_mret``, ``trap_user``, ``mmu_sv39_smoke``,
  ``mmu_sv39_user``, ``c_hello``, ``c_string``, ``c_sort``, ``smode_delegation``,
  ``sv39_superpage``, ``sv39_ad``, ``sv39_sum_mxr``, ``sv39_sfence``, ``fp_arith``,
  ``fp_convert_compare``, ``fp_loadstore``, ``fp_rm_illegal``, ``rand_alu_mem_a``,
  ``rand_alu_mem_b``, ``rand_branchy``, ``rand_traps``, ``rand_fp_a``, ``rand_fp_b``,
  ``c_crc_hash``, ``c_list_recursion``, ``bench_load_use``, ``bench_branch``,
  ``reset_traffic`` (every final image equal to Spike's).
- Interrupts, Management configuration, match and PASS: ``irq_random`` (5701 interrupts, all
  six causes, 5702 time reads), ``irq_random_fast`` (11746 interrupts), ``irq_random_safe``
  (5780 interrupts, 201 random safe-state requests granted, no retirement and no AXI
  transaction open under a grant), ``irq_smode`` (6742 interrupts, S-mode handler under Sv39).
- Planted bugs (scratch copies of the RTL, Management configuration), old text, new text and
  the catching test:

  - Machine external interrupt ignored, ``rtl/commit/elm_trap.sv``:
    ``assign pending = mip_i & mie_i;`` became
    ``assign pending = mip_i & mie_i & ~17'h800;``. Caught by ``irq_random``: interrupt not
    taken (mip 800 pending and enabled for 1001 cycles).
  - mstatus.FS never turns Dirty on FP results, ``rtl/commit/elm_csr.sv`` (retirement of FP
    instructions): ``mstatus_d.fs = FsDirty;`` became ``mstatus_d.fs = mstatus_q.fs;``.
    Caught by ``irq_random``: CSR 300 differs after the FP add that follows FS = Clean.
    ``fp_arith`` passes with this bug (its fcsr write makes FS Dirty through the CSR path).

- Application configuration, match and PASS: ``rv64i_alu``, ``rv64i_branch``,
  ``rv64i_load_store``, ``rv64m``, ``rv64a``, ``rv64c``, ``zicsr``, ``rv64dc_fcsr``,
  ``trap_illegal``, ``trap_ecall``, ``trap_misaligned``, ``trap_access_fault``, ``trap_mret``,
  ``trap_user``, ``mmu_sv39_smoke``, ``mmu_sv39_user``, ``c_hello``, ``c_sort``,
  ``smode_delegation``, ``sv39_ad``, ``sv39_sfence``, ``fp_arith``, ``fp_loadstore`` (the final
  image of ``c_sort``: 9216 doublewords of the AXI memory after the clean sweep equal to
  Spike's). ``irq_random``, ``irq_random_fast``, ``irq_random_safe``, ``irq_smode`` and
  ``irq_dev_load`` pass in both configurations since commit interrupts a head that never had
  the head permission (``doc/units/commit.rst``, "Interrupts").
- Not run with the co-simulation yet (the machine's load made each build take 40 minutes and
  each long test exceed the runner's 900-second limit): every other top-level test, and the
  Application configuration beyond the two above. ``smode_kernel`` (Management) reached the
  time limit.
- What the co-simulation found and how it is handled: Spike without a device tree has no
  MMU (satp stays bare, page faults cannot be delegated): the glue sets Sv39; Spike's
  ``libriscv.so`` uses the pre-C++11 string ABI (the glue is compiled for it); the reset
  values of CSRs that the specification leaves open are taken from the core; ``mepc`` and
  ``sepc`` keep a random bit 0 after reset (a known issue); a misaligned LR/SC/AMO is an
  address-misaligned exception on the core and an access fault in Spike with Zicclsm, both
  allowed.

Formal proofs
-------------

``make formal`` (``dv/formal/run_formal.py``) runs SymbiYosys (engine ``abc pdr``, unbounded
proofs) on four common control cells, each inside a harness with free inputs and a shadow
model: ``elm_rr_arb`` (one-hot grant, grant only with a request, index and valid consistent, a
requester that keeps requesting is granted before N - 1 other accepted grants),
``elm_fifo`` (count, ready and valid against a shadow queue, data order; depth 3),
``elm_credit_counter`` (count equals the credits not returned, bound, available flag; five
credits) and ``elm_age_matrix`` (the selected entry is the requesting live entry of lowest
allocation rank: the strictly age-ordered rule; four entries, two allocations per cycle). Each
property is written twice: as an immediate assertion for the proof and as concurrent SVA that
``unit:formal_harness`` (``dv/formal/tb_elm_formal_sim.sv``) runs in Verilator under random
stimulus with a reset in mid-run. ``dv/formal/planted.list`` holds seven deliberate test bugs,
each applied to a copy of one RTL file; ``make formal`` requires each proof to fail on its
bug. Run here: 4 proofs PASS, 7 planted bugs FAIL their proofs (11 passed, 0 failed); the
age-matrix bug ``blocked | older_q[j][i]`` (requests ignored) also fails ``formal_harness``.
The proofs are not part of ``.ci/run``.

Coverage results
----------------

``make coverage`` (``dv/scripts/coverage.py``; ``COV_CFG=`` selects one configuration) builds the
core testbench with Verilator's ``--coverage-line`` (line and branch points) and ``--coverage-user``
(the covergroups) into ``$BUILD_DIR/tb_<cfg>_cov``, its C++ at ``-O0`` (the instrumented model is
about 50 MB of C++; at the default ``-Os`` its first two files had not compiled after ten minutes on
the shared machine, at ``-O0`` the whole build took eight), runs the top-level tests of
``dv/tests/top.list`` on it (the scoreboard self-tests hold no RTL and are left out), merges the
data files of the tests that passed or failed for their known reason with ``verilator_coverage
-write``, annotates the sources into ``$BUILD_DIR/coverage/annotated`` and lists every missed line
and branch in ``$BUILD_DIR/coverage/missed.txt``. Line coverage counts the source lines of
Verilator's line points, branch coverage its branch points (both arms of every ``if``, every
``case`` item, both sides of every ``?:``), each point merged over the instances of a module and
over the tests. ``dv/coverage/exclusions.txt`` holds the exclusions, each with its reason: the
``ifndef SYNTHESIS`` blocks (assertions and their helper logic) and covergroup bins that no
instruction stream reaches. ``dv/coverage/cover_points.txt`` lists the test plan's cover points;
every bin of each must be hit. The target fails (exit status 1) under 90 % of lines or branches in
total, on a missed cover point, on an exclusion without a reason, and when a step cannot run. CI
does not run it.

Measured with ``make coverage COV_CFG=management`` on 2026-12-19 (Verilator 5.052, runner seeds,
random AXI timing, the co-simulation on). 44 of the 74 top-level tests that run in the Management
configuration were merged (two calls: the first ran the list in order up to ``rand_long`` and
``smode_delegation``, the second, with ``--no-build --also``, six more S-mode and Sv39 tests); each
ran as passing on this build. Not merged: ``c_crc_hash`` (time-out after 1800 s: the -O0
instrumented model on a machine with a load of 30 to 40 runs a long C program 20 to 30 times slower
than CI), ``smode_kernel``, ``smode_demand`` and ``sv39_svadu`` (stopped to end the run in time),
and, not started in the time: ``sv39_svadu_self``, ``sv39_misaligned``, ``fp_loadstore``,
``fp_rm_illegal``, ``rand_fp_*``, ``rand_big_*``, ``reset_traffic``, the ``fault_*`` tests,
``htif_*``, ``snoop_random``, the ``irq_*`` tests other than ``irq_load_miss``, ``bench_alu_chain``
and ``bench_fma_chain``.

=========  ===============  ======  ================  ======
Unit       Lines hit/total  %       Branches hit/all  %
=========  ===============  ======  ================  ======
biu        94/104           90.4    55/70             78.6
commit     549/562          97.7    195/206           94.7
common     83/85            97.6    60/62             96.8
dcache     550/611          90.0    218/272           80.1
decode     365/431          84.7    38/38             100.0
exec       215/216          99.5    107/108           99.1
fpu        395/528          74.8    149/204           73.0
frontend   314/315          99.7    201/204           98.5
icache     111/114          97.4    105/110           95.5
issue      382/385          99.2    96/104            92.3
lsu        843/879          95.9    267/300           89.0
mmu        429/478          89.7    184/200           92.0
rename     127/137          92.7    96/96             100.0
safety     188/200          94.0    53/70             75.7
top        60/60            100.0   2/2               100.0
total      4705/5105        92.2    1826/2046         89.2
=========  ===============  ======  ================  ======

Total: 92.2 % of lines (target 90 %, met) and 89.2 % of branches (target 90 %, missed); with the
missed cover points below, ``make coverage`` fails. The units under 90 % are those whose tests did
not run or are not written: the FP unit and the FP decoder (``fp_arith`` and ``fp_convert_compare``
run in the Application configuration only, and the longer random FP streams did not run), the
D-cache's snoop and error paths, the walker, the bus interface's error and timeout paths and the
safety unit's branches. Every missed line and branch is in ``$BUILD_DIR/coverage/missed.txt``.

Cover points hit in every bin: ``cg_insn.cp_cls``, ``cg_insn.cp_priv``, ``cg_reg_hazard.cp_file``,
``cg_mem_hazard.x_pair_overlap``, ``cg_mem_hazard.x_pair_dist``, ``cg_queues.cp_fq``,
``cg_queues.cp_int_iq``, ``cg_queues.cp_mem_iq``, ``cg_queues.cp_rob``, ``cg_queues.cp_lq``,
``cg_queues.cp_sq``, ``cg_mshr.x_idx_state``, ``cg_mshr_busy.cp_busy``.

Cover points with missed bins (bins hit of bins counted, the missed ones):

- ``cg_trap.cp_exc``: 13 of 14 bins (hw_error).
- ``cg_irq.cp_irq``: 5 of 7 bins (bus_error s_ext).
- ``cg_fp.cp_op``: 4 of 17 bins (cmp cvtff cvtfi cvtif madd minmax msub mul nmadd nmsub sgnj sqrt
  and 1 more).
- ``cg_fp.cp_rm``: 2 of 6 bins (rdn rmm rtz rup).
- ``cg_fp.x_op_fmt``: 4 of 34 bins (add_x_s cmp_x_d cmp_x_s cvtff_x_d cvtff_x_s cvtfi_x_d cvtfi_x_s
  cvtif_x_d cvtif_x_s div_x_s madd_x_d madd_x_s and 18 more).
- ``cg_fp.x_op_rm``: 2 of 72 bins (add_x_rdn add_x_rmm add_x_rne add_x_rtz add_x_rup cvtff_x_dyn
  cvtff_x_rdn cvtff_x_rmm cvtff_x_rne cvtff_x_rtz cvtff_x_rup cvtfi_x_dyn and 58 more).
- ``cg_reg_hazard.x_prod_dist``: 35 of 36 bins (fp_x_d2).
- ``cg_queues.cp_fp_iq``: 3 of 4 bins (full).
- ``cg_queues.x_rob_lq``: 14 of 15 bins (full_x_full).
- ``cg_queues.x_rob_sq``: 15 of 16 bins (full_x_full).

Not measured: the Application configuration (its coverage build and tests did not fit in the time on
the shared machine next to the mutant runs, one core build at a time), toggle coverage.

Mutants
-------

``make mutants`` (``dv/scripts/mutants.py``) runs the 30 one-line RTL faults of
``dv/mutants/mutants.tsv``. The lines were drawn once with ``shuf`` (the exact commands are
in the script's header; ``mutants.py draw`` repeats them): from the 2148 control lines and
the 1137 datapath lines of ``rtl/<unit>/*.sv`` (packages and technology models left out; a
logic line is a one-line assign, a procedural assignment whose right-hand side is not a bare
name or constant, or an ``if`` condition, outside the port lists, the assertions and the
``ifndef SYNTHESIS`` blocks; parameter conditions, the reset branch and the sinks of unused
inputs are not logic lines), fifteen from each. The table gives per line the unit, the class,
the file and line, the smallest configuration that has the line (Management for every line
but mutant 20, whose second fetch half exists in the Application configuration only), the
test expected to catch the fault, the old and the new text, and the expectation. Each mutant
is applied to a copy of the tree in the build folder (never a switch in the RTL) and run
against its test: a unit bench through the runner, a top-level test through
``coverage.py`` on a copy of the coverage build, so that Verilator recompiles only what the
fault changes. Every test first passes on the unchanged tree (the top-level ones in the
``make coverage`` run of the same build). A build error, a runner error or a wall-clock
time-out is not a kill; a testbench's cycle watchdog is. A top-level test under a mutant runs
with ``+max_cycles`` of four times its cycle count in the unchanged run plus 20,000 (the retire
watchdog's bound), which the unchanged run records in ``$BUILD_DIR/mutants/cycles.tsv``; a
fault that keeps the program from ending while it still retires stops there, a kill, long
before the wall-clock limit (40 minutes, still there for a model that hangs in a build or a
simulation without cycles). A core mutant whose test has no such count is not run.

The table's line numbers follow the drawn statements in the present RTL: a statement that moved
with its text unchanged keeps its old and new text and its verdict and was not run again (each
of the 30 lines was checked to hold its old text once). Mutants 18 and 26 pointed at an
earlier line with the same old text (``alloc_pa_o = s2_q[p].req.pa;``, the ``load_value`` of a
load served without the cache); they now point at the statements that were run (``s2_pa_o[p] =
s2_q[p].req.pa;``, the ``load_value`` of a D-cache hit). Mutant 10's statement moved to
``elm_dcache_lstate`` with its input renamed (``sc_clear`` to ``sc_clear_i``) and was run
again. Mutant 5's drawn line, the memory queue's own age-matrix row
(``older_d[alloc_idx[a]] = valid_q | earlier;``, fault ``earlier``: an allocated entry is not
younger than the entries already in the queue), no longer exists: the memory queue takes its
order from the common age matrix (``elm_iq_age_order`` on ``elm_age_matrix``), where the same
rule is the column of an allocated entry, ``older_d[i][j] = 1'b1;`` for every entry ``i`` not
allocated in that cycle. The row now holds that statement with the same fault (``1'b0``: the
entry is ordered only against the slots of its own cycle). The cell also orders the integer and
FP queues and the D-cache's write-back buffer, so the fault now reaches them as well; the first
check that failed was the integer queue's.

Runs on 2026-12-19 and 2026-12-21 (``mutants.py run`` with ``--id``; Verilator 5.052; the unit
benches and the Management core testbench of ``make coverage``, whose unchanged runs of the
named top-level tests, one ``coverage.py --tests`` call on the same build, all passed): 28
killed and 2 waived (at most two). The kills come from ``mutants.py run`` and its equivalent
by hand for the extra tests of mutant 13 (the mutant applied to a copy of the tree,
``coverage.py --tests`` on that copy's build); mutant 11's from ``mutants.py run --id 11`` with
the cycle bound (below). Control lines (1-15): 15 killed.
Datapath lines (16-30): 13 killed, 2 waived. Three runs need a note:

- Mutant 11 (a misaligned part taken as split when its address is fine): ``misaligned_access``
  fails at its first trap (each trap under ``+no_traps`` counts as a failure), but the program
  then loops on the same trap, and without a bound of its own the testbench stopped only at its
  default 5,000,000 cycles, which the instrumented model reaches after hours: ``make mutants``
  stopped it at its wall-clock limit and reported it as not run. With the cycle bound,
  ``BUILD_DIR=<folder of a make coverage build> mutants.py run --id 11`` (2026-12-21, the
  Management coverage build of this revision, a copy of the tree): the unchanged run passed in
  940 cycles, so the mutant ran with ``+max_cycles=23760``: 431 traps at pc ``0x800001a8``
  (cause 4), then "tb: 23760 cycles without the program's exit", FAIL, verdict killed, 360 s
  for the rebuild of the copy and the run (65 s). The other 29 mutants were not run again with
  this change.
- Mutant 13 (the DC1 stage's branch mask not updated by a resolving branch) survived
  ``rand_branchy``, ``rand_fence_a``, ``fence_sq_full`` and ``litmus_sb_fence``, and is killed
  by ``litmus_mp_fence`` ("tb: no instruction retired for 20000 cycles"), which the row now
  names. By the design (not traced in these runs), the stale bit matters only where the DC2
  mask is kept: the fence queue takes it, and a misprediction of a younger branch that took the
  freed bit again kills the waiting FENCE, which then never completes; a load or store in DC2
  cannot meet that misprediction, since a branch renamed after the resolution cannot resolve
  one cycle later. The new test ``fence_branch_reuse`` (below) is aimed at that case.
- Mutants 23 and 26 were killed on 2026-12-19 by the offline comparison with Spike's trace,
  which the co-simulation has since replaced (``+offline=0``); both were run again and the
  co-simulation kills them at the same instruction.

Mutant 3 (the LQ's load-load search marks nothing) was expected to survive the test its row
first named (``snoop_random``); against ``snoop_load_order`` it is killed by the LQ's assertion
``a_snoop_mark``, before the test's own check that the refetch happened. Mutants 10 and 18 (the
LR/SC reservation) survive the random snoop bench and are killed by the directed D-cache test,
whose reservation model checks every SC; mutant 14 (tag-parity errors ignored) survives the
random bench, whose injected faults are data faults only, and is killed by the directed test's
tag parity cases. Mutants 22 and 29 change only a front-end prediction (the predicted branch's
RVC flag, the first taken branch of the second BTB window): the front-end bench's model checks
every instruction, which a wrong prediction does not change, its measurement test does not
bound those predictions, and no equivalence proof was made; both are waived with their reasons
in the table.

``fence_branch_reuse`` (``dv/tests/cases/fence_branch_reuse.c``, top level, co-simulated;
written from the rule that a micro-op is killed only by the misprediction of an older branch):
384 rounds of a store to a line not yet in the D-cache, an older branch (never taken) behind a
chain of 0 to 15 dependent adds, a ``fence rw, rw`` that waits for the store to drain, and four
younger branches on random bits that take the freed branch mask bit again and mispredict about
half the time. A FENCE killed by a younger branch never completes, and the retire watchdog fails
the test. With mutant 13 it failed ("tb: no instruction retired for 20000 cycles (cycle 37796)",
after 12,385 retired instructions, Management); the unchanged RTL passes it in the instrumented
Management model (73,710 cycles, every one of its 49,893 retired instructions matching Spike,
158 s) and with the runner's own builds (``run_tests.py --top-only --cfg CFG --filter
fence_branch_reuse``): Management 73,710 cycles, Application 54,102 cycles, co-simulation match
in both. The kill depends on timing: a variant with 1024 rounds (a larger buffer, so other
addresses) passed with the mutant (358 s) as well as without it (192,094 cycles), so the test
shows the case on this RTL and seed, not for every timing; no counter shows how often the case
occurs.

Per mutant (old text -> new text; the verdict, its date, the tests run and the first failure
line of the test that killed it):

- 1 (commit, control) ``rtl/commit/elm_csr.sv:689``: ``(satp_mode_q == SatpSv39)`` -> ``(satp_mode_q
  != SatpSv39)``. killed 2026-12-21 (mmu_sv39_smoke): COSIM MISMATCH at cycle 507: core took a trap,
  Spike retired the instruction: core pc 0000000080000404 TRAP exception cause 7 tval
  0000000040001000.
- 2 (fpu, control) ``rtl/fpu/elm_fpu_unpack.sv:38``: ``(data_i[51:0] == '0)`` -> ``(data_i[50:0] ==
  '0)``. killed 2026-12-19 (unit:fpu_seed1): MISMATCH in cycle 229: wrong result on port 1.
- 3 (lsu, control) ``rtl/lsu/elm_lsu_lq.sv:572``: ``&& younger_read;`` -> ``&& 1'b0;``. killed
  2026-12-21 (snoop_load_order): a_snoop_mark of elm_lsu_lq: a load older than one that read an
  invalidated line is not marked.
- 4 (dcache, control) ``rtl/dcache/elm_dcache_wbb.sv:166``: ``(send_q == SendW) &&
  axi_rsp_i.w_ready`` -> ``(send_q == SendW)``. killed 2026-12-19 (unit:dc_mgmt_rand_2): MISMATCH:
  write-back port: W changed or dropped before WREADY.
- 5 (common, control) ``rtl/common/elm_age_matrix.sv:68``: ``older_d[i][j] = 1'b1;`` ->
  ``older_d[i][j] = 1'b0;``. killed 2026-12-21 (rand_alu_mem_a): a_grant_onehot of elm_iq_age (the
  integer queue, which shares the cell): grant not one-hot.
- 6 (fpu, control) ``rtl/fpu/elm_fpu_fma.sv:309``: ``f2_valid_q && !flush_i &&`` -> ``f2_valid_q
  &&``. killed 2026-12-19 (unit:fpu_seed1): MISMATCH in cycle 52147: wakeup on port 0 for pdst 35
  (fp=1), no micro-op in flight writes it.
- 7 (issue, control) ``rtl/issue/elm_iq_mem.sv:294``: ``if (rf_valid_o[p])`` -> ``if
  (sel_valid[p])``. killed 2026-12-21 (rand_alu_mem_a): a_rf_issued of elm_iq_mem: RF micro-op
  without its issued entry.
- 8 (rename, control) ``rtl/rename/elm_rename.sv:113``: ``(br_update_i.valid &&
  br_update_i.mispredict)`` -> ``br_update_i.valid``. killed 2026-12-19 (unit:rn_mgmt_mis): rename
  tb FAIL seed=2 cycle=50 cfg=2-wide: dis_valid_o[0] exp 1 got 0.
- 9 (icache, control) ``rtl/icache/elm_icache.sv:749``: ``&& in_region1)`` -> ``&& !in_region1)``.
  killed 2026-12-19 (unit:fe_mgmt_rand_3): cycle 9362: err_o: 9 events for 8 flips.
- 10 (dcache, control) ``rtl/dcache/elm_dcache_lstate.sv:182``: ``if (sc_clear_i[p])`` -> ``if
  (1'b0)``. killed 2026-12-21 (unit:dc_mgmt_directed, run again for the moved statement): MISMATCH:
  SC sc_fail 0, reservation model expects failure: op #42 TbSc addr 0000000083040510.
- 11 (lsu, control) ``rtl/lsu/elm_lsu_lq.sv:355``: ``ag_split_i[p] && ag_addr_ok_i[p]`` ->
  ``ag_split_i[p] || ag_addr_ok_i[p]``. killed 2026-12-21 (misaligned_access on the mutant's model
  with +max_cycles=50000 added, outside make mutants, whose run reaches its wall-clock limit first):
  tb: trap at pc 00000000800001a8 (cause 4) with +no_traps.
- 12 (icache, control) ``rtl/icache/elm_icache.sv:723``: ``if (f1_valid_q)`` -> ``if
  (!f1_valid_q)``. killed 2026-12-19 (unit:fe_mgmt_rand_1): cycle 39: instruction mismatch:
  wrong-path slot pc=000000008001003e.
- 13 (lsu, control) ``rtl/lsu/elm_lsu.sv:495``: ``br_mask_update(s1_q[p].mask, br_update_i)`` ->
  ``s1_q[p].mask``. killed 2026-12-21 (litmus_mp_fence, also fence_branch_reuse; survived
  rand_branchy, rand_fence_a, fence_sq_full, litmus_sb_fence): tb: no instruction retired for 20000
  cycles (cycle 29862).
- 14 (dcache, control) ``rtl/dcache/elm_dcache_dc2.sv:439``: ``else if (pe[p])`` -> ``else if
  (1'b0)``. killed 2026-12-19 (unit:dc_mgmt_directed; survived unit:dc_mgmt_rand_1): MISMATCH:
  write-back port: write-back of 0040000083030300 outside memory.
- 15 (issue, control) ``rtl/issue/elm_iq_mem.sv:301``: ``= alloc_uop_i[a].br_mask;`` -> ``= '0;``.
  killed 2026-12-21 (rand_branchy): a_cpl_valid_entry of elm_rob: completion port 1 targets an entry
  outside the ROB.
- 16 (lsu, datapath) ``rtl/lsu/elm_lsu_sq.sv:356``: ``rob_q[ix(cmt_q)]`` -> ``rob_q[ix(tail_q)]``.
  killed 2026-12-19 (rv64i_load_store): the testbench's retire watchdog (20000 cycles), test failed.
- 17 (commit, datapath) ``rtl/commit/elm_csr.sv:257``: ``seip_sw_q | irq_lines_q[LineSExt]`` ->
  ``seip_sw_q``. killed 2026-12-21 (irq_smode): COSIM MISMATCH at cycle 89849: interrupt: core took
  cause 1 at pc 000000008000079a, but the lines 3-3 cycles before (222) make Spike choose 9.
- 18 (dcache, datapath) ``rtl/dcache/elm_dcache_dc2.sv:538``: ``= s2_q[p].req.pa;`` -> ``=
  s2_q[p].req.pa ^ paddr_t'(64);``. killed 2026-12-19 (unit:dc_mgmt_directed; survived
  unit:dc_mgmt_snoop_1): MISMATCH: SC sc_fail 1, reservation model expects success: op #40 TbSc addr
  0000000083040510.
- 19 (rename, datapath) ``rtl/rename/elm_rename_ckpt.sv:55``: ``(br_mask_t'(1) << upd_idx)`` ->
  ``(br_mask_t'(2) << upd_idx)``. killed 2026-12-19 (unit:rn_mgmt_ckpt): rename tb FAIL seed=3
  cycle=5 cfg=2-wide: dis_uops_o[0]: br_mask exp 00000110 got 00000101.
- 20 (icache, datapath) ``rtl/icache/elm_icache.sv:708``: ``= dword_hi[BlockBits-1:0];`` -> ``=
  dword[BlockBits-1:0];``. killed 2026-12-19 (unit:fe_app_rand_1): cycle 18: instruction mismatch:
  correct-path slot pc=0000000080010030.
- 21 (commit, datapath) ``rtl/commit/elm_rob.sv:190``: ``wrap_add(tail_q, count_t'(k))`` ->
  ``wrap_add(tail_q, count_t'(0))``. killed 2026-12-19 (rv64i_alu): a_dis_idx of elm_rob: dispatch
  slot 1 rob_idx differs from tail + slot.
- 22 (frontend, datapath) ``rtl/frontend/elm_fe_predict.sv:135``: ``= rvc_i[w];`` -> ``=
  !rvc_i[w];``. survived 2026-12-19 (unit:fe_mgmt_rand_1, unit:fe_mgmt_measure); waived (the table
  gives the reason).
- 23 (commit, datapath) ``rtl/commit/elm_rob.sv:83``: ``count_t'(idx) + n;`` -> ``count_t'(idx) |
  n;``. killed 2026-12-21 (rv64i_alu, run again with the co-simulation that replaced the offline
  comparison): COSIM MISMATCH at cycle 40, trace slot 3: PC: core pc 0000000080000020 insn 00000493;
  Spike is at pc 0000000080000008.
- 24 (commit, datapath) ``rtl/commit/elm_csr.sv:680``: ``<= wval[EnvcfgFiom];`` -> ``<=
  wval[EnvcfgAdue];``. killed 2026-12-21 (sv39_svadu): COSIM MISMATCH at cycle 108761: destination
  value: core pc 0000000080001294 insn 30a027f3 x15=2000000000000001; Spike x15=2000000000000000.
- 25 (commit, datapath) ``rtl/commit/elm_csr.sv:537``: ``= wval[59:44];`` -> ``= wval[58:43];``.
  killed 2026-12-21 (sv39_sfence_asid): COSIM MISMATCH at cycle 135297: CSR 180 after cycle 135297:
  core 8000200000080004, Spike 8000100000080004.
- 26 (lsu, datapath) ``rtl/lsu/elm_lsu_dc2.sv:214``: ``s.size, s.sgn, s.fp)`` -> ``s.size, 1'b1,
  s.fp)``. killed 2026-12-21 (rv64i_load_store, run again with the co-simulation that replaced the
  offline comparison): COSIM MISMATCH at cycle 209, trace slot 53: destination value: core pc
  0000000080000312 insn 00044a03 x20=ffffffffffffff88; Spike x20=0000000000000088.
- 27 (commit, datapath) ``rtl/commit/elm_rob.sv:536``: ``= fflags_q[slot_idx[k]];`` -> ``=
  fflags_q[slot_idx[0]];``. killed 2026-12-21 (rand_fp_a): COSIM MISMATCH at cycle 693: CSR 001
  after cycle 693: core 0000000000000000, Spike 0000000000000010.
- 28 (exec, datapath) ``rtl/exec/elm_branch_unit.sv:38``: ``($signed(rs1_i) < $signed(rs2_i))`` ->
  ``(rs1_i < rs2_i)``. killed 2026-12-19 (unit:exec_ops_mgmt_1): tb_elm_exec_ops: mismatch.
- 29 (frontend, datapath) ``rtl/frontend/elm_fe_predict.sv:106``: ``win2[w] = cand2[w];`` ->
  ``win2[w] = !cand2[w];``. survived 2026-12-19 (unit:fe_mgmt_rand_1, unit:fe_mgmt_measure); waived
  (the table gives the reason).
- 30 (dcache, datapath) ``rtl/dcache/elm_dcache_dc2.sv:241``: ``[SetIdxLsb+:SetW];`` ->
  ``[SetIdxLsb+1+:SetW];``. killed 2026-12-19 (unit:dc_mgmt_rand_1): MISMATCH: watchdog: no
  operation retired or drained for 20000 cycles.

CI run time
-----------

``.ci/run`` runs ``make setup``, then ``make -O -j4 lint elab test``; ``make test`` is
``run_tests.py -j $(nproc)``, one pool of workers for builds and tests. The runner makes every
simulator build a task of its own and queues, in this order: the two core testbenches (Verilator
``-j 8``: eight compile jobs and the model's classes in eight files), the unit benches and the other
testbenches of ``tb=`` lines (``-j 2`` each), the unit tests, the top-level tests; within each group
longest first, by ``$BUILD_DIR/durations.json`` of the previous run or, for a name not in it, by the
committed ``dv/tests/durations.json`` (from the fresh-clone run of revision 45a76f1 below: each
test's simulation time, each bench's compile time). The model's C++ compiles at ``-O1`` (Verilator's
default is ``-Os``), the core testbenches' Verilator runtime at ``-O3`` (below, "Where a top-level
test's CPU time goes"). A unit test waits for its bench only when that build is still running, and a
top-level test for its core testbench; a test's recorded duration leaves the wait out. The checks
and the test list are the same as before.

The last runs of ``.ci/run`` (fresh clone, empty HOME, with the testbench change and the
``-O3`` runtime below; load average about 10 from other jobs): revision 45a76f1, 21 minutes 34
seconds wall, 144 CPU minutes, 492 tests (485 passed, 7 known failures), 4,415 CPU seconds of
top-level simulation and 261 of unit tests (the runner's closing "simulation CPU time" line);
revision 250b834, 21 minutes 17 seconds, 148 CPU minutes, the same counts, 4,486 and 271 CPU
seconds; revision b147063 with no other job on the machine, 17 minutes 42 seconds, 140 CPU
minutes, the same counts, 3,909 and 299 CPU seconds. ``dv/tests/durations.json`` is the
durations file of the run of 45a76f1.

Where the time went, from the build folder of a run of ``.ci/run`` on a fresh clone on this machine
(revision eb2801d, the runner before this schedule, -j 2 builds at ``-Os``; 36 minutes for 442
tests):

=====================================  =========================================================
Part                                   Figure
=====================================  =========================================================
top-level tests (269)                  8,595 s of simulation (7,370 s CPU), Application 5,934 s,
                                       Management 2,720 s; longest ``irq_random_fast``
                                       (Application) 524 s; Spike, compiles and the runner's
                                       own work 242 s in all
unit tests (173)                       325 s of simulation
core testbench builds                  C++ compile after verilation 431 s (Application) and
                                       255 s (Management)
unit bench builds (44)                 3,896 s together; ``tb_elm_issue`` (Application issue
                                       bench, 35 MB of C++ in two files) 1,480 s, then
                                       ``tb_elm_dcache`` 211 s and ``tb_elm_mmu_tlbs`` 173 s
waiting                                the runner built each unit bench inside the first test
                                       that needed it, and every other test of that bench
                                       waited in its worker: the unit tests' recorded
                                       durations add up to 7,204 s for 325 s of simulation,
                                       about 6,900 worker-seconds idle (the three Application
                                       issue-queue tests 830 s each)
=====================================  =========================================================

Builds measured one at a time in a machine slot (8 cores, load average 9 to 13 from other
work throughout, so the figures vary by some tens of percent): wall time, CPU time of the
build's processes, and the largest process.

========================================  ==========  ==========  ===============
Build                                     Wall        CPU         Largest process
========================================  ==========  ==========  ===============
Management core testbench, -j 2, -Os      193 s       306 s       894 MB
Management core testbench, -j 8, -Os      194 s       316 s       459 MB
Management core testbench, -j 8, -O1      176 s       253 s       467 MB
Management core testbench, -j 8, -O2      230 s       448 s       527 MB
``tb_elm_issue_mgmt``, -j 2, -Os          58 s        106 s       458 MB
``tb_elm_issue_mgmt``, -j 8, -Os          39 s        120 s       339 MB
``tb_elm_issue``, -j 8, -Os               578 s       875 s       1,649 MB
``tb_elm_issue``, -j 2, -O1               121 s       206 s       748 MB
========================================  ==========  ==========  ===============

Simulation CPU time of three Management tests on those core builds (the runner's seeds and
arguments; two runs where given, the second with the four builds taking turns test by test):

============================  ================  ===========  ==============  ===========
Build                         ``smode_demand``  ``c_sort``   ``rand_big_a``  Sum
============================  ================  ===========  ==============  ===========
-j 2, -Os                     95.3 s            43.3 s       42.8 s          181.4 s
-j 8, -Os (two runs)          86.8, 82.7 s      41.6, 40.1   47.6, 49.7      176.0, 172.5
-j 8, -O1 (two runs)          74.3, 78.8 s      34.5, 33.5   40.8, 48.3      149.6, 160.6
-j 8, -O2 (two runs)          76.3, 80.1 s      43.4, 35.1   42.1, 46.8      161.8, 162.0
============================  ================  ===========  ==============  ===========

Two builds at the same ``-Os`` differ by up to 16 % on one test, so a single figure is inside the
noise of the loaded machine; summed over the three tests ``-O1`` was the fastest in both runs (7 %
and 15 % under ``-Os``). It also compiled the Management testbench with a fifth less CPU time, and
the Application issue bench with a quarter of it (``-j 2 -O1`` against ``-j 8 -Os``). ``-O2``
compiled with 42 % more CPU time than ``-Os`` for no gain over ``-O1``. ``-j 8`` did not shorten
the Management build on the loaded machine (the build got about 1.6 cores' worth of CPU time either
way) but halved its largest process; the core testbenches keep it, as the builds every top-level
test waits for, which take the cores that free up. With the runner's options (``-j 8``, ``-O1``)
the Management testbench built in 121 s in the runner's run below; the Application testbench was
not measured with them.

Runs of the present runner (Management, ``-j 2``, in a machine slot): ``run_tests.py --top-only
--cfg management --filter bench_``: the core testbench built in 121 s, then "4 passed, 0 failed"
with the cycle counts of the fresh-clone run, test for test (load-to-use 2.999 cycles per load, 5
cycles from branch resolution to rename, FMA chain 4.070, ALU chain 1.328), exit status 0;
``--unit-only --filter sync``: four bench builds of 11 to 14 s each (25 to 30 s at ``-Os`` in the
fresh-clone run), "4 passed, 0 failed", exit status 0. A dry run of the runner with its builds and
simulations replaced by stubs showed the order of the build tasks (longest first by the committed
durations) and the line of a known failure that passes (``UNEXPECTED PASS``, counted as failed,
exit status 1).

Not measured: a whole ``make test`` or ``.ci/run`` with this schedule (the machine is shared);
the test phase's ``-j`` (the runner's runs here were limited to ``-j 2``; each test is one
single-threaded simulation, so ``nproc`` workers keep every core busy once the builds are done).
Without the idle waits and with the longest tests first, the run is bounded by the top-level
simulations: 7,370 CPU seconds at ``-Os`` are 15 minutes of eight cores even if every build
took no time, so ten minutes is out of reach on this machine with this list
(``doc/known_issues.rst``).

Where a top-level test's CPU time goes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Profiled with ``perf record -F 250`` (the software clock event: this machine's virtual CPUs
have no hardware counters) on the runner's builds and command lines, whole runs, shares of the
samples by function. Revision fea3651 (before the changes below) and after them with the
Verilator runtime at ``-O2`` (its ``-O3`` figures follow the next table). The two columns of a
test ran at different times (load average near 30 for fea3651, near 15 after), so their CPU
seconds do not compare; the side-by-side figures are in the next table.

==========================================  ===========  ===========  ===========  ===========
Part of the samples                         ``smode_demand``,         ``smode_kernel``,
                                            Management                Application
------------------------------------------  ------------------------  ------------------------
\                                           fea3651      after        fea3651      after
==========================================  ===========  ===========  ===========  ===========
CPU seconds of the run (user)               82.2         77.0         175.6        81.2
Logic in Verilator's "act" region           34.3 %       20.9 %       45.4 %       18.6 %
of which combinational                      20.6 %       1.6 %        37.9 %       3.6 %
Logic in the "nba" region                   34.7 %       42.8 %       39.6 %       55.7 %
Runtime: assertion-control queries          10.1 %       15.7 %       5.2 %        12.0 %
Runtime: scheduler, other; TB classes       10.2 %       11.6 %       5.8 %        7.5 %
libc, libstdc++, kernel                     6.2 %        5.2 %        2.4 %        3.3 %
Spike (``libriscv.so``)                     2.6 %        3.9 %        0.8 %        1.8 %
Co-simulation glue (``dv/cosim``)           0.7 %        0.4 %        0.2 %        0.2 %
==========================================  ===========  ===========  ===========  ===========

The testbench's classes (scoreboards, the AXI and snoop models' queues, the covergroups) are
under 1 % each; the testbench's per-cycle module code is compiled into the same region
functions as the core's, and this profile does not separate the two (a ``--prof-cfuncs`` build,
which would, was not made: it waited 40 minutes for a machine slot and was given up). Process
start and the Spike reference run are outside these figures (the runner's few seconds per test).

The "act" share was the waste. Verilator evaluates in its "act" region all logic that may change
a clock or an awaited event, and copies into it every piece of combinational logic that reads a
variable written there; the copies run at every event of the variables' writers, here both
clock edges, the reference clock's edges and every delay, besides the "nba" evaluation after the
rising edge. The testbench's suspended processes wrote
core state and the main block's variables: the power-up process the LSU's stage registers, the
final clean sequence the halt, hold and clean-request nets (``force``), the reset-under-traffic
process waited on the main block's cycle count. In the generated Application model 108,000
lines of combinational "act" code (the issue queues, dispatch, the ROB, the LSU and the D-cache
pipes) were evaluated at every event; after the change 20,000 lines, at the rising edge only
(counted in the generated C++). The rest of the time is the core's own evaluation ("nba", and
the flops Verilator now evaluates in "act", once per edge) and Verilator's runtime.

Changes, none of which changes a check (``dv/tb/tb_elm_core.sv``, ``dv/cosim/elm_cosim.cc``,
``dv/scripts/run_tests.py``):

- The resets of ``+reset_at`` and ``+powerup_runs`` are asserted by a process that writes nothing
  but the resets and waits on no variable of the main block; the payloads are written in a block
  on the reset's fall, the program restarts in a block on the release of both resets, and the
  final clean sequence is a state machine the main block steps at each rising edge, forcing the
  nets from there. Order in time: a power-up request is taken 617 ps after the edge at which the
  main block makes it (before, at that edge or the next); the reset under traffic waits for an
  edge that leaves a read and a write open as seen 617 ps after it, when the AXI model has taken
  that edge (before, as seen at the edge: ``reset_traffic`` Management was reset at cycle 5,942
  with one read and one write open before, at 5,941 with one and one now).
- The Verilator runtime (``verilated.cpp`` and its companions) of the two core testbenches
  compiles at ``-O3`` instead of ``-Os`` (``-O2`` in the measurements below, ``-O3`` after
  them): each concurrent assertion of the core asks it every cycle whether assertions are on.
  The unit benches keep ``-Os`` (their tests simulate for seconds; the compile of the runtime
  at ``-O3`` was not timed).
- The co-simulation formats a slot's text only for a failure message, keeps the core's CSR
  state in an array by address (still compared in ascending address order), and no longer looks
  the privilege level up in Spike's CSR file, which threw an exception (caught) at every state
  check.

Checks shown to fire after the changes, each a planted bug in a copy of the tree (a plusarg in
the copy turns it on; Application testbench; ``run_tests.py --top-only --cfg application
--filter _plant`` on the copy, "0 passed, 5 failed"):

- the D-cache's clean sweep writes back the dirty lines of way 0 only
  (``rtl/dcache/elm_dcache_clean.sv``, ``dirty_vec``): ``c_sort`` fails with "MEMORY SCOREBOARD:
  final image differs at 0000000080011700: AXI memory 0000000000000000, Spike
  0000000000000063" (the final image after the clean sequence);
- no restart of the program after the reset under traffic: ``reset_traffic`` fails with "COSIM
  MISMATCH at cycle 22304 ... PC: core pc 0000000080000000 ...; Spike is at pc
  00000000800000a8" (the reset's restart path);
- no payload deposit at the power-up reset: ``first_lr`` (``+powerup_runs=99``) fails with "lsu
  case stale_amo never occurred (counter 0)";
- the core's mscratch given to the co-simulation with bit 0 flipped from cycle 2000: ``c_sort``
  fails with "CSR 340 after cycle 2003: core 32be2b7089643b8a, Spike 32be2b7089643b8b";
- a trace slot's destination value with bit 4 flipped from cycle 3000: ``c_sort`` fails with
  "destination value: core pc 00000000800000b0 insn 000002a1 x5=0000000080001668; Spike: pc
  00000000800000b2 priv M x5=0000000080001678" (the slot's text, now formatted only on a
  failure).

CPU seconds of the simulations of the twenty longest top-level tests (by the committed
durations), before (fea3651) and after the changes (runtime at ``-O2``), measured side by side:
``run_tests.py -j 1 --top-only --filter NAME ...`` with the twenty names, one runner per tree (the
before list split over two runners of ``-j 1`` so that it finished in the hour), 2026-12-21
15:05 to 16:30 UTC on the shared machine (load average 10 to 20 from other tasks' synthesis,
layout and test runs beside it; the CPU time of a simulation grows with the load, so the
figures hold for that load only). All twenty passed in both, with the same figures where the
runner prints them (``bench_sort_hash`` 1.989 IPC, 261,349 instructions in 131,367 cycles; the
ordering-violation counts equal test for test).

======================================  ==========  ==========  ======
Test (CPU seconds)                      fea3651     after       ratio
======================================  ==========  ==========  ======
``irq_random_fast`` (Application)            877.5       371.4    2.36
``bench_sort_hash`` (Application)            209.9       126.9    1.65
``irq_random_fast`` (Management)             274.4       255.1    1.08
``sv39_misaligned`` (Management)             192.1       174.5    1.10
``smode_kernel`` (Application)               147.3        84.7    1.74
``smode_demand`` (Application)               208.8        91.9    2.27
``irq_dev_load`` (Application)               216.9        87.1    2.49
``irq_load_miss`` (Application)               99.0        37.8    2.62
``reset_traffic`` (Application)              160.6        57.0    2.82
``race_flush_ecc`` (Application)             181.8        74.0    2.46
``c_crc_hash`` (Application)                 107.2        35.9    2.99
``race_irq_device`` (Application)            142.7        53.1    2.69
``race_sfence_ad`` (Application)             127.1        55.5    2.29
``sv39_sfence_asid`` (Application)           109.2        41.3    2.64
``safety_mmu_inject`` (Application)           72.3        30.9    2.34
``smode_demand`` (Management)                 71.6        48.8    1.47
``c_sort`` (Application)                      71.3        31.8    2.24
``sv39_svadu`` (Application)                  80.0        34.4    2.33
``race_walk_squash`` (Application)           104.7        47.5    2.20
``race_irq_device_mei`` (Application)         99.1        43.0    2.30
Sum                                         3553.5      1782.6    1.99
======================================  ==========  ==========  ======

The twenty together took half the CPU time; the Application tests 1.65 to 3.0 times less, the
Management ones 1.1 to 1.5 times less: their "act" logic was a smaller part, and the
assertion-control queries a larger one. The
runtime at ``-O3`` (compiled in a copy of each build, run side by side with the ``-O2`` one,
same command lines): ``smode_demand`` (Management) 45.3 against 49.2 CPU seconds, the queries'
share 8.8 % against 15.0 %; ``smode_kernel`` (Application) 59.0 against 67.7 seconds, 5.5 %
against 11.5 %, the same cycle counts; the runner now builds with it.

Regression on the changed testbench: the twenty tests above; every Management test of
``dv/tests/top.list`` (the runner's ``--top-only --cfg management -j 2`` on the build of the
changed testbench with the runtime at ``-O2``, its build step skipped: "137 passed, 0
failed"); ``reset_traffic``, ``first_lr``, ``first_amoor`` and ``bench_load_use``
(Application), passed, ``bench_load_use`` with the same figure (2.995 cycles per load, loads
retired in cycles 914-3978). The other Application tests were not run on it. The present
runner (runtime ``-O3``) built the Management testbench from scratch in a machine slot (802 s
at a load average near 37) and ``run_tests.py --top-only --cfg management --filter
bench_load_use --filter reset_traffic --filter misaligned_access`` passed, "3 passed, 0 failed"
(load-to-use 2.999 cycles per load, loads retired in cycles 1337-4405, as at fea3651); its
Application testbench was not built from scratch.

Not measured: the whole ``make test`` and ``.ci/run`` (the machine was shared with seven other
tasks throughout, so a run of ``-j 8`` would have measured them too), hence no new committed
``dv/tests/durations.json``; the build times (the builds waited for and ran in machine slots
under changing load: Management 162 s before, 223 s and 353 s after, Application 388 s before
and 400 s after, the runner's build lines, not comparable); the runtime's ``-O3`` compile time
on its own.

Sign-off runs
-------------

Runs of ``make sta`` and ``make pnr`` (OpenROAD-flow-scripts with ASAP7, OpenROAD 26Q2), each
with the revision it measured.

``make sta`` on a small netlist (the script of ``syn/sta.tcl`` before and after it judged the
worst path over every path group; the netlist was built in a scratch folder, not in the
repository): ``elm_core_top`` holding ``u_core/u_safety`` with five ``DFFHQNx1`` flops under
``syn/elm_core.sdc``: a reference-clock flop into a core-clock flop through 20 ``BUFx2`` (the
crossing, held to 2,500 ps by ``set_max_delay``), a core-clock flop into another through 96
``BUFx2``, and a core-clock flop to the output port through 75 ``BUFx2``. Run as ``make sta
STA_UNITS=safety STA_RESULTS=<folder of its database> STA_RPT=<report>`` and, for the old
script, the same ``openroad`` command with the old ``syn/sta.tcl``:

==============================  =================================  ===========================
Figure                          Old script                         New script
==============================  =================================  ===========================
unit ``safety``                 +1,890.3 ps (the crossing, group   -124.6 ps (core clock,
                                "path delay", returned first)      worst of 2 groups)
core-clock path (second group)  -124.6 ps, printed, not judged     judged
output port                     -57.7 ps, printed, not counted     -57.7 ps, counted
verdict                         exit 0, "0 with negative slack"    exit 2, FAIL: safety,
                                                                   outputs
==============================  =================================  ===========================

The same netlist with 60 and 40 buffers in the two core-clock chains passes with the new
script (+829.8 ps and +843.7 ps, last line ``sta: PASS``, exit 0); a unit with no endpoints
(``STA_UNITS="safety biu"``) and a missing database each fail ``make sta`` with their reason.

``make pnr-elm_decode`` with the first form of the unit constraints (port delays counted from the
ideal clock edge, minimum input delay 20 ps): stopped in clock tree synthesis (the resizer's
buffer limit, ``RSZ-0060``, after 985 hold buffers): every input-to-register path then had to
cover the unit's whole clock insertion delay (worst hold -157.9 ps, a reset pin). The port
delays now count from the clock at one of the unit's registers (``syn/elm_unit.sdc``).

``make pnr-elm_decode JOBS=4`` on revision 4171adf (RTL of this revision; port delays and the
pass-through bound counted from one of the unit's registers): 4,909 cells, 4,966 nets routed
(4,965 counted by global routing before a hold buffer was added), no DRC violation; slow corner
(WC) setup -56.2 ps, hold +28.5 ps; fast corner (BC) setup +74.3 ps, hold +11.1 ps: FAIL. The
worst path is the pass-through ``dec_ready_i`` to ``fetch_ready_o``: its bound of 250 ps had
lost the reference register's clock latency (157 ps at the slow corner after clock tree
synthesis), which OpenSTA adds on the input side of a ``set_max_delay`` but not on the output
side. The maximum port delays now count from a virtual clock (revision a5108ce). The routed
layout timed again with those constraints (OpenROAD on ``6_final.odb`` and its extracted
``6_final.spef``, propagated clocks, the reference pin the layout's constraints had chosen; a
one-off script, not laid out again): WC setup +86.2 ps (the same pass-through), hold +28.5 ps;
BC setup +147.2 ps, hold +11.1 ps.

``make pnr-elm_dcache_ptw JOBS=4`` on revision a5108ce (the present constraints): 2,954 cells,
3,182 nets routed (3,176 counted by global routing), no DRC violation; WC setup -268.8 ps, hold
+11.4 ps; BC setup -32.4 ps, hold +3.9 ps: FAIL. Worst path: ``lsu_req_i[77]`` to
``dc_req_o[119]``, a pass-through (input buffer, XOR and two OR4 of the lock's page-offset
compare, the request select, output buffer), bound 2,750 ps with both port delays of 1,250 ps.

``make pnr-elm_dcache_ptw JOBS=2`` on revision 27ab45c (the last pipe's request select a
register decided in the cycle before, the lock's page-offset compare in DC1 on registers; the
present constraints; the later RTL changes of this revision are in assertions only, outside
synthesis), run at low priority beside other layouts and builds: 3,016 cells, 3,238
nets routed, no DRC violation; WC setup +16.4 ps, hold +25.2 ps; BC setup +116.8 ps, hold
+7.5 ps: PASS (``syn/pnr_check.py``). Worst setup path: ``clean_req_i`` to ``dc_req_o[130]``
(the last pipe's request valid bit), a pass-through of input buffer, OR3, NAND2 and output
buffer: 183.6 ps against 200 ps (the 250 ps bound less 50 ps setup uncertainty). Worst hold
at both corners: ``rst_ni`` to ``lock_q`` (removal check).

``make pnr-elm_biu JOBS=4`` (``NumPorts 4 InstrPorts 8 PrivPorts 4``) on revision d10ab43 (the
constraints of a5108ce), recorded after global routing, its detailed routing not finished:
10,907 cells from synthesis; worst setup -386.6 ps after clock tree synthesis and -402.7 ps
after global routing, hold +5.2 ps; worst path ``port_req_i[956]`` to ``port_rsp_o[136]``, a
pass-through of 13 gates.

``make pnr-elm_biu JOBS=2`` (the same parameters and constraints) with the registered AR and AW
grants (``doc/units/biu.rst``, "Registered grants"), two runs of about 44 minutes each:

* RTL of revision 2e6d8ff: 12,205 cells from synthesis, 14,757 after layout, 15,395 nets
  routed, no DRC violation; WC setup +197.7 ps, hold +4.6 ps; BC setup +719.8 ps, hold
  -0.7 ps: FAIL, on ``timeout_i[8]`` to ``u_table.timeout_q[8]`` (an input buffer and the
  flop that copied the timeout register; its 16 bits had -0.7 to +7.6 ps at the fast corner,
  every other data pin +17.8 ps or more). Global routing had setup +135.5 ps, hold +1.3 ps.
* Revision 9fa8f76 (the timers read ``timeout_i`` itself): 12,151 cells from synthesis,
  14,649 after layout, 15,289 nets routed, no DRC violation; WC setup +225.4 ps (a W-order
  pointer flop to ``port_rsp_o``, the output's half of the period), hold +4.3 ps; BC setup
  +740.0 ps, hold +1.9 ps (both hold figures are reset removal checks; data pins +53.7 ps WC,
  +19.2 ps BC): PASS (``syn/pnr_check.py``).

Pass-through paths, counted by OpenSTA (``find_timing_paths -from`` every input but the clock
``-to`` every output, unconstrained paths included, slow-corner Liberty, a one-off script) on
the synthesized netlist of each revision: none on 2e6d8ff; paths to 8 output bits on the revision before it
(``make`` of the flow's synthesis step for the unit in a scratch copy), the worst ending at
``port_rsp_o[136]`` with -486.5 ps against the 250 ps bound before placement.

RAM macros of the commit, D-cache and MMU arrays
------------------------------------------------

The ROB's payload, predictor-state and trace banks, the D-cache tag copies and the L2 TLB ways
are RAM macros on ASAP7 (``ForceMacro``; ``doc/architecture.rst``, "Storage"). Simulation uses
the generic wrappers, on which ``ForceMacro`` has no effect, so no top-level or unit bench of
those units changes; ``unit:elm_ram_asap7`` (the ASAP7 wrappers with the macro models) holds
each of their shapes as a forced macro with the macro count of its best-area tiling, typed in
from the platform's macro table: one-port 64 x 45 (2 x ``fakeram_32x46``) and 16 x 102 (3);
two-port 16 and 24 rows of 135, 35 and 64 bits (3, 1 and 2 ``fakeregfile_32x46``) and 16 x 192
(5). The two-port bench writes 224 random bits per word (96 before), so every column of a
five-column tiling takes random data. That no product instance falls back to flops is not
checked by a test: the out-of-context synthesis reports of ``doc/architecture.rst`` ("Cell
budget") show the macros.

``run_tests.py --unit-only --filter ram`` on revision 860b7b8: ``unit:elm_ram`` and
``unit:elm_ram_asap7`` pass.

Planted bugs (deliberate test bugs, each applied to a scratch copy of the tree, never to the
product), each run with this revision's bench and with the bench before it:

==============================================================  ===============================
Planted bug (old text -> new text)                              Caught by
==============================================================  ===============================
``elm_ram_2p``: macro columns past the third write the third    ``unit:elm_ram_asap7`` (ram_2p
column's data, in the write data of ``gen_col``:                16x192: read data differs in
``gc*MacroWidth`` -> ``((gc < 3) ? gc : 2)*MacroWidth``         its upper columns); the bench
                                                                before passes (no two-port shape
                                                                of more than two columns)
``elm_asap7_ram_pkg``: ``fakeram_32x46`` left out of the best   ``unit:elm_ram_asap7`` (ram_1p
fit, in ``best_macro_1p``: ``count <= MaxMacros &&`` ->         16x102: 5 macros, expected 3);
``count <= MaxMacros && idx != 9 &&``                           the bench before passes
==============================================================  ===============================

Rename ready without the kill
-----------------------------

``dec_ready_o`` of ``elm_rename`` leaves out the flush and the mispredict
(``doc/units/decode_rename.rst``, "Stalls"). Rename relies on decode dropping its group in every
kill cycle whatever the ready says; ``a_kill_drops_group`` (``elm_rename``) checks that from
rename's side: in the cycle after a flush or a mispredicting ``br_update_i``, ``dec_valid_i`` is
all zero. The rename unit bench's decode model (``rn_tb_gen``) now offers no group in the cycle
after a kill, as decode does.

Run on the RTL of this change (``BUILD_DIR=... python3 dv/scripts/run_tests.py -j 2 --unit-only
--filter rn_``, and ``--top-only --list`` of a list with the lines of ``dv/tests/top.list`` for
``bench_branch``, ``rand_branchy``, ``rand_traps``, ``rand_alu_mem_a`` and ``irq_load_miss`` and
both ``bench_sort_hash`` lines, Application from ``dv/tests/top.list`` and Management from
``dv/tests/nightly.list``; Verilator 5.052): the nine rename unit tests pass, and the twelve
top-level runs pass with the same figures as on the revision before (the same runner and list on a
copy of it): ``bench_sort_hash`` 1.989 IPC (131,367 cycles, Application) and 1.181 IPC (221,239
cycles, Management), ``bench_branch`` 8 and 6 cycles from resolution to rename, and
``rand_branchy``, ``rand_traps``, ``rand_alu_mem_a`` and ``irq_load_miss`` passing with the same
ordering-violation counts (23 and 4 in ``bench_sort_hash``, 0 in the others).

Planted bug (deliberate test bug, in a scratch copy of the tree, never in the product): in
``elm_core`` decode's flush without the branch redirect, ``.flush_i(flush | br_redirect.valid)``
-> ``.flush_i(flush)``. ``bench_branch`` and ``rand_branchy`` (Management, ``--top-only --cfg
management``) each fail at their first mispredict on ``a_kill_drops_group`` ("Assertion failed in
tb_elm_core.u_dut.u_rename.a_kill_drops_group"). The bench's decode model of the revision
before (a new group may come in the cycle after a kill), in a scratch copy with this RTL: the four
Management rename unit tests (``--unit-only --filter rn_mgmt``) fail on ``a_kill_drops_group``
at simulation times 85 to 245.

Mutant 8 of ``dv/mutants/mutants.tsv`` (the kill without its mispredict term, on line 113 of
``elm_rename.sv``, which the change keeps there), applied by hand to a scratch copy of this RTL:
``unit:rn_mgmt_mis`` kills it ("dis_valid_o[0] exp 1 got 0", cycle 20).

Not built yet
-------------

- Interrupt tests run only with the co-simulation (the reference trace of Spike alone has no
  interrupts). The bus-error interrupt (cause 16, a custom local interrupt) has no Spike model:
  one on the trace fails the co-simulation.
- No top-level test covers the line holds (a snoop under an AMO window or the walker's A/D
  lock); the D-cache unit bench does (``dc_*_amo_snoop``, ``dc_*_ad_snoop``,
  ``dc_*_lock_refill_snoop``; ``doc/known_issues.rst``). The end-of-test write-back uses the
  D-cache's clean sweep, not Clean snoops.
- Sv39 (use case 1): the random streams under Sv39 (``rand_vm_*``) run FP and AMOs in U mode
  only, under an S-mode kernel that takes the delegated faults and switches ASIDs (the
  ``svadu`` streams rewrite the data leaves at each switch); none runs in S mode under
  translation.
- FP not covered: FP loads and stores that fault or are misaligned, FP instructions with
  mstatus.FS = Off other than the one in ``trap_illegal``. (mstatus.FS and SD after FP writes
  are compared with Spike after every retirement cycle by the co-simulation.)
- Reset under traffic: one reset per test, with the memory reloaded from the ELF before the
  program runs again; a reset that keeps the memory, a second reset, and reset while the
  safe-state handshake is in progress are not tested. The random initial state is drawn once,
  at time 0.
- Coverage: toggle coverage is not collected; ``make coverage`` was run in the Management
  configuration only (see Coverage results).

Store-set training from a registered request
--------------------------------------------

``elm_lsu_ssp`` registers the training request of an ordering violation before its SSIT read
and write (one cycle later than before); ``a_train_written`` checks that a registered request
is written unless the periodic clear takes it. A copy of the tree with the load's SSIT valid
bit left unwritten (a deliberate test bug in a scratch copy) fails ``litmus_lb_fence``
(Management) on ``a_train_written`` (simulation time 3843751). The product's
runs with the change are those of the merged revision's ``make test``.

A register read's request that follows its reader
-------------------------------------------------

The safety unit's hardware-error request of a register read follows its reader
(``doc/units/safety.rst``, "Precise hardware-error request"): it holds the oldest reader's branch
mask, is dropped by a mispredict that squashes that reader and is shown to commit only when no
branch older than the reader is unresolved. Before it (revision 9f88535) the request ended only
at the acknowledge or a commit flush, so a wrong-path reader in a trap handler gave a second
exception for one error.

Runs (``dv/scripts/run_tests.py``, Verilator 5.052, both configurations unless named):

* ``safety_rf_wrong_path`` (``--top-only --filter safety_rf_wrong_path``): passes on revision
  2637d89 (the mended RTL), Application 62,690 cycles and Management 63,218, each variant with
  its one exception at an ADD and the record counting two reads (the ADD's and a wrong-path
  store's). On 9f88535 with the test copied in it fails in both configurations with exit code
  10: after the exception at the ADD (``mepc`` 0x8000050c, ``mtval`` 0) a second one in variant
  0's handler, ``mepc`` 0x80000800 (its load, at the ROB head), ``mtval`` the candidate register;
  a scratch copy of the program that starts at variant 1 fails with exit code 11 there. AXI
  seeds 1 to 12 of the final program pass in both configurations on the mended RTL.
* Safety unit bench (``--unit-only --filter safety_``): 38 passed (the three ``*_hwerr_br`` tests
  are new; ``doc/units/safety.rst``, "Checked", has the planted copies).
* Issue unit bench (``--unit-only --filter iq_``): 8 passed; the new ``iq_app_parity`` and
  ``iq_mgmt_parity`` and every random test check the parity events, ``rf_err_mask_o`` among
  them, against the bench's own parity model (``dv/unit/issue/iq_tb_par.svh``), which drives the
  injection requests. The bench had checked no parity event before.
* ``--top-only --filter safety_`` on 9bbb110: 26 passed and the six listed
  ``safety_hwerr_head_dev_*`` known failures with their figures as before.

Planted bugs (deliberate test bugs, each in a scratch copy of the tree, never in the product):

* ``safety_rf_wrong_path`` (Management): ``hw_err_kill`` forced to 0 (and so past
  ``a_hw_err_killed``): exit code 20, a trap inside the 16 branches at ``skip``; ``hw_err_drop``
  without ``hw_err_kill``: stopped first by ``a_hw_err_killed``; the ALU's hardware-error cause
  ``ExcIllegalInsn``: exit code 30; ``epc`` of an exception the PC + 20: 40; the ALU exception's
  ``tval`` its result: 50; ``hw_err_pending`` forced to 1: 60; the ALU exception dropped: 80
  (after 2,000 attempts); the store-data operand's parity flag dropped: 90 (record count 1);
  MRET illegal in M mode: exit code 10 (not 20: a disarm request's return traps first). Not
  caught: an injection ARM not cleared when it fires (the test passes; ``safety_app_inj`` of
  the unit bench catches it). The store-area check (exit code 70) was not shown to fail: the
  one store-queue plant tried (a killed entry kept) hung the core, ended by the testbench's
  no-retire watchdog at cycle 20,291.
* Issue unit bench: OR instead of AND of the readers' masks; the masks before the RF cycle's
  resolution; ALU readers counted; each of the FP misc port's integer operand, a store-data port,
  an address pipe's ``rs2``, the misc port's FP operand and the FMA ``rs3`` left out of the mask;
  the trap bit without the FP misc port's integer operand; the FP event's register from port 0;
  the ALU exception without ``rs2``; the FMA ``rs1`` flag not qualified by the FMA bypass; an
  address pipe's ``rs1`` flag not qualified by its valid; in ``elm_prf`` an injection firing on
  any write while armed, the read check without the parity bit, a bypassed read checked: every
  one caught by ``iq_mgmt_rand_1``, ``iq_mgmt_rand_2`` and ``iq_mgmt_parity`` (the mask plants
  also in Application).
