Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. Tests listed in ``dv/tests/known_fail.list`` are reported by ``make test`` as known
failures when they fail for the reason their pattern gives; a listed test that fails for
another reason, or passes, is counted as failed.

Features not built yet
----------------------

Memory pipeline and coherence

- Stores are not split into a store-address and a store-data part: a store issues when its
  base and its data are both ready (the data part needs a register-file read port of its own in
  ``elm_issue``).
- The walker port's lock refuses every LSU lookup with the page offset of the locked PTE
  doubleword (the LSU's page arrives in DC1), so lookups of other pages at that offset replay
  while a compare-and-set holds the lock.
- A load and an older overlapping store in DC1 of two pipes in the same cycle (Application)
  see each other in neither queue search: the load replays instead of forwarding at once; the
  rate of these replays is not counted. With the AG/DC1 split (store-queue and load-queue
  addresses written in DC1, these replays) ``bench_sort_hash`` went from 2.340 to 2.062 IPC
  in the Application configuration (``make test`` runner, both on this machine; target 1.6
  met), and to 2.043 with the store drain through free lookup ports (``make test``); which of
  these costs more is not yet measured.
- Refill data for merged loads still replays them through the pipe: a delivery from the
  refill beat would still need a load-result slot of an address pipe (the issue unit's load
  wakeup and cancel are per pipe), so it cannot raise the streaming figure; it needs a
  load-result port and non-speculative wakeup bus of its own in ``elm_issue`` and
  ``elm_core`` (design and reasons in ``doc/units/lsu.rst``, "Refill delivery to merged
  loads"). A data micro-TLB miss still refetches from the ROB head.
- No AMO read-write window holds a snoop back: the LSU does not export one
  (``elm_dcache.amo_window_i`` is tied low in ``elm_core``), so a snoop may fall between an
  AMO's read and its write. The D-cache freezes writes to a snooped line from the snoop's
  acceptance on, while the snoop waits for an open AMO window; joining the two as they are
  would hold the AMO's write against the waiting snoop, so the window needs its own handshake
  first.
- The walker port's A/D-update lock (``ptw_lock_valid``/``ptw_lock_line``) is not joined to the
  snoop channel: the hardware A/D update is atomic against this hart's accesses only.
- The LSU's head sequencer does not tell the walker port that it holds the D-cache pipes, so a
  walker lookup or A/D update can fall between the passes of an AMO, LR or SC at the head.
- Snoops are served one at a time (no second snoop is accepted before the first response).
- The load-load ordering search of the LQ on snoop invalidations is connected; ``race_snoop_refill``
  prints how many of its counted snoops marked a load (``ev_snoop_o``), but no test requires
  one.
- FENCE.TSO is performed as a full fence.

Fault containment

- Fault injection hooks exist in the I-cache and D-cache tag and data arrays and the two
  register files only; the L2 TLB (its parity event reaches the safety unit), the walk cache,
  the micro-TLBs and the ROB have none.
- The register files have one parity bit per register: a double-bit error in one register is
  not detected. A parity error read by a memory-queue or FPU micro-op is trapped at the ROB
  head by the safety unit's request (``mepc`` the oldest unretired instruction, ``mtval`` the
  physical register), not by the reader's own completion, because the load-store unit's and
  the FPU's completions carry no hardware-error cause; a device load at the ROB head whose
  address register failed may make its device read before the trap. When several read ports of
  one file flag in one cycle, only the lowest is recorded.
- I-cache parity is one bit per 32-bit data word and its predecode, and one bit per tag (not
  interleaved), so two flipped adjacent bits in one group are not detected.
- No top-level test injects into the D-cache; use case 2 for the D-cache runs in its unit bench
  only. Two single-bit errors in one write-back beat report one event.
- A store that write-allocates a line whose refill failed (SLVERR, DECERR or a bus timeout)
  merges into the poisoned line, which then stays dirty and is written back with zeros in the
  bytes the store did not write; after a timeout on real memory this overwrites the rest of
  the line. No test covers it.
- At the ROB head an AMO, LR, SC or a store that crosses a doubleword that already had the head
  permission delays an interrupt until its own access completes (bounded by the bus response
  timeout; the next one is interrupted before it starts); only a waiting head load is squashed
  for an interrupt once started.

MMU and front end

- Fetch PMP and fetch permission are checked per fetch window, not per instruction: an
  instruction across a region or page boundary takes the fault of the window it starts in, and
  a region boundary inside a window faults the whole window.
- An SFENCE.VMA with rs2 = ASID clears every non-global L2 TLB entry (ASIDs are kept in the
  RAM only), more than the specification requires.
- Fetch windows are aligned to 32 bytes; a window does not start at an odd 16-byte block.
- The resumed window carries only the second taken branch F1 found in it if that is not a call
  or return; a BTB entry that F2 rejects is not invalidated.
- The I-TLB request is not registered and the way prediction is read after the next-PC select;
  the F1-to-F0 loop is planned at about 1.95 ns but not timed after synthesis.

Back end

- Dispatch still reads the busy tables' next state with the wakeups of the same cycle, and the
  integer queue's at-head check compares ``commit_i.head_idx`` in the select cycle.
- The register-file write register that takes the array write out of the single-cycle ALU loop
  is not built.
- Per-queue payloads: the integer payload (377 bits) still carries the prediction state and
  the raw instruction, which a branch-information table beside the ROB would hold once per
  branch; the memory payload carries the whole PC, of which the store-set hash reads the low
  bits (``doc/units/issue.rst``, per-queue payloads).
- Performance events: rename stalls are one event (rename exports only its ready); "TLB misses"
  counts micro-TLB misses and walker memory accesses; "ordering violations" counts every LSU
  refetch request; events 1-10 count at most once per cycle.

Verification

- The lock-step co-simulation with Spike is on by default; the tests it has been run on are
  listed in ``doc/testplan.rst``. It cannot model the bus-error interrupt (cause 16, which
  Spike lacks), so a write-back bus error on the trace fails it.
- ``mepc`` and ``sepc`` are not reset and read back with a random bit 0 until their first
  write (the privileged specification fixes bit 0 at zero); the co-simulation compares them
  with bit 0 cleared.
- Coverage (``make coverage COV_CFG=management``, 44 of the 74 Management top-level tests merged;
  the list is in ``doc/testplan.rst``): 92.2 % of lines, 89.2 % of branches (target 90 %,
  missed); under 90 % of lines: FPU 74.8 %, decode 84.7 %, MMU 89.7 %; under 90 % of branches:
  FPU 73.0 %, safety 75.7 %, BIU 78.6 %, D-cache 80.1 %, LSU 89.0 %. Ten cover points have missed
  bins: ``cg_trap.cp_exc`` (hw_error: no top-level test injects the double-bit errors that raise
  it), ``cg_irq.cp_irq`` (bus_error, s_ext), ``cg_fp.cp_op``, ``cg_fp.cp_rm``, ``cg_fp.x_op_fmt``
  and ``cg_fp.x_op_rm`` (the FP tests that cover them run in the Application configuration or
  did not run), ``cg_reg_hazard.x_prod_dist`` (fp_x_d2), ``cg_queues.cp_fp_iq`` (full),
  ``cg_queues.x_rob_lq`` and ``x_rob_sq`` (full_x_full). The Application configuration and the
  remaining 30 Management tests were not measured: with the instrumented model at ``-O0`` on the
  loaded machine long tests took 5 to 30 minutes each.
- The D-cache drops its clean poisoned lines when commit takes an exception, which it learns
  from the retire trace port (``trace_o``) in ``elm_core``, not from a signal of its own.
- Mutants (``make mutants``, ``doc/testplan.rst``): 17 of 30 killed, 2 waived (mutants 22 and 29,
  front-end predictions that no test bounds), 11 not run (mutants 1, 3, 5, 7, 11, 13, 15, 17, 24,
  25 and 27, all on the core testbench: each needs a ten-minute rebuild of the instrumented core
  model, one at a time); the target fails until they run. Mutant 3 (load-load ordering on snoop
  invalidations disabled) is expected to survive ``snoop_random``: no test shows that search
  fire (above).
- ``make pnr`` does not exist.
- Not written: the lost-response test with the core clock stopped; the snoop tests on lines
  being evicted, reserved or in the store queue, with counters; an LSU unit bench with its own
  memory model; a commit unit bench; the MMU unit bench's model of what each TLB holds.
- The five named races are directed tests with counters (``race_*``, ``doc/testplan.rst``,
  "Races"). The misaligned-load race is counted as the design performs it: a load crossing a
  doubleword does not forward (the head sequencer performs it once the older stores are
  written), so the counter takes a crossing load that overlapped two older stores still in the
  store queue at its first pass and then faulted on its second page.
- ``race_sfence_ad`` runs in the Application configuration only: in the Management one (8-entry
  queues, 32-entry ROB, one walker) the loads behind a waiting SFENCE.VMA did not start their
  walks before it retired in any round, so the race was never produced there (the counter
  stayed zero in 160 rounds).
- The random streams under Sv39 (feature ``vm``) have no instruction page faults, no
  superpages and no misaligned accesses, and do not change page tables while they run.
- The memory scoreboard skips accesses that cross a page; ``sv39_misaligned`` rewrites those
  bytes with aligned stores before it reads them back.
- No D-cache unit test isolates the clearing of the LR reservation by an invalidation when the
  line is refilled into another way before the SC (a planted removal of that rule survived).
- No test catches a walker lookup during the FENCE.I clean sweep (a planted removal of the
  walker port's hold survived ``smode_demand``; assertions are the only check).
- With the registered free-register list in rename, the rename unit bench ran on both
  configurations; of the top-level tests only these ran, in the Application configuration,
  all passing: ``bench_sort_hash`` (2.043 IPC, target met), ``bench_branch`` (8 cycles, target
  met), ``bench_load_use``, ``rand_alu_mem_a``, ``rand_alu_mem_b``, ``rand_branchy``,
  ``rand_traps``, ``rand_fp_a``, ``irq_load_miss``, ``irq_smode`` and the eight ``trap_*``
  tests. The other ``rand_*``, ``irq_*`` and ``bench_*`` tests and every Management top-level
  test were not run with it.
- The X checks among the assertions of the execution, decode, FPU, rename, trap and PMP-CSR
  modules (``a_known``, ``a_*_known``) were never seen to fire: Verilator simulates two states,
  and Icarus Verilog does not read the packages. ``a_mispredict_kills`` of the multiplier did not
  fire on a planted fault either: the multiplier unit bench never mispredicts a branch older
  than a multiply in its third stage.

Tests that fail
---------------

Each is in ``dv/tests/known_fail.list`` with the pattern of its failure.

- ``fetch_boundary`` (both configurations): fetch PMP and fetch permission are checked per
  fetch window ("MMU and front end" above), so the instructions before a PMP region boundary
  inside a window fault with it, and an instruction across a region or page boundary takes the
  fault of the window it starts in; the per-instruction check is not on main yet.

- ``fault_lost_walk`` (Management): the walk's lost read becomes the load access fault 302
  cycles after its handshake, 46 cycles after the programmed timeout of 256 (the testbench
  allows 32); the Application configuration takes it within the window, and both did before
  the AG/DC1 split was joined with the poisoned-line rule. Not yet analysed: the faulting load
  is probably re-executed once more from the ROB head before it traps.

Targets not met or not measured
-------------------------------

Figures from ``make test`` in the Application configuration unless named.

- Streaming loads against a 30-cycle memory (``bench_stream``): 6.678 bytes per cycle (target
  at least 12). The two address pipes deliver at most two load results per cycle and a load
  that misses uses one on its first pass and one on its replay, which bounds the figure near
  7.5 (``doc/units/lsu.rst``, "Issue slots of the two memory benchmarks"); the refill delivery
  that would lift it needs a load-result port of its own (Features not built yet).
- Timing at 400 MHz: ``make sta SYN_CFG_ID=1`` on the Management netlist (``make synth
  SYN_CFG_ID=1``, about an hour here; slow corner, ideal clocks, no wires, reset ports
  excluded). Of this revision but the last register-file change (the written bit per register):
  three units miss 2.5 ns, D-cache -571 ps, issue -185 ps, walker port -2 ps; every other unit
  has positive slack (LSU +272, commit +232, front end +369, I-cache +573, rename +550, FPU
  +431, MMU +666, execution +924). All three worst paths start at the LSU's DC2 valid register:
  the DC2 outcome updates the LQ, whose ready entries choose the replay of the next AG slot in
  the same cycle, into the walker port's arbitration and the D-cache tag copies, and into the
  integer queue's sources through the load wakeup at dispatch; registering the replay candidates
  is the next step. Of the revision before the AG/DC1 split (the previous one on main): five
  units missed, D-cache -1,264 ps, LSU -683 ps, walker port -659 ps, issue -151 ps, commit -43
  ps, four of them from commit's flush register through the AG stage's valid, the data micro-TLB
  match and PMP (about 2.2 ns of the path), the path that the split removed. The Application
  configuration was not synthesized (about two hours on this machine).
- CI run time: ``.ci/run`` aims at ten minutes; on this machine (8 cores, three of them taken
  by a synthesis run) it took 21.5 minutes on a fresh clone with an empty HOME (303 passed, 1
  failed, 1 known failure, before ``fault_lost_walk`` in Management was listed); most of it is
  the two core testbench builds and the co-simulated top-level tests.

Design choices that depart from a rule
--------------------------------------

- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` (about 1,170 lines, most of them declarations, port maps and
  assertions) and ``rtl/dcache/elm_dcache.sv`` (842 lines, about 300 of logic) are past 600
  lines; the LSU's fence and device control are not yet split out.
- The lookup ports of the D-cache and the unit-to-unit interfaces inside the core use fixed
  package types; only the AXI and snoop ports take their structs as type parameters.
