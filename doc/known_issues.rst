Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. Tests listed in ``dv/tests/known_fail.list`` are reported by ``make test`` as known
failures and are not counted as failed.

Features not built yet
----------------------

- Snoop channel: the D-cache side is built; in ``elm_core`` the LSU's AMO read-write window
  (``elm_dcache.amo_window_i``) is tied low and the D-cache's line-invalidation notice
  (``dc_snoop_inv_from_dc``) is not read by the LSU yet, so a snoop may split an AMO's read
  and write and load-load ordering under snoops is not kept (the LSU side is separate work).
- Snoops are served one at a time (no second snoop is accepted before the first response).
- No D-cache unit test isolates the clearing of the LR reservation by an invalidation when the
  line is refilled into another way before the SC (the allocation rule clears it in the tested
  cases, so a planted removal of the invalidation rule went unnoticed).
- The top-level testbench's snoop agent is off in every top-level test (``+snoop_pct`` unset);
  use case 4 runs in the D-cache unit bench only.
- Store-set dependence prediction is not built; memory micro-ops issue strictly in age order.
- D-cache: the precise exception of a load answered with ``ecc_err`` is the LSU's part, and
  no top-level test injects into the D-cache yet; the safety unit's one-entry pending
  register per error port can drop a D-cache event that follows the previous one within its
  selection time; two single-bit errors in one write-back beat report only one.
- Fault injection: hooks in the I-cache and D-cache tag and data arrays; the TLBs, walk
- Snoop channel: not built; the D-cache never raises ``snoop_rsp_o.req_ready`` (use case 4),
  and the LR reservation is not cleared by snoops.
- Memory pipeline: stores are not split into a store-address and a store-data part (a store
  issues when its base and data are both ready): the data part needs a register-file read
  port of its own in ``elm_issue``, which the LSU does not own.
- Memory pipeline: the AG/DC1 retiming of the D-cache request side (micro-TLB match
  registered, physical page, tag compare and PMP in DC1) is not built, because the D-cache
  request side is changed at the same time; the plan is in ``doc/units/lsu.rst``. Refill data
  for merged loads still replays them through the pipe, a micro-TLB miss still refetches from
  the ROB head, and committed stores still drain through the last address pipe.
- The D-cache does not drive the LSU's ``snoop_inv_i`` yet (tied to zero in ``elm_core``), so
  the load-load ordering marks on invalidations are built but never exercised.
- ``ev_viol_o`` and ``ev_snoop_o`` of the LSU (ordering violations, load-load refetches) are not
  counted by the testbench yet, so the test report gives no violations per thousand
  instructions.
- D-cache double-bit errors are reported but not recovered (no refetch or precise
  hardware-error policy); D-cache events reach the safety unit without the array, the dirty
  state or the write-back address, so they are recorded as uncorrected data errors, never
  fatal, and never request the precise hardware-error exception.
- Fault injection: hooks only in the I-cache tag and data arrays; the D-cache, TLBs, walk
  cache, register files and ROB have none. The precise hardware-error exception is built but
  no array requests it, and no top-level test takes it.
