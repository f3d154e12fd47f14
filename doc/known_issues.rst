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
  met); which of the two costs more is not yet measured.
- Refill data for merged loads still replays them through the pipe; a data micro-TLB miss
  still refetches from the ROB head; committed stores still drain through the last address
  pipe.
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
- The load-load ordering search of the LQ on snoop invalidations is connected but no test
  shows that it fired (the snoop tests with counters below are not written).
- FENCE.TSO is performed as a full fence.

Fault containment

- Fault injection hooks exist in the I-cache and D-cache tag and data arrays only; the L2 TLB
  (its parity event reaches the safety unit), the walk cache, the micro-TLBs, the register
  files and the ROB have none, and the register files have no parity or ECC.
- I-cache parity is one bit per 32-bit data word and its predecode, and one bit per tag (not
  interleaved), so two flipped adjacent bits in one group are not detected.
- No top-level test injects into the D-cache; use case 2 for the D-cache runs in its unit bench
  only. Two single-bit errors in one write-back beat report one event.
- A write whose W beats the slave stops accepting once the bus interface's two-beat W slice
  is full is reported as a bus timeout, but its requester is not answered and the safe-state
  drain cannot abandon it (cutting the W stream would corrupt the next write's data).
- At the ROB head an AMO, LR, SC or a store that crosses a doubleword delays an interrupt until
  its own access completes (bounded by the bus response timeout); only a waiting head load is
  squashed for an interrupt.

MMU and front end

- Fetch PMP and fetch permission are checked per fetch window, not per instruction: an
  instruction across a region or page boundary takes the fault of the window it starts in, and
  a region boundary inside a window faults the whole window.
- An SFENCE.VMA with rs2 = ASID clears every non-global L2 TLB entry (ASIDs are kept in the
  RAM only), more than the specification requires.
- The global history and return stack are repaired on a commit flush only when commit sends
  the flushed instruction's ``bp_meta``; commit sends none yet, so replays, refetches, ordering
  violations and exceptions leave the speculative history and return stack as they were.
- Fetch windows are aligned to 32 bytes; a window does not start at an odd 16-byte block.
- The resumed window carries only the second taken branch F1 found in it if that is not a call
  or return; a BTB entry that F2 rejects is not invalidated.
- The I-TLB request is not registered and the way prediction is read after the next-PC select;
  the F1-to-F0 loop is planned at about 1.95 ns but not timed after synthesis.

Back end

- Rename: the registered list of pre-selected free registers and the registered "enough
  free" flag are not built; allocation still counts and selects in the rename cycle.
- Dispatch still reads the busy tables' next state with the wakeups of the same cycle, and the
  integer queue's at-head check compares ``commit_i.head_idx`` in the select cycle.
- The register-file write register that takes the array write out of the single-cycle ALU loop
  is not built.
- Per-queue payloads are not built: every integer and FP queue entry and register-read slot
  holds the whole ``uop_t`` (425 bits).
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
- Coverage is built into the testbench (``ELM_COVERAGE=1``) but has not been collected: no
  ``make coverage`` target reads it yet, and no line or branch coverage figure exists.
- The mutant target (30 one-line RTL faults with the catching test each) and ``make pnr`` do
  not exist.
- Not written: the lost-response tests with timers off (watchdog, safe state with no
  transaction open) and with the core clock stopped; the snoop tests on lines being refilled,
  evicted, reserved or in the store queue, with counters; the five named races as directed
  tests with counters (a snoop on a line whose refill forwarded to a younger load; a mispredict
  flush in the cycle of an ECC replay and a walk completing for a squashed load; SFENCE.VMA
  during an A/D update; a misaligned load forwarding from two stores and faulting on its second
  page; an interrupt while a device load is outstanding); an LSU unit bench with its own
  memory model; a commit unit bench; the MMU unit bench's model of what each TLB holds.
- The random generator has no S- or U-mode streams under Sv39 with page faults.
- The memory scoreboard skips accesses that cross a page; ``sv39_misaligned`` rewrites those
  bytes with aligned stores before it reads them back.
- No D-cache unit test isolates the clearing of the LR reservation by an invalidation when the
  line is refilled into another way before the SC (a planted removal of that rule survived).
- No test catches a walker lookup during the FENCE.I clean sweep (a planted removal of the
  walker port's hold survived ``smode_demand``; assertions are the only check).
- The ordering-violation count of the LSU (``ev_viol_o``) is not printed in the test report,
  so violations per thousand instructions are not given.

Tests that fail
---------------

Each is in ``dv/tests/known_fail.list`` with the pattern of its failure.

- ``fault_lost_read``, ``fault_late_read`` (both configurations): the dropped read becomes a
  precise load access fault 263 cycles after its address handshake (programmed timeout 256,
  measured from the trace), but the next load of the lost line faults again (exit code 8).
- ``fault_lost_walk`` (both): the walk's lost read becomes a load access fault 277 to 278
  cycles after the handshake, but the retried load does not return the data without a second
  fault (exit code 8).
- ``irq_random``, ``irq_random_fast`` (Application): an enabled machine interrupt stays
  pending for more than 1000 cycles without being taken (``irq_random``: during a loop of 64
  ``amoadd.d.aqrl``); the Management configuration takes them. Not yet analysed: a possible
  interrupt starvation in commit.
- ``irq_random_safe`` (Application): a read of ``time`` returns a value 7 ticks older than the
  time input when it retires (the testbench allows 4). Not yet analysed.
- Safety-unit bench ``safety_app_fault``, ``safety_app_rand_1..3``, ``safety_mgmt_rand_1..2``,
  ``safety_one_rand_1``: the bench's reference model (updated to the merge rule and the timeout
  record of ``doc/units/safety.rst``) and the RTL differ on a fault output or
  ``msafestat[14:12]`` after an event joins a waiting one; which side is wrong is not yet
  analysed.
- Bus-interface bench ``biu_app_1``, ``_2``, ``biu_mgmt_1``: the bench measures a
  timeout from the AXI address handshake, while write timers start when AW is issued, so a
  write whose AW waits is answered before the bench's window (and one answer came one cycle
  after it); the bench must measure from AW valid.
