Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. Tests listed in ``dv/tests/known_fail.list`` are reported by ``make test`` as known
failures when they fail for the reason their pattern gives with a figure inside the listed
band; a listed test that fails for another reason or with a figure outside the band, or
passes, is counted as failed.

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
  met), to 2.043 with the store drain through free lookup ports (``make test``), and to 1.989
  with the registered replay candidates (one cycle more from a DC2 outcome to the replay,
  ``make test``); which of these costs more is not yet measured. The last full ``make test``
  (the CI run time item of "Targets not met or not measured") gave 1.990 IPC (1.989 before the
  branch kill moved behind the issue queues' select).
- Refill data for merged loads still replays them through the pipe: a delivery from the
  refill beat would still need a load-result slot of an address pipe (the issue unit's load
  wakeup and cancel are per pipe), so it cannot raise the streaming figure; it needs a
  load-result port and non-speculative wakeup bus of its own in ``elm_issue`` and
  ``elm_core`` (design and reasons in ``doc/units/lsu.rst``, "Refill delivery to merged
  loads: the design and why it is not built"). A delivery with one lane per address pipe (a
  wakeup bus and a register-file write port per lane, completions through the address pipes'
  free completion slots) was built and measured by the ``make test`` runner: ``bench_stream``
  6.177 bytes per cycle, below the 6.678 without it, with the other benchmarks unchanged; it
  was not adopted. Its completions compete with the pipes' own for completion slots, so a
  delivery also needs a completion port of its own into the ROB.
- A data micro-TLB miss of a store, an LR, SC or AMO or a load crossing a doubleword still
  refetches from the ROB head; only other loads park in the LQ (``doc/units/lsu.rst``, "Loads
  parked on a micro-TLB miss").
- Snoops are served one at a time (no second snoop is accepted before the first response).
- An AMO window or an A/D lock holds back every open snoop, not only one of its line (at most 8 and
  10 cycles when their accesses hit, ``doc/units/dcache.rst``, "Line holds: AMO window and A/D
  lock"); the snoop latency this adds is not measured. Every walker lookup (PTE read, A/D read and
  write) displaces the LSU lookup of the last pipe's AG slot it takes (which replays); the rate is
  not counted.
- No top-level test counts the line holds: no counter shows a snoop under an AMO window or an
  A/D lock, a hold waiting for an open snoop, a walker lookup held back during an LR, SC or AMO
  at the head, or a store into a poisoned line. A planted copy without the A/D lock's hold
  fails ``rand_vm_svadu_a_snoop_pt`` (Management) on ``a_lock_no_snoop``, so that stream has
  snoops meet the lock; a planted copy without the walker hold for an SC fails ``rv64a``
  (Management) on ``a_hold_amo``, the assertion that the hold is up, which shows no held-back
  lookup (``doc/testplan.rst``, "Assertions shown to fire on planted bugs"). The D-cache unit
  bench covers a snoop during an AMO window (``dc_*_amo_snoop``), stores into poisoned lines
  (``dc_*_poison_write``) and a snoop against the A/D lock (``dc_*_ad_snoop``,
  ``dc_*_lock_refill_snoop``). Their other checks are the assertions (``a_held_snoop_waits``,
  ``a_lock_take_gnt``, ``a_no_send_held``, ``a_amo_in_window``, ``a_no_poison_merge``,
  ``a_no_poison_dirty``).
- D-cache write, write-back and snoop rules (``doc/units/dcache.rst``: one write per DC2 cycle, no
  write into a way dropped for tag parity in the same cycle, write-back order of one line, snoop
  response after every write-back of its line, one snoop tag event per error, the snoop's write-back
  buffer priority, the walker's compare-and-set restart, the weight-7 poison syndrome): their timing
  is measured only without wires, in the whole-core netlists of ``make sta``
  (``doc/architecture.rst``, "Measured timing"): the D-cache meets 2.5 ns in Management (revision
  3e3f5e9, +367 ps) and misses it by 15 ps in Application (revision 08f5c53, on the SQ head
  pointer's path through the head sequencer and DC2); no layout of the D-cache was made. The snoop's
  write-back buffer bound is a design bound from the priority rule, not measured by a top-level
  test; no top-level test forces a write step of the walker's compare-and-set to miss
  (``a_cas_write_after_read`` is the check there): a planted copy without the restart passes
  ``sv39_svadu``, ``rand_vm_svadu_a``, ``rand_vm_svadu_a_snoop_pt`` and
  ``sv39_store_ad_window_snoop`` (Management) and fails the unit bench's ``dc_*_ad_evict``
  (``doc/testplan.rst``, "Planted copies of mended defects").
- A snoop answers ``dirty`` = 1 for a line it finds in the write-back buffer after the cycle
  after its acceptance on the grounds that the entry's AXI B cannot have come before the
  request (the bus interface passes a B on one cycle after AXI); a B that the bus interface
  generates for a timed-out write can delay a real B behind it, so such a line may answer
  dirty for a write-back whose AXI B came just before the request, and no test runs snoops
  with write time-outs. A clean victim is still written back when a write in DC2
  hits its way and then replays for a tag-parity error or a busy event port (the victim's
  dirty flag is decided before that write's outcome); a snoop of that line then answers dirty.
- A walker A/D write into a line that was refetched poisoned between the compare-and-set's read
  and its write is not performed and pulses ``bus_err_irq_o`` once (the walker port does not
  kill its own write lookup); the read step that follows reports the poisoned PTE.
- FENCE.TSO is performed as a full fence.
- Every LR, SC and AMO is ordered as if aq and rl were set (the decoded bits are not used):
  younger memory micro-ops wait from its select until the head sequencer has performed it, about
  three issue cycles more per operation than an order that used the bits; not measured.
- The ``+amo_order`` check of ``amo_acquire_order`` counts every LR and AMO (the LSU's
  micro-op carries no aq bit); the test uses only the ``.aq`` forms.
- A prefetch lookup is checked as a 16-byte load at the start of its line: a PMP region that
  begins inside a 64-byte line is not seen by it, as for a demand refill, which reads the whole
  line after checking only the accessed bytes.
- ``pf_page_bound`` runs in M mode without translation: the page after the first stream stands
  for an unmapped frame (the program never touches it); no test runs a stream under Sv39 into
  an unmapped virtual page (a prefetch whose micro-TLB lookup misses is dropped and starts no
  walk; not covered by a test). The Management configuration has no prefetcher (fewer than
  four MSHRs): there the test checks only the bounds of the other read sources.
- The stream prefetcher stops at the end of each 4 KiB page and restarts on the first demand
  load of the next page with no older branch unresolved (it may not look up a page no load was
  translated in). The branch rule took ``bench_sort_hash`` from 1.989 to 1.908 IPC (131,405 to
  136,989 cycles; ``run_tests.py --top-only --cfg application --filter bench_sort_hash``, the
  same testbench on both revisions; ``bench_stream`` then 6.143 bytes per cycle both times):
  loads of new pages under a pending branch no longer start streams there. With the bus
  interface's registered grants ``bench_sort_hash`` is 1.989 IPC again with the rule (revision
  9fa8f76, ``doc/testplan.rst``, "Bus interface: registered grants", and the last full ``make
  test``). The prefetcher's logic is timed only without wires, inside the LSU's figures of
  ``make sta`` (Management, revision 3e3f5e9: the LSU meets 2.5 ns, +227 ps; Application,
  revision 08f5c53: the LSU's worst path, -425 ps, starts at the SQ head pointer, not in the
  prefetcher).
- ``pf_page_bound`` does not catch a stream prefetcher without its page bound: a copy of the
  RTL whose lookups continue past line 63 into the next page (line address carried into the
  page number, the past-the-end stop removed) passes it (Application, 111 prefetch lookups);
  the lookups past the page end come while the stream's own misses hold the MSHRs and are
  dropped. ``pf_page_pause`` (the same streams, each followed by a pause with no memory
  access) catches that copy with a prefetch read of the page after the first stream
  (``doc/testplan.rst``, "Planted copies of mended defects"). The main-memory check of a
  prefetch is not shown apart from the page bound: the last stream ends at the last line of
  main memory, which is also a page end.
- A load of another page than the stream's moves the stream prefetcher there only with no
  older branch unresolved (``doc/units/lsu.rst``, "Stream prefetch"). Other misspeculation is
  not covered: a load younger than an instruction that later traps, or than a load refetched
  for an ordering violation, can still move the stream into its page. That page was still
  translated for the load (a fault or a micro-TLB miss never trains), so no prefetch leaves a
  page a load was translated in; no test reaches this case.

Fault containment

- Fault injection hooks exist in the I-cache and D-cache tag and data arrays, the MMU arrays
  (micro-TLBs, L2 TLB, walk cache) and the two register files; the ROB has none.
- The MMU arrays' check code detects one- and two-bit errors per entry; an error of three or
  more bits in one entry can escape and give a wrong translation. An MMU injection takes the
  next entry written (``msafeinj`` has no entry field), and when several entries of one MMU
  array fail in one cycle, one that SFENCE.VMA clears or a refill overwrites before its report
  is not reported (it is never used).
- No test reaches the one cycle in which a corrupt micro-TLB refill is stored but not yet
  invalidated, so the masking of entries in error in that cycle is not covered.
- The register files have one parity bit per register: a double-bit error in one register is
  not detected. A parity error read by a memory-queue or FPU micro-op is trapped at the ROB
  head by the safety unit's request (``mepc`` the oldest unretired instruction, ``mtval`` the
  physical register), not by the reader's own completion, because the load-store unit's and
  the FPU's completions carry no hardware-error cause; a device load at the ROB head whose
  address register failed may make its device read before the trap. When several read ports of
  one file flag in one cycle, only the lowest is recorded.
- I-cache parity is interleaved two ways per protected word (even and odd bit positions of
  each 32-bit data word with its predecode, and of the tag): two flipped bits of one protected
  word at an even distance (for example bits 0 and 2) are not detected. Two adjacent flips
  are, but no test injects a double flip into the I-cache (the injection hook can).
- Three top-level tests inject into the D-cache, each double-bit errors into the data array:
  ``safety_dc_bound`` (a load of a dirty word), ``safety_dc_wb_inject`` (a dirty word's
  write-back) and ``race_flush_ecc`` (the refilling chunk of a clean line, which is dropped
  and refetched); the other cases of use case 2 for the D-cache (single-bit errors, tags) run
  in its unit bench only. Two single-bit errors in one write-back beat report one event.
- A store into a line whose refill failed (SLVERR, DECERR or a bus time-out) is not performed: it
  completes, its bytes are lost, and the imprecise bus-error interrupt reports it
  (``doc/units/dcache.rst``, "Protection and containment", "Writes into a poisoned line"); the line
  is never written back. The lock-step co-simulation cannot model that interrupt (cause 16), and no
  refetch is tried for a store after a transient time-out.
- The precise hardware-error exception of a register-file error misses the requirement's 16
  cycles in three cases (the record and the uncorrected output come 4 cycles after the detection
  in every case; ``doc/units/safety.rst``, "The 16-cycle bound per path"). The exception is
  precise: it is taken only once the reader can no longer be squashed.

  - A memory or FPU reader under a branch that waits for memory: the request is shown only once
    that branch resolves, since until then the reader may be on the wrong path; the exception
    comes that branch's memory latency plus a few cycles after the detection. No test of the
    project measures this case.
  - An integer-queue reader behind an older instruction that waits for memory: its own exception
    is taken when it reaches the ROB head, since until then an older instruction may still
    squash it; the exception comes that instruction's memory latency plus a few cycles after the
    detection. No test of the project measures this case.
  - A memory or FPU reader behind a stalled ROB head that is a device load already sent. Measured
    (``run_tests.py --top-only --filter safety_hwerr_head``, cycles from the detection to the
    trap, Management / Application): a cacheable head load whose refill comes 600 cycles late, 3 /
    3 (``safety_hwerr_head_miss_late``, within the bound); a device load answered 600 cycles late,
    537 / 550 (``_dev_late``: the device load cannot be interrupted, the exception follows its
    completion); a device read lost with ``msafebto`` = 256, 429 / 433 (``_dev_lost``); the same
    with the timers off, not taken in the 968 / 969 cycles to the safe-state halt that the
    commit watchdog's fatal fault requests (``_dev_wdt``). All six are known failures
    (``dv/tests/known_fail.list``).
- With a device read lost and the timers on, the head load's access-fault trap flushes the
  reader and so ends its hardware-error request: the exception comes only if the handler returns
  to the reader and it reads the register again (``_dev_lost``); a handler that does not return
  there gets no hardware-error exception for that error, though the record and the output were
  raised.
- Not run for the stalled-head case: an integer register read by a memory micro-op, an FP
  register read by an FPU operation, and a stalled head that is an AMO, LR, SC or a store that
  had the head permission.
- A double-bit word in a dirty D-cache line found only as the line is written back reaches the
  L2 corrupt in the write-back burst (AXI4 carries no poison, and the write-back buffer decodes
  each beat as it sends it). It is reported as an uncorrected error with the precise
  hardware-error exception (``mtval`` the word's physical address), not as fatal; software must
  treat that line as lost. Masking the word's strobes would need the D-cache to decode the line
  before it sends the first beat. ``safety_dc_wb_inject`` covers this path (both
  configurations: the exception with that ``mtval``, the record, 4 cycles from detection to the
  output as the monitor counts it, one cycle short for this path); the bound of its row with
  every source waiting is from the design, not measured.
- A store drain or AMO write that merges into a double-bit word of a dirty line raises the
  uncorrected output but no exception of its own: the word stays poisoned, and the exception
  comes with its next load or its write-back.
- With a response lost for good, the safe-state grant comes with that transaction still open on
  the AXI master; it is listed in ``axi_open_ids_o`` (``doc/integration.rst``), which no CSR
  shows to software.
- AxPROT[0] of cache-line transfers (refills, write-backs, walker reads that miss) is always
  privileged; only device accesses carry the access's privilege (``doc/units/biu.rst``,
  "AxPROT"). The I-cache and D-cache still drive AxPROT values of their own on their requester
  ports, which the bus interface ignores.
- At the ROB head an AMO, LR, SC or a store that crosses a doubleword that already had the head
  permission delays an interrupt until its own access completes (bounded by the bus response
  timeout; the next one is interrupted before it starts); only a waiting head load is squashed
  for an interrupt once started.

MMU and front end

- Fetch PMP is checked per instruction (``doc/units/frontend.rst``, "Fetch faults per
  instruction"); its top-level test is ``fetch_boundary`` (both configurations, against
  Spike). The front-end unit bench runs in machine mode without PMP regions, so no unit test
  covers it.
- An SFENCE.VMA with rs2 = ASID clears every non-global L2 TLB entry (ASIDs are kept in the
  RAM only), more than the specification requires. The exact set needs the ASIDs in flops
  (16,384 in the Application configuration) or a sweep of every set; a sweep that stops
  translation for its 258 cycles was tried and halved the translations of the MMU unit test
  ``mmu_app_3`` (``make test``'s runner, ``run_tests.py --unit-only --filter mmu_app_3``:
  23,138 lookups instead of 39,500, and no 2 MiB page hit any more, which the test requires),
  so it was not kept.
- Fetch windows are aligned to 32 bytes (Application; the Management configuration fetches
  16-byte windows); a window does not start at an odd 16-byte block.
- The resumed window carries only the second taken branch F1 found in it if that is not a call
  or return; a BTB entry that F2 rejects is not invalidated.
- The I-TLB request is not registered and the way prediction is read after the next-PC select;
  the F1-to-F0 loop, planned at about 1.95 ns, is timed only without wires (``make sta``,
  ``doc/architecture.rst``, "Measured timing"): from the BTB's F1 bank register it meets 2.5 ns
  into the I-TLB hit register (the MMU's worst path, +607 ps, Management, revision 3e3f5e9)
  and into an I-cache data macro's address (the I-cache's worst path, +211 ps, Application,
  revision 08f5c53).
- Predictor training waits until every older branch has resolved (``elm_fe_upd_buf``), not
  until retirement: a branch younger than an instruction that later traps, is replayed or is
  refetched at commit, whose older branches all resolved, trains before the commit flush. An
  update that finds the 8-entry (Management 4) update buffer full is dropped.
- The return stack counts its 16 entries in pushes, not in call depth (a linked stack, exact on
  every repair, that stores 32 entries for the specification's 16-entry return stack): a frame whose
  return address was pushed more than 16 pushes before its return (a caller of a loop that makes
  more than 16 calls in between) mispredicts that return, where a stack indexed by depth would keep
  it. A predicted call waits in F1 while 16 pushes are in flight past the ROB head, and the push of
  a mispredicted call's repair is dropped then (its return mispredicts); no test makes 16 calls in
  flight. Return addresses at or above 2\ :sup:`38` are kept sign-extended from bit 38, as BTB
  targets are.
- The return stack's F1 wait and the update buffer (planned in ``doc/units/frontend.rst``) are
  timed only without wires, inside the front end's figures of ``make sta``: the front end meets
  2.5 ns with its worst path elsewhere (the block-buffer count to the fetch queue, +500 ps in
  Management on revision 3e3f5e9, +15 ps in Application on revision 08f5c53).
- Training two cycles later than before (update buffer entry, then its output register, even
  for an update whose mask is already clear) costs mispredicts while a loop trains:
  ``bench_branch`` (Application, ``run_tests.py --top-only --cfg application --filter
  bench_``, mispredict redirects of the testbench's "redirect to rename" lines per thousand
  retired instructions) went from 6.7 to 12.4 in marks 2-3 (constant indirect target), 2.1 to
  4.6 in marks 6-7 (predictable conditional) and 66.1 to 74.5 in marks 4-5 (random
  conditional), and from 212 to 85 in marks 0-1 (alternating target, which a late update
  happens to follow); ``bench_sort_hash`` from 0.432 to 0.446 over the run (IPC 1.989 to 1.988).
  A bypass of the buffer for an update whose mask is clear on entry would save one cycle; not
  built.
- No test shows that a repair must restore the return stack's ``alloc``: a planted copy that
  keeps the current ``alloc`` on a restore passed the ``ras`` and ``random`` tests (the stack
  stays exact; entries only leave the 16-push reach sooner).

Back end

- Dispatch reads the busy tables' registered state; the wakeups of the dispatch cycle are
  compared per allocation slot and ORed into the entry in its first cycle
  (``doc/units/issue.rst``, "Dispatch and the busy tables"). A micro-op dispatched in the cycle
  of an early FMA wakeup does not take it and waits for the FPU's normal wakeup, as before the
  change; the cycles this loses are not measured. The routing packs slots by their valid bits
  and clears the killed ones after it, which relies on a mispredict killing a suffix of the
  dispatch group (rename builds each slot's branch mask from the one before); only the
  assertion ``a_kill_suffix`` checks that, nothing proves it. Out of context the change makes
  the path from the dispatch inputs into the queues' free counts 105 ps longer (124 ps in
  Application).
- The branch kill, and in the memory queue the load cancel and the flush, act after the select:
  a port whose grant is killed or cancelled in the select cycle issues nothing in that cycle. In
  ``bench_sort_hash`` (Application) at most 4,826 memory-queue port-0 slots of 271,999 cycles were
  lost that way (18,018 grants cleared, nearly all load cancels; an upper bound, counted in a
  scratch copy with counters), in ``bench_branch`` at most 83 ALU-0 slots; the benchmarks' cycle
  counts moved by 47 (fewer) and 12 (more). A killed grant's select-time wakeup may mark its
  destination ready; ``a_killed_wake_dead`` checks that it names no source of a live entry or a
  surviving dispatch slot, reading the queues through the instance hierarchy, not ports. The
  issue unit bench's select checks skip cycles near a mispredict, flush or load cancel, so the
  lost-slot behaviour there is checked only by the assertions.
- The issue unit's output ``rf_inj_fire_o`` misses its half-period output budget out of context
  (-219 ps Management, -288 ps Application, before and after the dispatch change); in ``make
  pnr-elm_issue`` (revision 9bbb110) it is the only failing endpoint after clock-tree synthesis,
  -350.6 ps (Verification).
- The LSU's at-head decisions read registered per-entry flags of the LQ and SQ
  (``doc/units/lsu.rst``, "ROB-head flags"); the head index is still used in its cycle for ROB
  age compares (DC1's same-cycle load and store pair, the FENCE checks, both ending in flops)
  and captured as a crossing load's ROB entry. Out of context (``elm_lsu``, Application) these
  ports still miss their budgets: the head permission to ``dev_req_o`` as a pass-through
  (-150 ps; a local registered copy of the permission was built and not kept, for want of a
  test run), AG's ``nonspec`` (a 32:1 or 24:1 multiplexer of the flags by the issue unit's
  registered index) on the ``mem_issue_i`` to ``dtlb_req_o`` pass-through (-852 ps), the LQ head
  to ``dev_req_o``'s address and size (-223 ps), the SQ head to a deferred store completion's
  value (-238 ps) and a register to ``dtlb_req_o`` (-263 ps). With the whole core (revision
  9bbb110) the LSU meets 2.5 ns in Management (+182 ps) and misses by 179 ps in Application, on
  the D-cache's DC2 outcome into the LQ's ordering flags ("Timing at 400 MHz").
- The register-file write register that takes the array write out of the single-cycle ALU loop
  is not built: ``elm_prf`` writes the array from the write buses in their own cycle, as
  ``doc/units/issue.rst``, "What is built", says, while the same document's "Wakeup, select and
  register read" describes the register as built; the RTL and "What is built" are right.
- Per-queue payloads: the integer payload (377 bits) still carries the prediction state and
  the raw instruction, which a branch-information table beside the ROB would hold once per
  branch; the memory payload carries the whole PC, of which the store-set hash reads the low
  bits (``doc/units/issue.rst``, per-queue payloads).
- Performance events: rename stalls are one event (rename exports only its ready); "TLB misses"
  counts micro-TLB misses and walker memory accesses; "ordering violations" counts every LSU
  refetch request; events 1-10 count at most once per cycle.

Verification

- ``safety_rf_wrong_path``'s check that no wrong-path store reached memory (exit code 70) has
  not been shown to fail: the one store-queue fault planted for it hung the core instead
  (``doc/testplan.rst``, "A register read's request that follows its reader").
- A scratch Management build of the top-level testbench with debug print statements (other
  power-up values) once failed ``safety_rf_store_dist`` on the detection-to-output monitor
  ("fault output 1 not raised 16 cycles after the detection of source 8"); not analysed. The
  runs of ``safety_rf_store_dist`` recorded in ``doc/testplan.rst`` since, product and scratch
  builds, did not show it.
- The safety unit bench drives no register-file event in the cycle after a commit flush (the
  issue unit reads no register in a flush cycle, ``doc/units/safety.rst``, "Precise
  hardware-error request"): what the unit does with one there is not checked by its model;
  the unit's ``a_hw_err_flushed`` reports a request there as an error.
- The lock-step co-simulation with Spike is on by default: it runs in every top-level test of ``make
  test`` but the ``compare=off`` lines and the scoreboard self-tests, and they passed in its last
  full run. It cannot model the bus-error interrupt (cause 16, which Spike lacks), so a write-back
  bus error on the trace fails it.
- Coverage (``make coverage COV_CFG=management`` on 2026-12-19, 44 of the 74 Management top-level
  tests of that day merged; the list is in ``doc/testplan.rst``, "Coverage results"; not measured
  since, while the list grew to 137 Management tests): 92.2 % of lines, 89.2 % of branches (target
  90 %, missed); under 90 % of lines: FPU 74.8 %, decode 84.7 %, MMU 89.7 %; under 90 % of branches:
  FPU 73.0 %, safety 75.7 %, BIU 78.6 %, D-cache 80.1 %, LSU 89.0 %. Ten cover points have missed
  bins: ``cg_trap.cp_exc`` (hw_error: none of the merged tests raised it; ``safety_dc_bound`` and
  ``safety_dc_wb_inject`` came later), ``cg_irq.cp_irq`` (bus_error, s_ext), ``cg_fp.cp_op``,
  ``cg_fp.cp_rm``, ``cg_fp.x_op_fmt`` and ``cg_fp.x_op_rm`` (the FP tests that cover them run in the
  Application configuration or were not merged), ``cg_reg_hazard.x_prod_dist`` (fp_x_d2),
  ``cg_queues.cp_fp_iq`` (full), ``cg_queues.x_rob_lq`` and ``x_rob_sq`` (full_x_full). The
  Application configuration and the remaining 30 Management tests were not measured: with the
  instrumented model at ``-O0`` on the loaded machine long tests took 5 to 30 minutes each.
- The D-cache drops its clean poisoned lines when commit takes an exception, which it learns
  from the retire trace port (``trace_o``) in ``elm_core``, not from a signal of its own.
- Mutants (``make mutants``, ``doc/testplan.rst``, "Mutants"): 28 of 30 killed, 2 waived
  (mutants 22 and 29, front-end predictions that no test bounds). A top-level mutant's test now
  runs with a cycle bound of four times its unchanged run's cycles plus 20,000, so a mutant that
  hangs is stopped by the testbench's cycle watchdog; mutant 11 (which loops after its first
  trap) was killed that way by ``mutants.py run --id 11``. The other 29 have not been run again
  with the bound, and no whole ``make mutants`` has run since. ``fence_branch_reuse``, written
  for mutant 13, kills it only with some timings (a variant with 1024 rounds let it survive);
  the row names ``litmus_mp_fence``, which kills it too. The table names each mutant's line by
  number: an RTL change above a mutant's line makes the script report it as not run until the
  table follows.
- ``make pnr`` lays out the Management configuration unit by unit with ``syn/elm_unit.sdc`` (each
  side of an inter-unit path half the period, pass-through paths 250 ps, minimum port delays, clock
  uncertainty, driving cell and load) and the bus interface with the port masks ``elm_core`` sets.
  Four units pass (every net routed, no DRC violation, no negative setup or hold slack at the slow
  and fast corners; setup and hold in ps, slow corner / fast corner): the safety unit (``make
  pnr-elm_safety``, revision 9bbb110, with the register read's request that follows its reader:
  16,269 cells, setup +16.1 / +113.1, hold +44.4 / +19.4; b5089f8 had given 15,995 cells, setup
  +16.8 / +114.3, hold +45.8 / +19.2; hold is repaired with 25 ps of margin), decode (``make
  pnr-elm_decode``, revision 007443b: 5,158 cells, setup +31.1 / +122.1, hold +43.6 / +21.5), the
  walker port (``make pnr-elm_dcache_ptw``, revision fea3651: 3,167 cells after layout, setup
  +22.5 / +118.6, hold +46.6 / +22.7, 24 minutes, 2.1 GB) and the bus interface (``make
  pnr-elm_biu``, revision 9fa8f76, before the 25 ps hold margin: 14,649 cells, setup +225.4 /
  +740.0, hold +4.3 / +1.9, the hold figures the reset's removal checks). Since those revisions
  the bus interface's RTL changed only in comments (a8bc157); no layout of it was run again. Failing (each stopped by hand or by the machine):
  rename (``make pnr-elm_rename``, revision 560dc90, the ready to decode no longer depending on the
  branch update or the flush: 38,393 cells, setup -183.5 ps after clock-tree synthesis, 27 failing
  endpoints, all outputs: ``dec_ready_o`` from the decode group's fit check and the free counts,
  ``dis_valid_o``, ``br_mask``, ``rob_idx`` and ``sq_idx``; every register endpoint meets, +381
  ps; the flow's port buffers take about 90 ps of the 250 ps pass-through budget), the I-cache
  (revision fea3651: 23,702 cells, setup -103.7 ps after clock-tree synthesis and -93.9 ps after
  global routing on ``invalidate_i`` to ``tlb_req_o.valid``; detailed routing ran out of memory
  at 60 %, the router at 8.8 GB), the LSU (revision fea3651: 46,323 cells, setup -949.8 ps after
  placement, ``mem_issue_i`` to ``dc_req_o``; stopped in clock-tree repair) and the execution
  unit (revision fea3651: 43,668 cells, -1,160.8 ps in the synthesized netlist, ``alu_issue_i``
  through the ALU to ``int_wr_o`` in one cycle as the unit is specified, and -347 ps on the
  divider's first-cycle register path under the half-period input budget; not placed). The
  pass-through budget of 250 ps cannot be met by the interfaces that are combinational by
  specification (the execution unit's EX stage, the LSU's path to the D-cache request, rename's
  ready and dispatch); rename's remaining paths need interface changes (a skid register for the
  ready, dispatch decided on the previous cycle's free counts, the branch-mask clear moved to the
  receivers), not built. The issue unit (``make pnr-elm_issue``, revision 9bbb110, its first
  layout: 154,232 cells at the floorplan, 150,478 after clock-tree synthesis) fails setup:
  -559.9 ps after detailed placement, -350.6 ps (total -694.2 ps) after clock-tree synthesis
  on its two failing endpoints, the outputs ``rf_inj_fire_o[0]`` and ``[1]`` (the register-file
  parity event's registers meet, +439 ps on the FP register file's read and check); stopped by
  hand after 40 minutes of global routing (two
  threads, 1.2 GB). Not laid out: commit (133,716 in ``make synth SYN_CFG_ID=1`` of revision
  fea3651; 34,011 out of context with its
  arrays in macros), the MMU (90,737; 51,472), the front end (81,567), the D-cache (73,184;
  44,476) and the FPU (65,464): past the size this machine routes (about 60,000 cells in 18 GB)
  or not reached.
- Performance event 8 (rename stall) reads rename's ready, which in a kill cycle no longer
  includes the kill; no test checks the event's count.
- The unit constraints split each inter-unit path half and half, not by per-port figures from
  the whole core's timing: a port whose driving or receiving side needs more than 1,250 ps
  fails in its unit although the whole path may fit. A path through three units (a
  pass-through) gets 250 ps in the middle unit on top of its neighbours' halves; only ``make
  sta`` on the whole core (without wires) checks that the three parts fit. The setup figures
  take the neighbours' registers to see the clock when the unit's own do, and the 50 ps and
  20 ps clock uncertainties for the skew between separately built trees are assumed, not
  measured.
- The gate-level run of the synthesized netlist (one top-level test, and reset from X in
  Icarus with every control output known) that the release check also asks for is not built.
- The LSU unit bench (``dv/unit/lsu``, ``doc/testplan.rst``, "LSU unit bench") does not cover
  the walker's A/D lock (its port is tied off), ``dtlb_wait_o``, ``walker_hold_o`` outside LR, SC
  and the AMO window, ECC or poison reaching the head sequencer's reads, snoops of a line being
  refilled, the stream prefetcher's page bound, store-set training, marks of loads that do not
  overlap, load-to-use and throughput figures, the D-cache's real bank and way conflict rules
  (its D-cache model's conflicts are random) and LR, SC or AMO to device addresses; its
  interrupts follow commit's hold rules only.
- SC, AMO, device and doubleword-crossing stores leave the store queue one cycle after they
  retire (``sq_free_o`` shows it two cycles after ``st_valid``); ``doc/units/lsu.rst`` says they
  leave when they retire. LR.W and AMO.W results are sign-extended because decode sets
  ``mem_signed``; the LSU document does not state that dependence.
- The commit unit bench (``dv/unit/commit``, ``doc/testplan.rst``, "Commit unit bench") does not
  drive the safety unit's ports (``hw_err_i``, ``halt_i``, the CSR window 0x7C0-0x7FF), device
  loads and ``dev_start_i``, AMO/LR/SC or ``sfence_ops_i`` values, and does not check
  ``mmu_flush_o`` (specified nowhere) or ``redirect_o.bp_meta``. It leaves out the cases the
  documents do not decide: a write of 1 to mip bit 16, mhpmevent values above 15, pmpcfg4-15 and
  pmpaddr16-63, and a CSR access in the cycle in which an interrupt is taken; all but its two
  ``_race`` tests also leave out an illegal CSR write in the cycle before an interrupt is taken
  (``+irq_race=0``).
- SFENCE.VMA is an at-head ``FuCsr`` micro-op of the integer queue whose operands reach commit
  (``elm_decoder``, ``elm_commit``; ``doc/units/mmu.rst``, ``doc/units/commit.rst`` and
  ``doc/units/decode_rename.rst`` say so). The commit unit bench still sends it without
  ``at_head`` in half of its cases, which decode never does, and a comment of its reference
  model (``cm_tb_ref.svh``) cites the older decode text. ``doc/registers.rst`` says of fcsr only
  that a write sets FS = Dirty.
- The five named races are directed tests with counters (``race_*``, ``doc/testplan.rst``,
  "Races"). The misaligned-load race is counted as the design performs it: a load crossing a
  doubleword does not forward (the head sequencer performs it once the older stores are
  written), so the counter takes a crossing load that overlapped two older stores still in the
  store queue at its first pass and then faulted on its second page.
- The MMU unit bench's model of what the TLBs hold (``tb_elm_mmu_tlbs``) takes an L2 TLB fill
  into a set with a free way to evict nothing (``doc/units/mmu.rst``: the way of a stale copy
  of the page, else an invalid way, else round robin); every victim in a full set is
  checked as a bound (a run of hits cannot cover more pages than the set has ways), not
  exactly. Its sequences run one access at a time: merged misses, two walks in flight and an
  SFENCE.VMA during a walk are left to the random tests.
- ``fault_lost_walk`` passes in Management with no margin: its trap comes 288 cycles after the
  dropped read, the last cycle of its window of 252 to 288 (268 in Application; loads park in
  the LQ on a data micro-TLB miss, ``doc/units/lsu.rst``, "Loads parked on a micro-TLB miss").
  By the design (not traced), the 32 cycles after the time-out are the parked head load's replay
  that reclaims the younger load's fault record, its own walk, which reads the poisoned root-PTE
  line and faults, and its second replay, which takes the fault.
- ``race_sfence_ad`` runs in the Application configuration only: in the Management one (8-entry
  queues, 32-entry ROB, one walker) the loads behind a waiting SFENCE.VMA did not start their
  walks before it retired in any round, so the race was never produced there (the counter
  stayed zero in 160 rounds).
- The random streams under Sv39 (feature ``vm``) have no instruction page faults and no
  misaligned accesses, their user pages are 4 KiB pages (only the kernel's identity map uses
  1 GiB pages), and the only page-table writes while they run are those of the ``svadu``
  streams, whose kernel rewrites every data leaf with A and D clear at each ASID switch.
- The memory scoreboard skips accesses that cross a page; ``sv39_misaligned`` rewrites those
  bytes with aligned stores before it reads them back.
- No D-cache unit test isolates the clearing of the LR reservation by an invalidation when the
  line is refilled into another way before the SC (a planted removal of that rule survived),
  and neither does ``snoop_lrsc``: its refill after the invalidation takes the reserved way
  again, whose allocation clears the reservation too (a planted removal survived it).
- The core testbench's snoop agent takes a hardware A/D update as any value the PTE's low byte
  has held that is a valid leaf, with A or with A and D set, from each compare-and-set request
  of the walkers (their address only): a superset of what each update may write (a failed
  compare is counted too, and a value the byte held earlier stays allowed). Its SC check works
  on the retire trace's virtual addresses under Sv39, so it never matches a snooped physical
  line there (``rand_vm_svadu_*_snoop``), and the same holds wherever it runs under
  translation (it assumes untranslated addresses, as in M mode). The ``rand_vm_svadu`` streams
  run in both configurations in ``make test`` and passed in its last full run; no counter shows
  that a snoop waited under an A/D lock in them (a planted copy without the lock's hold is
  caught in ``rand_vm_svadu_a_snoop_pt``, Management, by an assertion: Features not built yet).
- ``a_hit_onehot`` (``elm_dcache_dc1``) is shown to fire first only on a planted bug shaped to
  select two ways (``doc/testplan.rst``, "Assertions shown to fire on planted bugs"); the
  compare faults tried that give a wrong single hit or a second copy of a line are caught first
  by the D-cache bench's scoreboard, ``a_tag_hit_onehot`` or ``a_cmp_onehot``.
- The snoop-case counters (``elm_tb_perf``) and the snoop model's SC check (``elm_tb_snoop``)
  read the core (``u_dut``: the snoop channel's ports, the SQ and LQ state, commit's head event,
  the retire trace) by hierarchical reference from inside those modules, not through ports of
  ``tb_elm_core``.
- The LQ's replay-candidate assertions were shown to fail only by a bounded model check of
  ``elm_lsu_lq`` alone (SymbiYosys, depth 9, not part of ``make formal``) with planted faults (a
  taken candidate kept, the candidate mask dropped), both caught by the ready check. The
  registered fence check's assertion (``a_fence_ok_holds`` in ``elm_lsu``) fired only in its
  earlier form, before it left out flush cycles, in ``rand_fence_a`` on the revision before the
  LSU's mends (``doc/testplan.rst``, "LSU ordering and device cases"); its present form has
  not been shown to fail.
- ``a_cap_live`` and ``a_ev_valid`` (``elm_lsu_dc2``: the head-sequencer capture and pass outcome
  from valid stages only) were shown to fail only in a scratch bench of ``elm_lsu_dc2`` alone, not
  part of the project (``doc/testplan.rst``, "LSU kills, load-load classification, device marks, DC2
  capture and FENCE checks"); the LSU's other assertions of those rules but ``a_fence_ok_holds``
  (above) fire at the top level on planted bugs (``doc/testplan.rst``, "Assertions shown to fire on
  planted bugs").
- The registered head permission, the registered FENCE.I clean request and the issue queues'
  registered at-head flags pass ``make lint``, ``make elab``, the issue unit bench and the top-level
  tests of ``make test`` in both configurations; their new assertions (``a_head_perm``,
  ``a_head_next``, ``a_dc_clean_head``, ``a_fencei_clean`` in ``elm_commit``, ``a_head_valid_next``
  in ``elm_rob``, ``a_head_flag`` in ``elm_iq_head_flag``, which every issue queue instantiates)
  have not been shown to fail on planted faults. A FENCE.I now waits one cycle longer (the
  registered clean request).
- The AMO window request from a flop (``elm_lsu_hu``, ``HuWindow``; one cycle more per AMO) is
  timed with the whole core in the Management configuration only (``make sta SYN_CFG_ID=1``,
  revision 3e3f5e9: the issue unit's worst path no longer starts at the SQ head pointer's
  compare, -20 ps against -41 ps on 08f5c53; ``doc/architecture.rst``, "Measured timing"); in
  the Application configuration the whole core was synthesized with it on revision 9bbb110 (the
  LSU's and the D-cache's worst paths no longer start at the SQ head;
  ``doc/units/lsu.rst``, "The AMO window request").
- The core testbench's final clean sweep holds the walker port before its request, as a
  FENCE.I does; no test counts an A/D lock held when that sweep starts, so no run shows that the
  hold was needed (``doc/testplan.rst``, "Snoops during the clean sweep").
- No test catches a walker lookup during the FENCE.I clean sweep (a planted removal of the
  walker port's hold survived ``smode_demand``; assertions are the only check).
- The X checks among the assertions of the execution, decode, FPU, rename, trap and PMP-CSR
  modules (``a_known``, ``a_*_known``) were never seen to fire: Verilator simulates two states,
  and Icarus Verilog does not read the packages. ``a_mispredict_kills`` of the multiplier did not
  fire on a planted fault either: the multiplier unit bench never mispredicts a branch older
  than a multiply in its third stage.
- Loads parked on a micro-TLB miss, the LQ search of the walker's A/D lock and the MMU's
  context and reclaim rules: what was run on them is in ``doc/units/lsu.rst`` ("Loads parked on
  a micro-TLB miss") and ``doc/testplan.rst`` ("Micro-TLB miss parking and the MMU's context
  rules"), and they pass the last full ``make test``. Timed only without wires, inside the LSU's
  and the MMU's figures of ``make sta`` (Management, revision 3e3f5e9: LSU +227 ps, MMU +607 ps;
  Application, revision 08f5c53: MMU +433 ps, LSU -425 ps on a path from the SQ head pointer):
  their paths are not the worst of those units, and in Application whether they meet 2.5 ns is
  not shown.
- A parked load pins its miss slot from the cycle after its DC2 outcome: in the cycle between
  the response that named a fault record (``TlbNeedHead``) and the pin, a speculative miss of
  another page may reclaim that record; the load then walks again from the ROB head (a re-walk,
  not a wrong result). Not measured.
- A hardware A/D update for a store (a store's walk that sets A, or D at the ROB head) has no older
  load for the LQ search to mark: a younger load that read the PTE's line after the store's last
  refetch and before the compare-and-set keeps the old PTE if the store's next pass hits. The
  store's refetch flushes the younger loads on every pass that misses, so only a walk that ends
  between two passes of the store leaves that window. ``sv39_store_ad_window`` (a store that needs
  D, then a load of its PTE, 256 rounds of varied timing, the PTE line evicted in half of them)
  passes in both configurations with Spike in lock step, and so does ``_snoop``; no counter shows
  whether a PTE load ever fell in that window. By the design (not traced), after each refetch the
  store is the oldest memory operation with its registers ready, so its pass comes no later than the
  PTE load's read, and the window needs a replay of the store's pass that the load does not share.
- The search of the A/D lock's line is a superset (every cycle of the lock, the whole line,
  also a compare that fails): the refetches it causes are counted by the testbench's
  ``ad_mark`` race counter, their cost on the benchmarks is the figures of
  ``doc/units/lsu.rst``; not measured apart.
- A request queued across a change of ``satp`` (any ASID switch too) is answered Retry and
  walks again once looked up; the cost on ASID switches is not measured.

- The litmus tests (``litmus_*``) and ``race_snoop_refill_agent`` run in both configurations
  (``BUILD_DIR=build/litmus python3 dv/scripts/run_tests.py -j 4 --top-only --filter litmus``:
  18 passed, 0 failed; ``--filter litmus_mp`` again with the final MP program: 6 passed; then
  ``--filter race_snoop_refill``, each configuration: passed; one seed each): no
  forbidden outcome, each above its racy-window minimum of 5. Management outcome counts
  (decimal; MP: the agent writes two lines, one line, the core writes, as "same/racy"; SB and
  LB: racy window, core-new agent-old, core-old agent-new, forbidden):

  - ``litmus_mp_fence`` 27/87, 71/55, 1597/143; ``litmus_mp_amo`` 66/69, 157/0, 1740/91;
    ``litmus_mp_lrsc`` 19/70, 27/55, 1689/150; forbidden 0 in each.
    ``litmus_mp_amo``'s one-line phase never fell in the racy window (0 of 157, both
    configurations); the minimum is over the three phases together.
  - ``litmus_sb_fence`` 12, 173, 15, 0; ``litmus_sb_amo`` 12, 172, 16, 0; ``litmus_sb_lrsc``
    11, 180, 9, 0.
  - ``litmus_lb_fence`` 10, 173, 17, 0; ``litmus_lb_amo`` 24, 172, 4, 0; ``litmus_lb_lrsc``
    16, 174, 10, 0.
  - Loads of agent-written words the memory scoreboard checked against their window (of them
    older than the newest): mp 3960 (30), 4248 (42), 4025 (93); sb 718 (7), 627 (9), 629 (3); lb
    1034 (22), 628 (0), 778 (5); ``race_snoop_refill_agent`` 596 (15), 0 pairs out of order.

  Application: ``litmus_mp_fence`` 54/116, 95/73, 1527/134; ``litmus_mp_amo`` 76/66, 164/0,
  1666/80; ``litmus_mp_lrsc`` 18/76, 41/54, 1686/150; ``litmus_sb_fence`` 14, 167, 19, 0;
  ``litmus_sb_amo`` 12, 166, 22, 0; ``litmus_sb_lrsc`` 15, 175, 10, 0; ``litmus_lb_fence`` 14,
  165, 21, 0; ``litmus_lb_amo`` 26, 164, 10, 0; ``litmus_lb_lrsc`` 22, 167, 11, 0 (forbidden 0
  in each); agent-word loads checked: mp 3998 (83), 4109 (43), 4051 (101); sb 740 (22), 637
  (25), 653 (3); lb 1310 (56), 700 (0), 736 (8); ``race_snoop_refill_agent`` 596 (7).
  ``snoop_random``, ``snoop_load_order`` and ``race_snoop_refill`` pass in both configurations
  after the change. ``litmus_mp_amo`` and ``litmus_sb_amo`` did not fail, against the earlier
  expectation from the LSU's design (AMOs ignoring aq and rl); one seed each, so that is not
  shown absent.
  The earlier failure of all nine ("returned ...31, memory holds ...32") was a testbench bug:
  the scoreboard's agent flag was copied before ``elm_tb_snoop`` read ``+agent``, so the window
  check was never applied (``doc/testplan.rst``, "Litmus tests"). ``litmus_sb_*`` needed the
  agent to wait between its write and its read (the racy window came once in 200 before), and
  ``litmus_mp_*`` a poll of the core's ``ready2`` before the one-line phase (it ran one
  iteration before: the agent had finished it while the core still read the first phase).
  Planted bugs run (Management, deliberate test bugs in a copy): the agent's writes with a Clean
  instead of a CleanInvalidate are caught by ``litmus_mp_fence`` (memory scoreboard window
  check) but not by ``race_snoop_refill_agent`` (its agent uses ``AgWriteLine``, untouched);
  the LQ's load-load search removed is caught by ``race_snoop_refill_agent`` but survives
  ``litmus_mp_fence``, ``litmus_mp_amo`` and ``litmus_mp_lrsc``: the litmus tests do not
  depend on that search. The litmus section's FENCE planted bug (``fence_ok``: a FENCE
  completes at once) was not run; a later plant of the DC1 fence check (the LQ ignored while
  the SQ is empty) fails ``litmus_mp_fence`` on ``a_fence_dc1_holds`` (``doc/testplan.rst``,
  "Registered fence check of the DC2 completion").
- The memory scoreboard's window for loads of words the second agent writes starts at the
  retirement of the instruction a ROB size older: sound but wide (up to 96 instructions in the
  Application configuration), so a stale value is caught only once the agent's write is older
  than that window. The order of a core store and an agent write to the same byte is not
  modeled (reported as a test-construction error); the litmus programs give each thread's
  words lines of their own.

Checks of make run and the co-simulation

- The co-simulation does not force the core's initial integer and FP register values into
  Spike: the core's register file has no reset value and Spike's starts at zero, so a program
  that stores a register it never wrote (a callee-saved register in a prologue, with start-up
  code that does not clear the registers) fails with "store address, size or data" (seen with
  ``bare_printf`` before its start-up cleared the registers).
- The memory scoreboard does not check the value of a load of tohost or fromhost in cacheable
  RAM (it may return the value before or after a host write until the host's Invalidate is
  answered); the co-simulation forces it. Under Sv39 the exclusion works on the virtual
  address only (``htif_vm_ram`` keeps the check, as before).
- A csrr of mip or sip is still forced from the core: its line bits are not checked against the
  lines the co-simulation records.
- The interrupt check's delay of 3 trace cycles from the lines' drive to the trap's slot was
  measured in ``irq_random`` (Management) only; the co-simulated interrupt tests (``irq_random*``,
  ``irq_smode``, ``irq_dev_load``, ``race_irq_*``) pass with it in both configurations in ``make
  test``. The planted copy with the machine timer interrupt above the machine external one was not
  run against it.
- The offline comparison with Spike's ``--log-commits`` trace is off wherever the co-simulation
  runs; the two mutants of ``dv/mutants/mutants.tsv`` that it had killed (23 and 26) were run
  again and the co-simulation kills them.
- ``bare_rvtest`` and ``bare_printf`` pass in both configurations (``make test``); ``make run``
  end to end was not tried on a fresh clone with these changes.

- The AxPROT check of the top-level testbench runs only with ``+prot_check`` or
  ``+prot_paths`` (``axi_prot_paths``), not in every test; the walker-read path is named by
  the line a walker asked for within 4,096 cycles, so a data refill of a page-table line in
  that window counts as a walker read. The bus interface's unit bench does not check AxPROT or
  ``open_ids_o``.
- The safe-state grant check compares the IDs open at the ports with the AXI model's dropped,
  unanswered transactions, not with ``axi_open_ids_o`` (the core's list); the comparison with
  ``axi_open_ids_o`` was run on a scratch merge only.
- The detection cycle of the 16-cycle measurement (``elm_tb_fault_latency``) is the event's
  cycle at the safety unit's input minus the owner's register stage the specification gives;
  the D-cache write-back path registers twice, so its figure is one cycle short; an event that
  finds its output already high is not measured. The monitor's number of array error ports is
  a constant in ``tb_elm_core`` (checked against the unit's port at time 0): computed as
  ``$bits`` of a hierarchical reference to ``u_dut.u_safety.arr_err_i`` in its parameter (not
  a constant expression in SystemVerilog), it made Verilator 5.052 declare that port from
  ``elm_safety``'s default ``NumErrPorts`` (2 ports, 146 bits, while ``elm_core`` drives 8
  ports, 584 bits; a ``SELRANGE`` warning on ``u_safety`` in the build log), so the events of
  ports 2-7 (L2 TLB, both register files, micro-TLBs, walk cache) never reached the unit:
  ``safety_rf_inject`` (exit code 30) and ``safety_mmu_inject`` (exit code 259) failed and
  ``a_flags_uncorrectable`` read past the port for port 4. The design has no race there;
  ``elm_safety``'s ``a_err_port_width`` now stops a simulation whose port width differs.

Tests that fail
---------------

Each is in ``dv/tests/known_fail.list`` with the pattern of its failure and a band of its figure.

- ``bench_stream`` (Application): the missed streaming target below (band 5.95 to 6.35 bytes
  per cycle).

Targets not met or not measured
-------------------------------

Figures from ``make test`` in the Application configuration unless named.

- Streaming loads against a 30-cycle memory (``bench_stream``): 6.208 bytes per cycle (target at
  least 12; 6.163 before the bus interface's registered grants, 6.653 before the stream prefetcher
  was kept inside the page of the load that trained it, so that it restarts at each 4 KiB page;
  6.678 before the registered replay candidates). The two address pipes deliver at most two load
  results per cycle and a load that misses uses one on its first pass and one on its replay, which
  bounds the figure near 7.5 (``doc/units/lsu.rst``, "Issue slots of the two memory benchmarks");
  the refill delivery that would lift it needs a load-result port of its own (Features not built
  yet).
- Timing at 400 MHz (slow corner, ideal clocks, no wires, reset ports excluded;
  ``doc/architecture.rst``, "Measured timing"). ``make sta SYN_CFG_ID=1`` (Management) passes on
  revision 9bbb110 (674,173 cells; every unit meets 2.5 ns, commit +49 ps and LSU +182 ps the
  smallest margins). ``make sta SYN_CFG_ID=0`` (Application, revision 9bbb110, 1,760,251 cells)
  fails in four units: commit -611 ps (the D-cache's DC2 outcome with its SECDED check through
  the LSU's completion valid into the ROB's FP flags), issue -188 ps (the same DC2 outcome
  through the LSU's DC2, as the load's cancel, into the integer queue's free count; fea3651:
  -916 ps, on the branch update, which the branch kill after the select and dispatch from the
  registered busy tables took off), LSU -179 ps (the DC2 outcome into the LQ's ordering-violation
  flags) and D-cache -76 ps (the bus interface's R slice pointer into a tag macro's write data;
  fea3651, with the tags in flops, met 2.5 ns by 239 ps). The DC2 outcome needs a register
  between the D-cache's check and its receivers (the ROB's completion write, the LQ's flags, the
  cancel), not tuning. No revision has been timed with wires but the units that ``make pnr`` laid
  out (Verification).
- CI run time: ``.ci/run`` aims at ten minutes and does not meet it here. On a fresh clone with an
  empty HOME on this machine (8 cores), revision b147063 took 17 minutes 42 seconds for its 492
  tests (485 passed, 7 known failures) with no other job on the machine, 140 CPU minutes in all, of
  which 3,909 CPU seconds of top-level simulation; revision 7c3e48e (499 tests: 492 passed, 7
  known failures) took 23 minutes 58 seconds with no other job on the machine, 5,348 CPU seconds
  of top-level simulation (the longest builds and tests a tenth to a third slower than in
  ``dv/tests/durations.json``; whether the host or the design, was not measured), and e6bd47f 23
  minutes 30 seconds with a unit layout beside it; with a whole-core synthesis beside it revision 250b834 took 21 minutes 17 seconds (4,486
  CPU seconds), and the revision before the testbench
  change about 7,400 CPU seconds of top-level simulation (that change halved the CPU time of the
  twenty longest top-level tests, 3,554 to 1,783 CPU s side by side; ``doc/testplan.rst``, "CI run
  time"). With the simulators' builds first and about 3,900 CPU seconds of simulation on eight
  cores, ten minutes is still out of reach. Of a core test's CPU time Verilator's assertion-control
  queries (one per concurrent assertion per cycle, outside the project's code) still take 6 to 9 %.
  A build folder that already exists keeps the runtime optimisation it was built with when the
  runner's flags change (make does not track them); a fresh clone builds with ``-O3``.

- A BTB training write reaches lookups one cycle later than with the flop location table
  (location row read, then way choice): 68,432 mispredicts against 68,406 over the measure
  test's 16 seeds (0.04% more; delivered rate and bubbles equal). Forwarding the entry in its
  way-choice cycle to lookups removes the delay; written, not yet tested, not in this revision.
- The Management front end stays above its 50,000-cell unit budget (``doc/architecture.rst``,
  "Cell budget"). With the predictor tables and the I-cache tags as RAM macros (``ForceMacro``),
  out-of-context synthesis (Management, the command in ``doc/architecture.rst``, "Cell budget",
  on the RTL of revision 3e4055a, the first with the macros) gives ``elm_frontend`` 68,454 cells
  and 10,643 flops (34 macros), against 297,758 cells and 55,388 flops before (``make synth``;
  the out-of-context run before the change did not finish on the loaded machine), and
  ``elm_icache`` 19,385 cells and 1,880 flops (16 macros), against 43,908 and 7,764 before; a
  later whole-core synthesis, whose revision is not recorded, gives the front end about 81,000
  cells. The storage left in flops (fetch queue, resume buffer, block buffer, the linked return
  stack of 32 x 44 flops, the update buffer of 4 entries of about 165 bits) and the logic are not
  yet sized.
- The F1 path from the BTB and gshare macros is timed only without wires (``make sta``): the
  BTB's F1 bank register meets 2.5 ns into the I-TLB hit register (+607 ps, Management,
  revision 3e3f5e9) and into an I-cache data macro's address (+211 ps, Application, revision
  08f5c53); the budget (macro data at 0.22 ns, wrapper hold and bank muxes) is otherwise from
  the Liberty and planning figures.
- Every RAM-wrapper array of both configurations is a macro (``doc/architecture.rst``,
  "Storage", with the out-of-context figures: Management commit 34,011 cells, D-cache 44,476,
  MMU 51,472). The Management core with them (``make synth SYN_CFG_ID=1``, revision 9bbb110) is
  674,173 cells against its 300,000-cell target; over the 50,000-cell unit budget: issue
  173,824 (the physical register files are most of it), front end 81,345, FPU 65,317, MMU
  59,939 (its four PMP checkers, about 6,400 cells each, and its walk cache are the largest
  parts left) and LSU 50,127. The D-cache write-back buffer's data is a RAM candidate not yet behind a
  wrapper; the fetch queue, resume buffer, walk cache, micro-TLBs and safety records need more
  ports or same-cycle compares. No test checks that a product instance is a macro (only the
  synthesis reports show it), and the out-of-context timing of the macro read paths (all meet
  2.5 ns at the slow corner) was run with scripts that are not in the repository.
- Out of context under ``syn/elm_unit.sdc`` one pass-through fails in each of these units, with
  the arrays in flops or in macros: commit ``csr_req_i`` to ``csr_rsp_o`` (-573 ps Management,
  -603 ps Application), D-cache ``ptw_lock_valid_i`` to ``snoop_inv_o`` (-404 ps; before the
  macros ``refill_axi_rsp_i`` to ``inj_tag_fire_o``, -479 ps), MMU ``ctrl_i`` to ``if_rsp_o``
  (-997 ps); their layouts would fail setup on these paths. In Application two D-cache input
  paths from the R channel miss out of context: into the tag copies' write data by 24 ps (one
  unbuffered gate drives the parity bit to all 32 tag macros) and into the data banks'
  addresses by 79 ps.

Design choices that depart from a rule
--------------------------------------

- The micro-TLB entry array (``elm_utlb_entries``), the walk cache and the L2 TLB each repeat
  the check-code test of an entry, the lowest-error select, the injection flip and their
  assertions; one common protected-entry cell would serve all three.
- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` (1,692 lines; 1,225 lines that are neither blank nor comments between
  its port list and its assertions) is past 600 lines: besides the declarations and the port maps
  of its submodules it holds the stream prefetcher, the store drain on free lookup ports, the
  FENCE and device-access control and the completion ports, none of them split out yet.
  ``rtl/dcache/elm_dcache.sv`` (833 lines) is past 600 lines too, but holds only ports,
  declarations, the port maps of its twelve submodules (``elm_dcache_dc1`` once per address
  pipe), four assignments and its assertions; the largest logic module, ``elm_dcache_dc2.sv``, has
  432 lines of statements between its ports and its assertions (755 in all).
- The lookup ports of the D-cache and the unit-to-unit interfaces inside the core use fixed
  package types; only the AXI and snoop ports take their structs as type parameters.