- A write whose W beats the slave stops accepting once the bus interface's two-beat W slice is
  full is reported as a bus timeout, but its requester is not answered and the safe-state
  drain cannot abandon it (cutting the W stream would corrupt the next write's data).
- Hardware performance events: rename stalls are one event (the rename unit exports no stall
  cause); events 1-10 count at most once per cycle, not per pipe.
- The counter-enable test from S and U cannot be compared with Spike by the runner, which
  passes ``--isa=rv64gc`` (no Zicntr, Zihpm) to every test; the test runner has no per-test
  ISA string.
- The interrupt bound at a head AMO, LR, SC or crossing store is that access's own completion
  (a cache miss, bounded by the bus response timeout); only a waiting head load is squashed.
  only a D-cache tag-parity loss of a dirty line requests it, and no top-level test takes it.
- Write-back bus-error records carry address 0 (the bus interface keeps no write addresses).
- The L2 TLB parity event is not connected to the safety unit.
- MMU: hardware A/D update is off (no ``menvcfg.ADUE``): a leaf with A = 0, or D = 0 for a
  store, page-faults, as Spike's default model does. SFENCE.VMA always flushes every
  translation (its operands do not reach commit). Fetch PMP is checked per 16-byte block.
- Write-back bus-error records carry address 0 (the bus interface keeps no write addresses).
- L2 TLB: its parity event reaches the safety unit, but it has no fault-injection hook.
- MMU: fetch PMP and fetch permission are checked per 16-byte fetch block, not per
  instruction: a PMP region boundary inside a block faults the whole block (the I-cache's
  lookup is the front end's).
- MMU: the hardware A/D update (``menvcfg.ADUE`` = 1) is atomic against this hart's accesses
  only; the D-cache's snoops, when built, must hold a snoop of the walker port's locked line.
- MMU: the LSU's head sequencer does not tell the walker port that it holds the pipes, so a
  walker lookup or A/D update can fall between the passes of an AMO, LR or SC at the head.
- MMU: an SFENCE.VMA with rs2 = ASID clears every non-global L2 TLB entry (ASIDs live in the
  RAM only), more than the specification requires.
- MMU: no test yet catches a walker lookup during the FENCE.I clean sweep (a planted fault
  that removes the walker port's hold survived ``smode_demand``; the D-cache's assertion and
  the port's own assertion are the only checks).
- MMU: no directed top-level tests yet of the races "SFENCE.VMA during an A/D update" and "a
  walk completing for a squashed load" (the stale-walk rule is checked by the unit testbench).
- Misaligned loads and stores are not translated: under Sv39 a misaligned access uses its
  virtual address, and the second pass of a crossing access the first address plus 8.
- Misaligned accesses that cross a doubleword are performed one at a time at the ROB head;
  a store to a line being refilled waits for the whole refill.
- Front end: the global history and return stack are repaired on a commit flush only when
  commit sends the flushed instruction's ``bp_meta`` with ``from_branch`` set and
  ``cf_kind = CfNone``; commit sends no predictor state yet, so replays, refetches, ordering
  violations and exceptions leave the speculative history and return stack as they were.
- Front end: fetch windows are aligned to 32 bytes (one BTB set per window); a window is not
  started at an odd 16-byte block with the next line's block (the I-cache's even and odd banks
  would allow it within a line, not across it: the next line needs a second tag and TLB read).
- Front end: fetch PMP and fetch permission are checked per window, not per instruction (an
  instruction across a region or page boundary takes the fault of the window it starts in).
- Front end: the I-TLB request is not registered and the way prediction is read after the
  next-PC select (the I-TLB lookup contract belongs to the MMU); the F1-to-F0 loop is planned
  at about 1.95 ns (doc/units/frontend.rst) but not timed after synthesis.
- Front end: the resumed window carries only the second taken branch F1 found in it if that is
  not a call or return; a call or return after a resumed conditional is predicted not taken.
- Front end: a BTB entry that F2 rejects (tag alias, modified code) is not invalidated; it
  costs a correction each time it is read.
- I-cache: parity is one bit per 32-bit data word and its predecode (not interleaved), and one
  bit per tag, so two flipped adjacent bits in one group are not detected; the adjacent-bit
  recovery test is not written. (The safety unit's syndrome rule, one bit per failing 32-bit
  data word, and its test of bit 5 would change with interleaved groups.)
- Front-end unit bench: way-prediction accuracy on two lines of one set is not measured; the
  pop-then-push form (CfCallRet) is classified but not generated by the random program.
- Rename: the registered list of pre-selected free registers and the registered "enough free"
  flag (``doc/units/decode_rename.rst``) are not built; allocation still counts and selects
  from the free vector in the rename cycle (2.34 ns after synthesis, before wires).
- Dispatch still reads the busy tables' next state with the wakeups of the same cycle, and the
  at-head check of the integer queue still compares ``commit_i.head_idx`` in the select cycle
  (``doc/units/issue.rst``, "Dispatch and the busy tables", "at_head micro-ops"): not built.
- Register files: the write register that takes the array write out of the single-cycle ALU
  loop (``doc/units/issue.rst``, "Register read") is not built; the ALU result still drives the
  array's write decode in its own cycle.
- Per-queue payloads (``int_payload_t``, ``fp_payload_t``): not built; every integer and FP
  queue entry and register-read slot still holds the whole ``uop_t`` (425 bits).
- Coverage, formal, mutants and pnr targets do not exist yet; CI runs ``make lint``,
  ``make test`` and ``make elab``. The covergroups of ``dv/coverage`` are not collected.
- A program whose ``tohost`` or ``fromhost`` lies in cacheable memory (the public riscv-tests
  environment) cannot be answered by the HTIF host without the snoop channel: the host's
  CleanInvalidate is never accepted and the test fails. Programs with the HTIF words in the
  device page (``dv/sw/link.ld``) are served.
- The lost-response tests with timers off (watchdog, safe state with no transaction open) and
  with the core clock stopped do not exist; the snoop tests on lines being refilled, evicted,
  reserved or in the store queue, with their counters, do not exist.
- The random generator has no S- or U-mode streams under Sv39 with page faults.

Tests that fail
---------------

- ``fault_lost_read``, ``fault_late_read`` (both configurations): the dropped read becomes a
  precise load access fault 263 cycles after its address handshake (programmed timeout 256,
  measured by the testbench from the trace), but the next load of the lost line faults again
  (exit code 8).
- ``fault_lost_walk`` (both): the walk's lost read becomes a load access fault 277 to 278
  cycles after the handshake, but the retried load does not return the data without a second
  fault (exit code 8).
- ``fault_lost_wb`` (both): the imprecise bus-error interrupt is taken 312 to 335 cycles after
  the dropped write's data (timeout 256), beyond the testbench's allowance of 32 cycles;
  ``fault_lost_wb_irq`` (the same program without the window) passes.
- ``snoop_random`` (both): the snoop channel is not built; the first random request is never
  accepted (the snoop model fails it after 2000 cycles).
- ``htif_vm`` (both): a supervisor store to the HTIF page (device memory) through a virtual
  address appears on the retire trace with its physical address; Spike reports the virtual
  address (``htif_vm_ram``, the same with tohost in cacheable memory, is not affected).

- ``mepc`` and ``sepc`` are not reset and read back with a random bit 0 until their first
  write (the privileged specification fixes bit 0 at zero); the co-simulation compares them
  with bit 0 cleared.
- The co-simulation cannot model the bus-error interrupt (cause 16): Spike has no such
  interrupt, so a write-back bus error on the trace fails the co-simulation.

- ``counter_enable`` (both configurations): needs Spike with ``_zicntr_zihpm``; the runner
  gives every test ``--isa=rv64gc``, under which Spike makes every counter read illegal.
- Safety-unit bench (``dv/unit/safety``): ``safety_app_records``, ``safety_app_lost``,
  ``safety_app_rand_1..3``, ``safety_mgmt_records``, ``safety_mgmt_lost``,
  ``safety_mgmt_rand_1..2``, ``safety_one_records``, ``safety_one_rand_1`` fail against the
  bench's reference model, which still follows the earlier specification: it expects a bus
  timeout record with address ``{write, port, id}`` and syndrome 0 (now the transaction's
  address, with ``{write, port, id}`` in the syndrome) and drops an event whose source's
  pending register is full (now merged into the waiting event and counted in its record). The
  model needs those two changes (``doc/units/safety.rst``, "Source IDs and severities" and "Records").
- ``sv39_svadu`` (both): the test runner runs Spike with one ISA string, ``rv64gc``, without
  ``_svadu``, so Spike keeps ``menvcfg.ADUE`` = 0 and takes the page faults that the core's
  hardware update avoids; the traces differ from the ``menvcfg`` read on. The same program's
  own checks pass on Spike with ``--isa=rv64gc_svadu`` (run by hand) and run on the core as
  ``sv39_svadu_self``.
- ``sv39_misaligned`` (both): the runner runs Spike with ``--isa=rv64gc``, where misaligned
  accesses trap, and cannot pass a per-test ISA string; the test needs
  ``--isa=rv64gc_zicclsm`` (Spike then performs misaligned accesses, as the core does).
- The memory scoreboard skips accesses that cross a page (it does not split them), so a
  program that reads with an aligned load the bytes a page-crossing store wrote fails it;
  ``sv39_misaligned`` rewrites those bytes with aligned stores first.

- ``fault_lost_read``, ``fault_late_read`` (both), ``fault_lost_walk`` (Application): the
  dropped read becomes a precise load access fault 8 to 25 cycles after the programmed
  256-cycle bus response timeout expires, but the program reads the trap cycle in its C trap
  hook, after a cold I-cache fetch of the handler (150 to 240 cycles under random AXI
  timing), and its window of timeout + 128 cycles is exceeded. The test's measurement is at
  fault, not the core; it stays listed until the program measures the trap itself.
- ``fault_lost_walk`` (Management): a speculative walk of a younger load reads the page-table
  line first (critical word first at another address of the line), and the testbench drops
  only a read of the exact address, so no read is dropped and no fault is raised.

- ``mepc`` and ``sepc`` are not reset and read back with a random bit 0 until their first
  write (the privileged specification fixes bit 0 at zero); the co-simulation compares them
  with bit 0 cleared.
- The co-simulation cannot model the bus-error interrupt (cause 16): Spike has no such
  interrupt, so a write-back bus error on the trace fails the co-simulation.

- The co-simulation is on by default but has not yet been run on every top-level test: the
  long tests and most of the Application configuration are unrun with it (machine load; the
  list of tests run is in the test plan, Co-simulation results). It costs about 40 percent of
  simulation speed (the CSR state is read and compared after every cycle with retirements).
- Coverage numbers have not been read: no testbench has been built with ``ELM_COVERAGE=1``
  yet (machine load), so the covergroups of ``dv/coverage`` are built into the testbench but
  their bins are unmeasured.

- ``irq_random`` (Application): the machine external and timer interrupts stayed pending and
  enabled for more than 1000 cycles, not taken, while a loop of 64 ``amoadd.d.aqrl`` retired
  (the co-simulation's limit for an interrupt not taken is 1000 cycles); the Management
  configuration takes them. ``irq_random_fast``, ``irq_random_safe`` and ``irq_smode`` have not
  been run in the Application configuration.

Targets not met or not measured
-------------------------------

All figures are measured by ``make test`` in the Application configuration.

- DAXPY, double precision, unrolled four times: 2.320 cycles per element (target at most 2.0).
- Sort-and-hash kernel: 1.042 IPC (target at least 1.6).
- DAXPY, double precision, unrolled four times: 3.272 cycles per element (target at most 2.0).
- Sort-and-hash kernel: 1.007 IPC (target at least 1.6); not re-measured after the back-end
  changes (the Application run exceeded the runner's 900 s simulation limit on the loaded
  machine).
- DAXPY, double precision, unrolled four times: 3.272 cycles per element (target at most 2.0);
  not re-measured after the back-end changes (the program's compile exceeded the runner's
  120 s limit on the loaded machine).
- Streaming loads against a 30-cycle memory: 6.901 bytes per cycle (target at least 12).
- Timing at 400 MHz: not measured. ``make synth`` of the Application configuration was run on
  an earlier revision (before LR/SC, the MMU and the safety unit were merged): Yosys finished
  (261,827 square micrometres of cells in its ``synth_stat`` report) and the flow then stopped
  on an SDC command that OpenSTA lacks, since fixed in ``syn/elm_core.sdc``. ``make synth``
  stops at the synthesized netlist, and an unplaced netlist without buffering or sizing gives
  no usable slack (its reset net drives 8,910 pins from one inverter), so no timing figure
  exists. By estimate, the data micro-TLB lookup in the address-generation stage (address add,
  compare, select and PMP, about 3.4 ns) does not fit the 2.5 ns cycle; the physical page has
  to move to the next stage.
- CI run time: not measured on a quiet machine. In the last top-level run
  (``run_tests.py --top-only -j 3`` while other builds held the load average at 40 to 60, so
  every figure is several times its unloaded value) the two core testbench builds took 727 s
  (Management) and 1162 s (Application), and the longest tests were ``bench_sort_hash``
  (Application, 894 s), ``fp_arith`` (Application, 599 s), ``fp_convert_compare``
  (Application, 358 s), ``rand_big_fp`` (365 s) and ``rand_big_mis`` (331 s), the C programs
  180 to 200 s each; ``make lint`` took 5 min 40 s (two Verilator ``-Wall`` passes of about
  140 s each, in series). Done: the core testbenches build in parallel with each other and
  with the unit benches (before, both built in series before any top-level test started), the
  tests run longest first, ``.ci/run`` runs lint, elab and test side by side, and the
  Management runs of the benchmarks and FP sweeps, the late reset and two large random
  streams moved to ``dv/tests/nightly.list`` (``make nightly``). Whether ``.ci/run`` now meets
  the ten-minute aim is not shown.

Design choices that depart from a rule
--------------------------------------

- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` is past 600 lines of logic and is
  not yet split into submodules.
- ``rtl/lsu/elm_lsu.sv`` (about 1,170 lines, most of them declarations, port maps and
  assertions; its logic is DC1, prefetch, fences, device port and completion ports) is still
  past 600 lines; the AG and DC2 stages are split out (``elm_lsu_ag``, ``elm_lsu_dc2``), the
  fence and device control not yet.
  ``rtl/dcache/elm_dcache.sv`` is past 600 lines of logic and not yet split into submodules.