- Issue bench ``iq_app_rand_1``, ``_2``, ``iq_mgmt_rand_1``, ``_2``: with the out-of-order
  memory queue, the bench's select-order check finds cycles in which the memory queue selects
  fewer micro-ops than are ready with a pipe free; not yet analysed (lost selection in the
  queue, or a queue rule the bench does not know).

Targets not met or not measured
-------------------------------

Figures from ``make test`` in the Application configuration unless named.

- DAXPY, double precision, unrolled four times: 2.320 cycles per element (target at most 2.0).
- Streaming loads against a 30-cycle memory: 6.901 bytes per cycle (target at least 12).
- Timing at 400 MHz: ``make sta SYN_CFG_ID=1`` on the Management netlist of the revision
  before the present memory-pipeline, front-end, back-end and D-cache changes (``make synth
  SYN_CFG_ID=1``, 48 minutes here) misses 2.5 ns in three units: D-cache -567 ps (the
  address-generation path from the memory issue register through the address add, micro-TLB,
  PMP and port arbitration into the flop tag copies), LSU -156 ps (the same path into the store
  queue's data), walker port -58 ps; every other unit has positive slack (ideal clocks, no
  wires, reset ports excluded). The Application configuration was not synthesized (about two
  hours on this machine), and the present revision was not synthesized in either
  configuration: the AG/DC1 split that removes that path (``doc/units/lsu.rst``) is built and
  was timed out of context only (``elm_lsu`` with the data micro-TLB, Management: worst path
  1.63 ns, see ``doc/units/lsu.rst``).
- CI run time: ``.ci/run`` aims at ten minutes; on this machine (8 cores, otherwise idle) it
  took 18 minutes on a fresh clone with an empty HOME (253 passed, 0 failed, 25 known
  failures); most of it is the two core testbench builds and the co-simulated top-level tests.

Design choices that depart from a rule
--------------------------------------

- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` (about 1,170 lines, most of them declarations, port maps and
  assertions) and ``rtl/dcache/elm_dcache.sv`` (842 lines, about 300 of logic) are past 600
  lines; the LSU's fence and device control are not yet split out.
- ``rtl/issue/elm_iq_age_order.sv`` repeats the age-matrix upkeep of the common
  ``elm_age_matrix`` (it adds the second-oldest select), and ``elm_iq_mem`` repeats the source
  wakeup logic of ``elm_iq_age``; both are to become one common cell each.
- The lookup ports of the D-cache and the unit-to-unit interfaces inside the core use fixed
  package types; only the AXI and snoop ports take their structs as type parameters.
