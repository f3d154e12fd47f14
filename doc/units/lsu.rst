Load-store unit (elm_lsu)
=========================

The load-store unit executes loads, stores and FENCE on ``Cfg.num_agus`` address pipes, keeps
the load queue (LQ) and store queue (SQ) in program order, forwards store data to loads,
detects memory-ordering violations, sequences device accesses at the ROB head and drains
committed stores into the L1 data cache (``doc/units/dcache.rst``). It is connected to
``elm_dcache`` through the structs of ``rtl/pkg/elm_mem_pkg.sv``.

.. contents::
   :local:

Files
-----

============================  ==========================================================
File                          Content
============================  ==========================================================
``rtl/pkg/elm_mem_pkg.sv``    structs between elm_lsu and elm_dcache, queue positions
``rtl/lsu/elm_lsu_pkg.sv``    pipe-stage operation and payload types, byte-enable, alignment
                              and load-value functions
``rtl/lsu/elm_lsu_ag.sv``     AG stage: slot source (issue, head-sequencer pass, prefetch,
                              drain, replay), address, micro-TLB lookups, checks, AG outputs
``rtl/lsu/elm_lsu.sv``        top: DC1 searches, stage registers, stream prefetch, completion
                              ports, fences, device loads, FENCE.I, queue instances
``rtl/lsu/elm_lsu_dc2.sv``    DC2 stage: load results, cancels, completions, LQ outcomes,
                              ordering marks, drain and head-sequencer pass outcomes
``rtl/lsu/elm_lsu_hu.sv``     head sequencer: LR/SC, AMOs (with the AMO ALU), device stores,
                              loads and stores crossing a doubleword
``rtl/lsu/elm_lsu_lq.sv``     load queue: entries, replay states, replay select, device
                              load candidate, ordering-violation search
``rtl/lsu/elm_lsu_sq.sv``     store queue: entries, commit pointer, forwarding search and
                              data merge, drain pointer, deferred store completions
``rtl/lsu/elm_lsu_ssp.sv``    store-set dependence predictor: SSIT, LFST, training, clear
``rtl/lsu/lsu.f``             file list
============================  ==========================================================

Structures per configuration
----------------------------

======================  =====================  =====================
Structure               Application            Management
======================  =====================  =====================
address pipes           2                      1
load queue              32 entries (flops)     8 entries (flops)
store queue             24 entries (flops)     8 entries (flops)
fence queue             8 entries              4 entries
store-set ID table      256 entries            64 entries
store sets (LFST)       32                     8
======================  =====================  =====================

An LQ entry holds the physical address (56 bits), size, sign, FP and destination flags, the
destination register, ROB index, SQ position, branch mask, state, the MSHR it waits for, the
predicted store's SQ position and the SSIT index of its PC (about 115 bits). An SQ entry holds the physical address, byte enables, data (64 bits), size,
ROB index, LQ position, branch mask and the committed, device and completion-pending flags
and the virtual page number (about 210 bits).

Every queue is below the 4,096-bit limit per array and is built from flops: the searches
(forwarding, ordering) need every entry in parallel.

Queue positions carry a phase bit above the index (``{phase, idx}``): the phase flips each time
the index wraps from ``entries - 1`` to 0 (sizes need not be powers of two). Position ``a`` is
older than ``b`` when the phases are equal and ``a.idx < b.idx``, or the phases differ and
``a.idx >= b.idx``; this holds for ``a`` from ``entries`` positions before ``b`` up to
``entries - 1`` after it, which covers every pair compared here: an entry against the position
recorded by a younger micro-op (in a full queue the head entry is exactly ``entries`` before the
tail, with equal indices, and is older), and the commit pointer against the tail. At dispatch
the phase of ``uop.lq_idx``/``uop.sq_idx`` is the tail's phase, flipped when the index is below
the tail index (it wrapped within the group).

Allocation and release
----------------------

* Dispatch: a slot with ``FuLoad`` or LR allocates LQ entry ``uop.lq_idx``; ``FuStore``, SC
  and the other AMOs allocate SQ entry ``uop.sq_idx`` (``elm_pkg::uses_lq``/``uses_sq``). The
  tails advance by the number allocated.
  ``lq_tail_o``/``sq_tail_o`` and the free counts ``lq_free_o``/``sq_free_o`` are registers
  (counts as of the last edge).
* A load's entry records the SQ position of its first younger store (``uop.sq_idx`` and
  phase); a store's entry records the LQ position of its first younger load (``uop.lq_idx``).
* Mispredict (``br_update`` valid and mispredict): entries whose branch mask has ``br_tag`` are
  invalidated; the tails move to ``br_update.lq_idx``/``sq_idx``, with the phase of the
  killed entry at that index (if nothing was killed the tail stays). Dispatch slots of that
  cycle with the bit set are not allocated. Resolved bits are cleared in every entry and
  pipe stage.
* Flush: every LQ entry, every uncommitted SQ entry, every pipe stage except store drains,
  the fence queue and all deferred completions are dropped; the SQ tail moves to the commit
  pointer. Committed stores stay and drain.
* Loads leave the LQ head by ``commit_i.ld_count``. ``commit_i.st_valid`` moves the SQ commit
  pointer by one; committed stores leave the SQ head once written to the cache (or, for
  device stores, once the B response arrived). ``sq_drained_o`` = no committed store in the SQ.

Address pipes
-------------

Pipe ``p`` takes ``mem_issue_i[p]`` (registered at the end of RF in the issue unit) or, when
that is empty, an internal operation. The last pipe's empty slot carries, in this order of
priority, a head-sequencer pass, a stream-prefetch lookup, then a store drain or a load replay
(alternating when both wait); the empty slot of any other pipe carries a further load replay.
When a head-sequencer pass, a replay, a prefetch or a deferred completion waits, or a store
drain has waited four cycles for a free lookup port (see Store drain), ``agu_ready_o`` of the
last pipe is low; the issue unit then selects nothing for that pipe, so its AG slot two cycles
later is free. A store drain otherwise uses the D-cache lookup port of a slot whose operation
does not look up the cache, and takes no issue slot. The candidates are registers: the LQ's
``num_agus`` replay candidate registers (valid and entry index, see "Replay candidates"
below) and the SQ drain pointer; the AG cycle muxes their stored physical address by the
registered index, so a replay needs no address add and no priority encoder sits in front of
the AG choice.

=====  ===============================================================================
Stage  Work and path (2.5 ns budget)
=====  ===============================================================================
AG     VA = rs1 + sign-extended immediate (64-bit add, about 1.5 ns; the 9 index bits
       [11:3] settle after about 0.7 ns). The D-cache request (``dc_req_o``: valid, op,
       set VA[11:6], bank VA[5:3], byte enables, data) goes to the arrays from the index
       bits and from registered state only: a first-pass load requests unless it crosses
       a doubleword (VA[2:0] and the size), replays, drains, prefetches and head-sequencer
       passes carry a registered address. The data micro-TLB (``dtlb_req_o``) compares
       VA[38:12] with every entry after the add (about 0.5 ns) and registers the one-hot
       match vector and hit. ``ld_wakeup_o`` for loads with a destination; the LQ
       virtual-address copy (``elm_mmu_lq_va``). Path: add, CAM compare, register:
       about 2.1 ns; index bits to the macro inputs (port arbitration, about 0.8 ns):
       about 1.6 ns. Nothing here depends on the add's upper bits beyond the CAM.
DC1    Translation outcome (``elm_lsu_dc1``): physical page by an AND-OR select of the
       registered match (about 0.4 ns), permissions, PMP (about 1.4 ns) and status from
       ``dtlb_rsp_i`` (about 1.9 ns after the edge); main-memory range check of the
       physical address; misaligned-device, crossing and head-sequencer classification.
       To the D-cache: ``dc_ppn_o`` (PA[55:12], about 0.5 ns; tag compare, MSHR compare,
       fill-hit compare in elm_dcache about 1.3 ns more); the lookup of a first-pass load
       that faulted, missed the micro-TLB or is a device access is killed in DC2
       (``dc_kill_o``, from the registered outcome: no allocation), also when DC1 drops the
       operation for a flush or a mispredict (the D-cache has no flush input; the kill is
       registered from the DC1 valid before that drop). SQ address write of stores (address, byte
       enables, data aligned to the doubleword, virtual page) and LQ address write of
       loads, with the physical address. Forwarding search of loads (SQ compare of
       PA[55:3] and per-byte youngest-older select, about 0.5 + 1.1 ns after the page) and
       ordering-violation search of stores (LQ compare); a load and an older overlapping
       store in DC1 of two pipes in the same cycle do not see each other in the queues:
       the load replays (below). The fence check (FENCE: the LQ's oldest-pending
       encoder, ROB-age compare, SQ head terms; about 2.0 ns). Registered: translated
       payload, forwarding select, violation, same-cycle overlap, fence check.
DC2    D-cache way select, SECDED correction (in elm_dcache, ``dc_rsp_i``). In the LSU:
       per-byte merge of forwarded bytes over cache data, alignment (shift by PA[2:0]),
       sign or zero extension, NaN-boxing of FLW, ``ld_res_o``, ``ld_cancel_o`` (from the
       registered DC1 outcome and the D-cache response only), ``mem_cpl_o`` (a fence's
       from the registered DC1 check), LQ/SQ state update.
=====  ===============================================================================

Load-to-use is three cycles: AG in t, data on ``ld_res_o`` in t + 2, dependent in EX in t + 3.
DC2 path: DC1/DC2 register (72-bit code) -> SECDED correction (about 0.7 ns) -> byte merge
(one AND-OR level, forwarded bytes prepared in parallel) -> 8:1 byte shift -> extension:
about 1.6 ns.

Replay candidates
-----------------

The LQ keeps ``num_agus`` candidate registers (valid, entry index), filled from slot 0 up;
candidate 0 feeds the last pipe's internal slot, the others the empty issue slots of the
other pipes, in order. In every cycle the next candidates are written from LQ flops, this
cycle's mispredict and flush, and the AG stage's takes (``repl_take_i``), never from DC2:

* a candidate that is not taken (``repl_take_i``) and whose load is not killed by this
  cycle's mispredict stays, in its order;
* the free slots after them take the oldest ready entries that are not candidates already:
  valid, ``LqReady``, not waiting for a predicted store, not killed this cycle (an age mask
  from the LQ head index and a lowest-one priority encoder, applied once per slot);
* a flush empties every slot.

A DC2 outcome is written into the LQ's state at the end of DC2 (cycle t); in t + 1 the select
reads that state and writes the candidate; in t + 2 the AG stage can take it. The cost is one
cycle from a DC2 outcome (or an MSHR wake-up, or a device response) to the replay: a select
that fed the AG stage directly would replay in t + 1. A registered candidate is still ready
when it is offered: an ``LqReady`` entry changes state only by its own replay, and the
predicted-store wait of a ready load cannot come back (the SQ entry cannot wrap twice).
Candidates are not strictly the oldest ready loads: a kept candidate goes before an older load
that became ready after it was chosen. Neither correctness nor progress needs the age order:
every replay slot takes a candidate, and the new picks are the oldest ready loads that are not
candidates, so every ready load becomes a candidate.

Measured cost (the runner of ``make test``, ``dv/scripts/run_tests.py --top-only --filter bench
--cfg application``, with the registered candidates and fence check): ``bench_sort_hash``
1.989 IPC (2.043 before, the README's figure; target at least 1.6), ``bench_daxpy`` 1.792
cycles per element (unchanged), ``bench_load_use`` 2.992 cycles, ``bench_stream`` 6.653 bytes
per cycle (6.678 before).

Stage budgets (2.5 ns): the candidate cycle is flops of the state and predicted-store wait
(a 24:1 mux of SQ flops, about 0.5 ns), the masks, two priority encoders from the head (about
0.8 ns for 32 entries) and the kept/new mux (controlled by ``repl_take_i`` from the AG choice,
about 0.3 ns at the end) into the candidate registers: about 1.6 ns. The AG choice then reads
the candidate valid (a flop), the deferred-completion and fence flags (flops, see FENCE) and
the issue slot valid, and muxes the candidate's fields by a registered index (a 32:1 mux of
flops, about 0.5 ns) into the D-cache request, the walker port's arbitration and the load
wakeup. No path crosses DC2 outcome -> LQ -> AG choice -> D-cache in one cycle.

Issue slots of the two memory benchmarks
----------------------------------------

Measured by the runner of ``make test`` (``dv/scripts/run_tests.py --top-only --filter bench
--cfg application``), before the drain change below: ``bench_stream`` 6.678 bytes per cycle
(65,536 bytes in 9,814 cycles, 8,192 loads retired, 0.83 per cycle), ``bench_daxpy`` 2.333
cycles per element (9,554 cycles for 4,096 elements). The test report prints no counters of
the LSU's pipes, so the split below is derived from the design's slot rules and these figures,
not counted in the pipes. After the drain change the same run gave ``bench_daxpy`` 1.792 cycles
per element (7,341 cycles), ``bench_stream`` unchanged (it has no stores) and
``bench_sort_hash`` 2.304 IPC (2.340 before).

* Every load, first pass or replay, owns one AG slot, the load wakeup bus of its pipe in AG
  (``ld_wakeup_o``) and the result slot of that pipe two cycles later (``ld_res_o``): the
  issue unit's speculative wakeup ties a dependent to the cancel of the pipe whose bus woke it
  (``elm_issue_pkg::src_next``), so a result can only be delivered in the DC2 slot of the pipe
  whose bus announced it two cycles before. The two pipes therefore deliver at most two load
  results per cycle, and a load that misses spends one on its first pass (wakeup, then
  cancel).
* ``bench_stream``: a 64-byte line holds eight loads; each misses (the demand reaches the
  refill front: two pipes issue 16 bytes per cycle, 8 MSHRs at about 40 cycles of refill
  latency deliver at most 12.8), merges into the MSHR and replays after its chunk: 16 load
  slots plus one prefetch lookup per line, 8.5 cycles per line of two pipes, at most 7.5 bytes
  per cycle. The measured 9.6 cycles per line leaves about 2 slots per line to conflicts and
  to replays after ``DcNoMshr``. 12 bytes per cycle needs at most 10.7 slots per line.
* ``bench_daxpy``: each element is two FLD, one FSD and, before this revision, one drain lookup
  in an issue slot of the last pipe: four slots of two pipes, at least 2.0 cycles per element,
  the target itself.

Refill delivery to merged loads: the design and why it is not built
--------------------------------------------------------------------

A refill beat (16 bytes, two words) could complete the loads merged into its MSHR without a
replay lookup: the LQ matches the entries in ``LqWaitMshr`` on that MSHR and chunk, the beat
words are registered with the chunk, and the selected load gets its result and completion two
cycles after a wakeup, as in DC2. By the wakeup rule above this needs the wakeup bus of a pipe
in a cycle where that pipe's AG operation broadcasts none (a store, a prefetch, a drain, an
empty slot), and that pipe's result and completion slots two cycles later; where forwarding
cannot happen the entry becomes ``LqReady`` and replays as now. Such a delivery saves the
replay's lookup and about four cycles of latency, but not a result slot, which is what limits
``bench_stream``: every load still needs two (first pass and delivery), so the bound stays
near 8 bytes per cycle (one prefetch slot per line is shared). Forwarding pays only with a
load-result port of its own in the issue unit: a third integer and FP register-file write
port and a non-speculative wakeup bus (``ld_new`` = 0, so no cancel applies), on which a
delivery is granted whenever a refill beat has a waiting load. With it each streaming load
costs one slot, about 4.5 cycles per line of two pipes (about 14 bytes per cycle), and the
eight MSHRs become the limit. That port is an interface change of ``elm_issue`` and
``elm_core``, not made in this revision; ``doc/known_issues.rst`` lists it. Rules the
delivery must keep, for when the port exists: the SECDED code of a beat is computed on the way
into the array, so the forwarded words are the bus data (no correction needed), and a beat with
SLVERR/DECERR forwards nothing (the load replays and finds the poisoned line); a load whose
first pass took bytes from the SQ, or that an older store resolving while it waits overlaps
(the ordering search, extended to waiting entries), replays instead; the forwarded load counts
as in DC2 for the ordering-violation and snoop searches in its result cycle.

Store-to-load forwarding
------------------------

A load compares its doubleword address (PA[55:3]) with every SQ entry whose address is known
and that is older than the load (position before the load's recorded SQ position, including
committed entries still draining). Per byte of the doubleword the youngest older store that
writes the byte supplies it (an age mask from the load's SQ index and a leading-one priority
encoder: the last candidate in circular order before that index);
bytes no store writes come from the cache. A load can therefore merge bytes from several
stores and the cache in one pass (partial overlap); no forwarding case replays. A load all of
whose bytes are forwarded completes even if the cache misses. Store data always arrives with
the address (``issue_t`` carries both), so a forwarding store never lacks its data.

Older stores whose address is still unknown are assumed not to alias, unless the store-set
predictor names one of them (below); the ordering check repairs a wrong guess.

Ordering violation
------------------

A store in DC1 compares its doubleword address and byte enables with every LQ entry younger
than the store (position at or after the store's recorded LQ position) whose address is known
and that has produced data: completed loads, and loads in DC2 in this cycle (their search ran
before the store's address was visible). Loads in AG in this cycle see the store in their own
search in DC1 (the store's SQ entry is written at the end of its DC1). A younger load in DC1 of
another pipe in the same cycle sees neither the store in the SQ nor is seen by it in the LQ:
when their doublewords and bytes overlap (and the store is older by ROB age), the load sees a
port conflict in DC2 and no forwarded bytes, so it replays (``LqReady``, wakeup cancelled) and
forwards from the store on its next pass. The oldest match is the first in circular order from the store's LQ index
(an age mask and a lowest-one priority encoder). In DC2 the store sends, on its own pipe's
``mem_cpl_o``, a completion of that load with ``refetch = 1``; the load's LQ entry is marked,
so any later completion of it also carries ``refetch``. The store's own completion is deferred
(``completion pending`` in the SQ) and sent on a later free completion slot, so the mark is
always earlier than the store's completion. The check is conservative (a load that got its
bytes from a younger store than the resolving one is refetched too). The memory queue issues
loads ahead of older stores whose address is unknown (``doc/units/issue.rst``), so this is the
path that repairs a wrong guess: the flush starts at the load (the existing refetch), and the
mark trains the store-set predictor. ``ev_viol_o`` pulses in each cycle with a mark, for the
test report's violations per thousand instructions.

Memory dependence prediction (store sets)
-----------------------------------------

Store sets as in Chrysos and Emer, "Memory Dependence Prediction using Store Sets" (ISCA 1998),
built in ``elm_lsu_ssp`` so that the issue queue needs nothing but its age-ordered select:

* Store-set ID table (SSIT): 256 entries in Application, 64 in Management, indexed by
  ``pc[8:1] ^ pc[16:9]`` (resp. six bits); each holds a valid bit and a store-set number
  (32 resp. 8 sets).
* Last-fetched-store table (LFST): one entry per set, the SQ position of the youngest
  dispatched store of the set. At dispatch a load in a set records the LFST position as its
  predicted store; a store in a set replaces the entry (slots of one group see the stores of
  earlier slots). An entry is cleared when its store writes its address (DC1), and all entries
  on a flush or mispredict.
* Use: a load whose predicted store has no address yet is parked in DC2 of its pass
  (state ``LqReady`` with the wait condition, wakeup cancelled, nothing completed) and is
  selected for replay only once that SQ entry has its address or has left. The wait is a
  level on the SQ entry (valid, address known, phase), so no event is lost; the entry cannot
  wrap twice while the load is in the LQ, so index and phase identify the store.
* Training: a store's ordering mark (one per cycle, the lowest pipe) puts the store and the
  load into one set: a new set numbered by the store's SSIT index when neither has one,
  the set of the one that has one, or the smaller number when both do.
* The SSIT is cleared every 65,536 cycles (a 16-bit counter), so stale pairings age out.

Stage budgets: the SSIT and LFST reads at dispatch are a 256:1 and a 32:1 mux of flops (about
0.8 ns) in the LSU's dispatch cycle, whose other work is the LQ/SQ allocation; the wait check
is a 24:1 mux of registered SQ bits per LQ entry, into the replay select (about 0.5 ns before
the select's priority encoder).

Load replay states
------------------

==================  =================================================================
LQ state            Leaves when
==================  =================================================================
``LqIssue``         dispatched, waits for its first pass from the issue unit
``LqWaitMshr``      miss merged into MSHR m: ready when m is free or the 16-byte chunk
                    of the load has been written (critical word first, early restart)
``LqWaitMshrFree``  no MSHR or write-back buffer entry: ready when the D-cache reports one
``LqReady``         port conflict, or woken: a replay candidate in the next cycle, replays
                    on a free slot from the cycle after (a load whose predicted store has
                    no address becomes a candidate once it has one; a load parked on a
                    micro-TLB miss once its miss slot allows, below)
``LqInPipe``        replay in flight
``LqWaitHead``      device load: waits for ROB head, empty committed SQ, idle device port
``LqDevWait``       device request sent: waits for the response
``LqDone``          data delivered (or exception completed)
==================  =================================================================

A load is never retried without a reason to succeed: it waits for the event that makes it
possible (MSHR progress, a free MSHR, a miss slot's outcome). A replay that follows a refill hits
unless the line was evicted again in between.

Loads parked on a micro-TLB miss
--------------------------------

A load whose first pass (or translated replay) neither hits nor faults in the data micro-TLB
(``TlbMiss``, ``TlbMissFull``, ``TlbNeedHead``) and does not cross a doubleword parks in the LQ
instead of completing with ``refetch``: DC2 writes ``LqReady`` with a park flag, cancels the
wakeup and sends no completion. The entry keeps the status and the slot of the lookup
(``dtlb_rsp_i.slot``) and waits on levels of the micro-TLB's ``status_o`` (``dtlb_status_i``),
so no event is lost:

==================  =====================================================================
Lookup status       The parked load becomes a replay candidate when
==================  =====================================================================
``TlbMiss``         ``slot_busy[slot]`` is low (the walk filled, faulted or retried)
``TlbMissFull``     ``slot_free`` is high (a slot any load may take), or the load is at the
                    ROB head and some slot is not busy (the head may reclaim any record)
``TlbNeedHead``     the load is at the ROB head (a fault record of its page is kept for it)
==================  =====================================================================

"At the ROB head" is the LQ head entry with the ROB head index and the head permission,
registered (one cycle late; a stale answer only wakes a load that parks again); the index
compare is the LQ head entry's ROB-head flag ("ROB-head flags"). A woken load replays like any
ready load (replay candidates), but with a translation: in AG the LSU drives the pipe's
micro-TLB port with the load's virtual address (page number from ``elm_mmu_lq_va``, page offset
from the LQ address) and ``nonspec`` = the load is at the ROB head. Replays use only slots
without an issued operation, and the head sequencer's translation pass excludes a replay on the
last pipe, so the port is free. The D-cache request of AG carries the page offset, as for a
first pass; in DC1 the pass takes the translation like a first pass (physical page to the
D-cache, LQ address write, forwarding search), and a fault, a further miss or a device address
kills its D-cache lookup in DC2. The outcome is then that of a first pass: data, an MSHR wait,
``LqWaitHead`` for a device load, the exception, or parked again.

Slot pins (``dtlb_wait_o``, to ``elm_mmu``'s ``ls_wait_i``): a parked load whose status was
``TlbMiss`` or ``TlbNeedHead`` pins its slot from its DC2 cycle until its next pass ends in DC2;
a squashed load (mispredict or flush) releases the pin with its entry. The micro-TLB keeps the
fault record of a pinned slot for its load and lets any miss reclaim an unpinned load record
(``doc/units/mmu.rst``, "Micro-TLB"). Stores, LR, SC, AMOs and loads crossing a doubleword keep
the refetch: they come back from the ROB head, where their lookup reclaims or consumes a record.

Stores do not park. A store whose lookup misses writes nothing into the SQ (the DC1 write of
address, byte enables and data needs the translation), and a store passes once through an
address pipe, from the memory issue queue; the SQ only drains committed stores. A parked store
would need its data and virtual address written into the SQ without a physical address, a
second source of store passes in AG (the last pipe's internal slot already carries the head
sequencer, prefetches, drains and load replays), and its ordering-violation search of the LQ
run again on the translated pass, with the loads that forwarded from or passed it. The common
store miss is also the D-bit case (a store to a page whose entry has D clear), whose walk may set
D only for the access at the ROB head (``nonspec``), so such a store returns from the head in
any case. LR, SC and AMOs are performed by the head sequencer at the ROB head.

Progress: the head load never waits behind a younger load. It waits for its own slot
(``TlbMiss``: the walk ends, at the latest by the bus time-out), for any slot that is not busy
(``TlbMissFull``), or not at all (``TlbNeedHead`` at the head replays at once); at the head its
lookup has ``nonspec`` = 1 and may reclaim every record. A younger parked load waits at most
until it is the head.

Timing: the wake conditions are levels of the micro-TLB's slot flops and of LQ flops (a mux by
the stored slot) into the park flag register; the candidate select reads the registered flag
(``ready`` = valid, ``LqReady``, no predicted-store wait, not parked: flops only) before its
priority encoders, as for the other replay candidates, so the re-issue choice adds one AND
term to the candidate path of "Replay candidates" (about 1.6 ns of 2.5 ns). The translated
replay's lookup is a 32:1 mux of the page number by the candidate's registered index (about
0.5 ns) into the micro-TLB's CAM compare (about 0.5 ns); no address add. ``nonspec`` is the
LQ's registered ROB-head flag of the replay's entry, a 32:1 mux of flag flops by the same
index, into the micro-TLB's lookup register ("ROB-head flags"). These are planning figures:
this revision was not synthesized or timed.

Root cause of the lost A/D update of the first parking revision: with a micro-TLB miss
completing with refetch, every instruction younger than the missing load was flushed and
executed again after the walk; a parked load flushes nothing, so a younger load of the PTE (the
kernel's check of the A bit right after the load that needs it, ``sv39_svadu``) read the PTE's
line before the walker's compare-and-set and kept the old value. The fix is the A/D lock
search of "Load-load ordering on line invalidations" below: with it the older parked load is
marked, its completion refetches, the kernel's load reads the PTE again after the write and
returns it with A set. Without the search (a copy of this RTL with it taken out),
``sv39_svadu`` fails as the first revision did, at cycle 110142 (``x15`` 0x20002407, Spike
0x20002447), and the memory scoreboard reports that memory already held 0x20002447 when the
load returned 0x20002407: the compare-and-set had reached the D-cache, and the load had read
the line before it. No D-cache defect is involved in this case (the D-cache's open defects are in
``doc/known_issues.rst``).

Run on this revision (the runner of ``make test``, ``dv/scripts/run_tests.py -j 2 --top-only``
per configuration on the lines of ``dv/tests/top.list`` whose names contain ``sv39``,
``race_``, ``rand_vm``, ``mmu``, ``bench_``, ``smode`` or ``fault_``, on the core testbench of
this RTL): ``sv39_svadu`` passes in both configurations against Spike (Application: the
testbench's ``ad_mark`` counter saw 10 lock cycles that marked a load, ``tlb_park`` 88 parked
loads), ``race_sfence_ad`` passes (Application; ``ad_mark`` 1906, ``sfence_ad`` 12),
``fault_lost_walk`` passes in both configurations (trap 268 cycles after the dropped read in
Application, 288 in Management, window 252 to 288). The benchmark figures are unchanged
(Application, before and after: ``bench_sort_hash`` 1.989 IPC, ``bench_daxpy`` 1.792 cycles
per element, ``bench_stream`` 6.143 bytes per cycle (known failure, target 12),
``bench_load_use`` 2.992 cycles, ``bench_branch`` 8.000 cycles, ``bench_alu_chain`` 1.044 and
``bench_fma_chain`` 3.974 cycles per element; ``bench_sort_hash`` parks no load, ``tlb_park``
0). In all, 38 of these tests pass and one is the known failure ``bench_stream`` in the
Application configuration, and all 35 pass in the Management configuration (``doc/testplan.rst``,
"Micro-TLB miss parking and the MMU's context rules").

Stream prefetch
---------------

When the first passes of cacheable loads step from one line to the next (line ``L + 1`` after
``L`` in one page, or line 0 of a page after line 63 of the previous demand page), a stream is
active: the lines up to ``Cfg.mshr_entries - 1`` ahead of the newest demand line, and only in
that line's 4 KiB page, are looked up by prefetch operations (one lookup per free last-pipe
slot, before replays); a lookup that misses allocates an MSHR like a load, and nothing is
completed. A load at most that distance behind the newest demand line is ignored (older
lines); a load to any other line ends the stream. A load of another page than the stream's
trains the stream (moves it to its page, or starts a new one there) only when no older branch
is unresolved: its DC2 branch mask (``br_mask`` as registered into DC2, so a branch resolved in
that cycle still counts) is zero; a load of another page under an unresolved branch is ignored.
So a load on a mispredicted path, which can run past the exit branch of a stream loop into the
next page, never moves the stream there, and the stream's page is always one that a load not
younger than a pending branch was translated in. Loads of the stream's own page train it
whatever their mask. Configurations with fewer than four MSHRs do not prefetch.

Bounds: the stream keeps the physical and the virtual page of the load that trained it. A
lookup carries the virtual address (that page, its line) to the last pipe's micro-TLB port
like a load (``AccLoad``, 16 bytes at the line's start, ``nonspec`` = 0): DC1 takes the
physical address, the PMP and permission check and the main-memory range check of the
translation; a fault, a micro-TLB miss (the lookup is dropped with ``dtlb_kill_o``, no walk
starts) or a device address kills the D-cache lookup in DC2 (``dc_kill_o``: no allocation, no
bus read). So no prefetch reads a frame the program has not mapped (it never leaves a page a
load was translated in), a PMP-denied region (also one that starts inside the page) or an
address outside main memory. Test: ``pf_page_bound`` (streams up to the end of a page followed
by a page the program never touches, up to the end of main memory, and up to a locked PMP
region starting in the middle of a page) with ``+forbid_read`` (``elm_tb_perf`` fails on any
AXI read in the PMP region and past main memory), ``+forbid_pf_read`` (it fails on a
stream-prefetch read of the page after the first stream; a demand load on a mispredicted path
may read that page in M mode, and is counted and printed) and ``+pf_min`` (at least that many
prefetch lookups where the configuration has a prefetcher). ``elm_tb_perf`` attributes every
AXI read to its source (stream prefetch, demand load, store drain or head sequencer, walker,
fetch, device) through the bus interface's ID table and the allocating pipe of each MSHR
(``doc/testplan.rst``). Measured in the Application configuration (``run_tests.py --top-only
--cfg application --filter pf_page_bound``): before the rule for loads of another page, the
test's two reads of the page after the first stream (lines 3 and 6) were stream prefetches
(read sources: 48 stream prefetch, 50 demand load, 15 fetch, 1 device); the rule is the only
change and removes both (41, 55, 16, 1, none in a forbidden range), so the stream had been
moved there by loads under the unresolved exit branch. ``bench_stream`` is unchanged by the
rule (6.143 bytes per cycle, 10,668 cycles); ``bench_sort_hash`` drops from 1.989 to 1.908 IPC
(target 1.6 met; ``doc/known_issues.rst``); the other benchmarks are unchanged
(``--filter bench_``). The Management configuration (no prefetcher) was
not run on this revision.

Stage budget at 2.5 ns. The stream state is registered and the AG choice sees flops only:

* Training cycle (DC2 of the loads, into the stream registers): per pipe one page equality
  (44 bits, about 0.35 ns) in parallel with the OR of the registered branch mask (8 bits), 6-bit
  line-index compares and increments (about 0.3 ns), the pipes
  in order (two in Application: about 1.3 ns in all); then the next lookup's valid from the
  next line index and the newest demand index (7-bit subtract and compare, about 0.35 ns) into
  ``pf_valid_q``. The take of this cycle's lookup (from the AG choice) enters only the 7-bit
  increment of the next line index.
* AG cycle: ``pf_valid_q`` and the registered line and virtual address enter the internal-slot
  choice and the D-cache request and micro-TLB address muxes; the micro-TLB address mux is
  selected by registered state (no issued micro-op, no translation pass), the lookup's valid by
  the choice.

The previous stream state (50-bit line numbers: a subtract and compare on the line address
into the AG choice, and 50-bit add and compare chains per pipe) was the worst path of the
Application configuration (``make synth``, ``make sta``, an earlier revision: LSU -1,047 ps,
D-cache -790 ps, walker port -102 ps into the tag copies). The new structure has not been
synthesized or timed (see ``doc/known_issues.rst``). The prefetcher exists
for the streaming target (12 bytes per cycle against a 30-cycle memory): by Little's law about
eight lines must be in flight, while the LQ alone holds only four lines of 8-byte loads.

Head sequencer
--------------

Some operations are performed only when their instruction is at the ROB head and every older
store is written: LR, SC and the AMOs (``FuAmo``, which the memory issue queue sends only at the
head), device stores, and cacheable loads and stores that cross a doubleword (misaligned). The
head sequencer (``elm_lsu_hu``) performs them, one at a time, through the last pipe; elm_lsu
builds its passes and reports each pass's DC2 outcome back to it:

=================  ============================================================================
State              Work
=================  ============================================================================
``HuIdle``         takes an operation: the DC2 pass of an LR/SC/AMO without exception, the
                   oldest uncommitted SQ entry when it is a device or crossing store at the ROB
                   head (``hd_valid_o``), or the LQ head when it is a crossing load in
                   ``LqWaitHead`` at the ROB head
``HuDrain``        ``agu_ready_o`` is low on every pipe and no replay or prefetch starts; waits
                   three cycles (micro-ops selected before arrive), for empty pipes and for
                   every committed store to be written (``sq_drained``); then an AMO goes to
                   ``HuWindow``, a device store to ``HuDevReq``, the others to ``HuGo``
``HuWindow``       AMO only: its read-write window request (``amo_win_req_o``, a flop) is up;
                   waits for the D-cache's grant (``doc/units/dcache.rst``, "Line holds")
``HuGo``           sends the next pass down the last pipe (``PipeHdRd``, ``PipeHdWr``) in its
                   first empty issue slot
``HuInPipe``       waits for the pass's DC2 outcome: done, next part, AMO value read, port
                   conflict (send again), miss (``HuWaitMshr`` until the MSHR is free) or no
                   MSHR (``HuWaitAvail`` until ``mshr_avail``)
``HuCalc``         AMO: new value from the old value and rs2 (64-bit add, logic, signed and
                   unsigned min/max; ``.W`` on the sign-extended low words), then the write
``HuDevReq``       device store: one single-beat write on the device port
``HuDevWait``      waits for the B response; SLVERR/DECERR makes the completion a store access
                   fault
``HuCpl``          sends a completion-only pass (``PipeHdCpl``): after a device store, or when
                   a write pass used its completion slot for an ordering mark
=================  ============================================================================

Passes by operation:

* LR: one read (``DcOpLr``); on a hit elm_dcache reserves the address; the value completes the
  instruction and wakes its dependants like a load.
* SC: one write (``DcOpSc``); elm_dcache writes only if the reservation holds the same address
  and the line hits, and reports ``sc_fail`` otherwise (nothing written, no allocation). The
  result is 0 on success and 1 on failure. Any SC clears the reservation.
* AMO: the window (``HuWindow``), a read (the old value goes to rd at once), ``HuCalc``, then
  a write (``DcOpStore``) of the new value. A miss on either pass allocates an MSHR and the
  pass is sent again. Nothing else uses the cache in between, so the read-modify-write is
  atomic for this hart, and snoops wait while the window is open.
* Crossing load: a translation pass (``PipeHdXl``) of the next doubleword's virtual address
  through the last pipe's micro-TLB port (permissions and PMP for the bytes of the second
  part, ``nonspec`` = 1), then reads of the doubleword at the address and of the next one at
  the translated address; the second read merges both (shift of the 16-byte pair by PA[2:0])
  and completes. The two doublewords may be in different lines and pages.
* Crossing store: the same translation pass, then writes of the low part (byte enables
  ``be``) and of the next doubleword (``be_hi``) at its translated address; the data is kept
  rotated to the byte offset, so both parts take their bytes from the same word. No part is
  written before both are checked.
* The translation pass ends the operation on a fault (completion with the exception), on a
  device address (the misaligned exception) or on a micro-TLB miss (completion with
  refetch: the walk runs meanwhile); otherwise the physical address of the second part is
  kept (``pa2``) for the data passes.
* Device store: see below.

The AMO window request
~~~~~~~~~~~~~~~~~~~~~~

The request leaves a flop (``win_req_q``, whose next state is decoded from the sequencer's next
state and kind): it rises in ``HuWindow``, the cycle after the drain is complete, and falls in
the cycle after the AMO's last outcome (the write pass's, a read exception's completion pass's)
or a flush. The read pass is sent in the cycle after the grant (``HuGo``), so the window's
bounds from its grant are unchanged (``doc/units/dcache.rst``, "Line holds"). Assertions
``a_win_req_state`` (the flop equals the decode of the state in every cycle) and
``a_window_drained`` (the window is requested only with every older store written), both of
``elm_lsu_hu``.

Timing: the D-cache's window grant, its snoop hold and the snoop freeze in the DC2 check of every
lookup depend on the request in the same cycle, so the request must not carry the drain check: the
SQ's drained compare (SQ head against the committed stores), the three-cycle quiet count and the
empty pipes. In the whole-core netlists (``make sta``, slow corner, both configurations) a request
decoded from that check arrived 540 to 560 ps after the clock and the freeze enable 660 to 680 ps,
in front of the DC2 outcome on the worst paths of the Management issue unit and of the Application
LSU and D-cache. Planned depth: the flop's clock to output (70 to 100 ps in those netlists), then
three gates in the D-cache (grant, hold, freeze enable) to the freeze's AND with the compare of the
snoop's line with the lookup's address, about 0.2 ns after the clock; the line compare starts at
registers too. The request's own next state is the sequencer's next state (from the DC2 pass
outcome ``ev_i`` and the flush) and its decode. Measured out of context only (``elm_lsu_hu`` alone,
Management configuration, Yosys ``abc -D 2500`` with the slow-corner libraries, OpenROAD, inputs at
the clock edge, ideal clock, no buffering or wires): ``win_req_o`` 89 ps after the clock, the
request flop's input 297 ps after ``ev_i`` (seven gates). The whole core has not been timed with it
(no ``make sta`` on this revision). Cost: one cycle more per AMO, from the drain's end to its read
pass; LR, SC, crossing and device accesses take no window and are unchanged.

Acquire and release
~~~~~~~~~~~~~~~~~~~

Every LR, SC and AMO is ordered as if both its aq and rl bits were set (the memory model
permits the stronger order; the decoded bits are not used):

* Release: the operation is performed at the ROB head, so every older load has completed, and
  the sequencer sends its first pass only when ``sq_drained`` (every older, committed store
  written to the cache, ``drain_done`` in DC3) holds. Assertion ``a_release_drained`` of
  ``elm_lsu_hu``.
* Acquire: no younger memory micro-op is performed before the operation. The memory issue
  queue selects nothing younger while the operation is unissued (it is a barrier) and while it
  is in RF; from AG on, ``agu_ready_o`` is low on every pipe while an LR, SC or AMO from the
  issue unit is in AG, DC1 or DC2 (``head_op_ag12``) and then, without a gap, while the head
  sequencer is busy (its DC2 pass starts ``HuDrain`` the next cycle), until it returns to
  ``HuIdle`` after the last pass. No younger load can be in the LQ either (none issued), so
  no replay of one starts. Stream prefetches are not memory operations of the program (they
  only fill lines) and may run. Assertion ``a_head_op_order`` of ``elm_lsu``: no load in DC2
  while an LR, SC or AMO is in AG, DC1, DC2 or the sequencer. Cost: the three issue cycles
  (RF to DC2) before the sequencer takes the operation, per LR, SC or AMO (the AMO's window
  cycle, above, is apart from these).

The ordering search of each write pass (the SQ entries of sequencer stores do not forward)
still marks an overlapping younger load for refetch (none completes ahead now); the mark takes
the write's completion slot, and the completion follows in a ``PipeHdCpl`` pass.

Test: ``amo_acquire_order`` (aq AMOs and aq LRs each followed by four independent cache-hit
loads) with the testbench's ``+amo_order`` check (``elm_tb_perf``): it counts loads that return
data in DC2 between an LR/AMO's arrival in AG and its performing read (the sequencer's read
pass hitting in DC2), and requires none, at least one LR/AMO performed and at least one load
within 16 cycles after one (the pattern happened). Before this rule the younger loads
selected in the RF to DC2 cycles of the operation were performed first: on the revision
before it, in the Management configuration, all 240 loads of the test (six per iteration)
counted as early.

SC and AMO entries get no address or data in the SQ (``ex_nop``): they are marked performed at
execution and leave the SQ when they retire. Device and crossing stores are marked performed
when the sequencer takes them (``hd_take_i``) and leave when they retire. An exception of the
operation (misaligned LR/SC/AMO, device address, poisoned line, uncorrectable ECC error, device
store error) completes it with the exception and the flush drops its uncommitted entry.

Device accesses
---------------

An access outside ``[Cfg.mem_base, Cfg.mem_base + Cfg.mem_size)`` is a device access (strongly
ordered, non-cacheable). A device load's first pass cancels its wakeup and parks the entry in
``LqWaitHead``. When ``commit_i.head_valid`` and its ROB index is the head index (the LQ head
entry's registered ROB-head flag, "ROB-head flags"), no committed store is left in the SQ, the
head sequencer is idle and the device port is idle, the LSU sends one single-beat read
(``dev_req_o``) and waits. The response data (or error) is kept in one register; the load then
replays through the last pipe, which returns the register's data aligned and extended instead of
cache data and completes with ``dev_ld = 1``. SLVERR or DECERR completes it with
``ExcLoadAccessFault`` and ``tval`` = the address.

A device store is performed non-posted before it retires: its first pass writes the SQ entry
(address, byte enables, data) and completes nothing; the head sequencer takes it when it is the
oldest uncommitted store, at the ROB head, with every older store written. It sends one
single-beat write (strobes from the byte enables) and waits for the B response; the completion
then carries ``dev_ld = 1`` (the side effect happened: commit takes no interrupt before it) and,
for SLVERR or DECERR, ``ExcStoreAccessFault`` with ``tval`` = the address. Only one device
access is outstanding at any time.

A flush while a device load is outstanding drops the load; the response is discarded. The
device was read: commit must not take an interrupt on a device load whose request has been
sent (a request for the commit unit).

ROB-head flags
--------------

No decision of the LSU compares a ROB index with ``commit_i.head_idx`` in the cycle it is used.
Each LQ and SQ entry has a registered flag: its ROB index equals the ROB head index. The flags
are ``elm_iq_head_flag`` instances (one per queue, the issue queues' at-head flags) with the
permission input tied high, so a flag is the index compare alone; a decision that needs the
head permission ANDs ``commit_i.head_valid`` (a flop of commit) after the flag's select. Next
state, per entry: commit's next-cycle head index ``commit_i.head_idx_next`` against the index
the entry holds in the next cycle (the dispatched micro-op's ``rob_idx`` for an entry a slot
allocates, else the stored one). A flush needs no term: the head index of the next cycle is
what commit drives (``elm_commit``'s ``a_head_next``), and a flushed entry is no longer valid.
Commit's next-cycle permission ``head_valid_next`` is not used. A unit bench of ``elm_lsu``
must drive ``commit_i.head_idx_next`` as the next cycle's ``head_idx``, as commit does; the
flags' assertions fire otherwise.

=================================  ============================================================
Decision                           Registered form
=================================  ============================================================
Device load or crossing load at    ``head_valid`` and the LQ head entry's flag (32:1 mux by the
the ROB head (``dev_ld_valid_o``   head pointer in Application), with the entry's valid and
of ``elm_lsu_lq``), and the        ``LqWaitHead`` state
parked load's "at the ROB head"
Head sequencer's take of a         ``head_valid`` and the flag of the SQ entry at the commit
device or crossing store           pointer (``hd_rob_head_o``, 24:1 mux)
(``sq_take``)
``nonspec`` of an issued           the flag of the micro-op's own entry: LQ (``uop.lq_idx``)
micro-op's micro-TLB lookup (AG)   for loads and LR, SQ (``uop.sq_idx``) for stores, SC and
                                   AMOs
``nonspec`` of a translated        the LQ flag of the replay's entry
replay (AG)
=================================  ============================================================

Assertions (each flag against the compare it replaces, in every cycle the decision reads it):
``a_head_rob_flag`` (``elm_lsu_lq``, the valid LQ head entry), ``a_hd_rob_flag``
(``elm_lsu_sq``, the valid entry at the commit pointer), ``a_nonspec_flag`` (``elm_lsu_ag``,
every lookup of an issued micro-op) and ``a_xl_nonspec_flag`` (``elm_lsu``, every translated
replay); ``elm_iq_head_flag``'s own ``a_head_flag`` checks every valid entry of both queues.

The address fields of the last pipe's DC2 completion (``tval``, ``mem_addr`` of a replay) read
the LQ's virtual page (``elm_mmu_lq_va``) on a port that, with that pipe's DC2 empty, also
serves the head sequencer's read of the crossing load at the LQ head. That port's entry and
page offset are registers (``va_last_idx_q``, ``va_last_off_q``), loaded with the DC1 payload's
entry and offset when it enters DC2 and otherwise with the LQ head's while the head sequencer
takes or holds an operation; the completion's address fields then start at a flop, not at the
LQ head pointer and the head entry's address select. The head sequencer reads the VA only in
its drain with empty pipes, when its load has been at the LQ head since the take (it is the ROB
head and not done, so nothing retires). Assertions ``a_va_last_dc2`` and ``a_va_last_head``
(``elm_lsu``).

Still compared with this cycle's head index: the ages of two ROB indices relative to the head
(the DC1 check of a load and an older store in DC1 of two pipes, ``rob_age`` in ``elm_lsu_dc1``,
into ``s2_overlap_q``; the FENCE check, into ``fence_ok_s2_q`` and ``fq_ok_q``), which are not
at-head decisions and end in flops; and the head sequencer's capture of the head index as the
ROB entry of the crossing load it takes (a copy, no compare).

Stage budgets at 2.5 ns, slow corner (planning figures; measured ones below): the flag's next
state is the port's next head index (at the port by 1.9 ns, "Fan-out of the ROB head" in
``doc/architecture.rst``), a 7-bit equality and the allocation select (about 0.3 ns), into 32
(LQ) and 24 (SQ) flops. In the cycle of use: the device-load check is the head pointer's 32:1
mux of flag flops (about 0.4 ns) and three AND terms into the device request, the LQ state and
the head sequencer's take (flops); the store take a 24:1 mux of flags into the sequencer's
state and operand registers; ``nonspec`` a 32:1 or 24:1 mux by the issue unit's registered
index into the micro-TLB's lookup register.

Measured out of context, Application configuration (the synthesis command of
``doc/architecture.rst``, "Cell budget", with ``ELM_CFG_ID=0 ELM_UNIT=elm_lsu``; OpenROAD at the
slow corner with ``syn/elm_unit.sdc``, ideal clock, no wires, reset excluded; commands and the
whole table in ``doc/testplan.rst``, "Registered ROB-head flags of the LSU"), revision fea3651
before and this revision after: 205,654 and 204,370 cells, 15,397 and 15,470 flops (the 56
flags and the 17 bits of the VA port registers). The LQ head register reached the completion
(``mem_cpl_o``, the last pipe's ``tval`` and ``mem_addr``) in 1,456 ps through 17 buffers of
its fan-out and the head entry's VA select, 256 ps over the unit's 1,200 ps output budget;
after, no path runs from it to ``mem_cpl_o``, and the VA port registers reach it in 652 ps.
``commit_i.head_idx`` reached ``dev_req_o`` through the device-load compare, 358 ps over the
250 ps pass-through budget; after, it reaches no output, and its only register endpoints are
the FENCE age checks (``fq_ok_q``, +358 ps). The flags' next state from
``commit_i.head_idx_next`` has +709 ps. Still over budget after, in logic this change does not
touch: the head permission to ``dev_req_o`` (-150 ps; -155 ps before), the LQ head register to
``dev_req_o``'s address and size (the head entry's select, -223 ps; -201 ps before), the SQ head
register to the deferred store completion's value (-238 ps; -183 ps before).

Misaligned accesses
-------------------

No access ever uses an untranslated address. A load or store whose address is not a multiple
of its size is translated in AG like any other: the micro-TLB checks the page and the
permissions, and the PMP check is given the bytes in the first doubleword (one 4-byte granule,
size 2, or both, size 3). It is then performed: within a doubleword by the normal pipe (byte
enables and shift by PA[2:0], forwarding as for any load); across a doubleword (and so across
a line or a page) by the head sequencer, which first translates and checks the second part
(the next doubleword's virtual address, PMP for its bytes) and only then reads or writes the
two parts. A crossing load's first pass parks it in ``LqWaitHead`` (no forwarding is tried:
the sequencer starts once every older store is written); a crossing store completes from the
sequencer.

The first faulting part's exception is taken: a fault of the first part completes the first
pass; a fault of the second part completes the translation pass. ``tval`` is the virtual
address of the access, except for a fault of the second part of an access that crosses a page,
where it is the virtual address of the first byte of the second page: the privileged
specification allows either, and the reference simulator (Spike with misaligned accesses in
hardware, Zicclsm) splits at the page boundary and reports that address. A crossing store
that faults writes nothing (the ISA allows a partial write; the reference writes the first
page).

A misaligned access whose first or second part is in device space raises
``ExcLoadMisaligned``/``ExcStoreMisaligned`` (before the access fault). LR, SC and AMOs need
natural alignment: a misaligned LR raises ``ExcLoadMisaligned``, a misaligned SC or AMO
``ExcStoreMisaligned``, without a translation (the misaligned exception is ordered before the
page fault); LR/SC/AMOs on a device address raise the load or store access fault.

FENCE
-----

``FuFence`` comes through a pipe. The memory issue queue selects it only as its oldest entry,
selects nothing younger in the fence's own select cycle or in the next (the fence in RF), and
lets nothing younger pass it while it waits (``doc/units/issue.rst``). From AG on, while the
fence travels through AG/DC1/DC2 or waits, ``agu_ready_o`` is low on every pipe. A fence is
satisfied when every older load has produced data (the LQ's oldest load not in ``LqDone``, an
age-ordered priority encoder over LQ flops, is younger than the fence by ROB age; a load in
DC2 does not count as done, since it may still miss) and no store older than it is left in the
SQ (the SQ head position equals the fence's recorded SQ position; when the SQ is full and the
indices are equal, a committed head entry is older, since it has retired and its ROB index is
stale, and otherwise the head entry's ROB age decides).

The check is never made in the cycle that uses it. The fence in DC1 is checked in DC1 and the
answer registered (``fence_ok_s2_q``); in DC2 the fence completes on its pipe's completion port
when that register is set and the fence queue is empty. Otherwise it enters the fence queue and
completes on the first free completion slot once the condition holds. The check of the fence
queue's head is registered too: computed in cycle t from queue flops and used in t + 1 (to
complete the fence and to pause replays for its completion slot); it is dropped when the head
moves, is killed or is flushed. A fence that enters the empty queue from DC2 is checked in
that DC2 cycle into the same register, so it can complete in the next cycle. A fence therefore
completes at most one cycle later than a check in its DC2 cycle would allow: when its DC1
check failed and the condition held in DC2 (for example a load hit in DC2 one cycle ahead of
the fence). Neither the LQ's encoder nor the SQ compares are on the path of a completion or
of the AG choice.

Why an answer one cycle old is safe (it may delay a fence, never complete it early): for one
fence the condition only turns from false to true.

* Every load older than the fence already has its LQ entry when the fence is checked. Dispatch
  is in program order and the LQ entry is valid in the cycle after dispatch, while a fence
  reaches DC1 at least four cycles after its own dispatch (issue queue write, select, RF, AG).
  ``a_fence_loads_allocated`` checks that every LQ entry from the LQ head up to a DC1 fence's
  LQ index (the entry of its first younger load) is live.
* A load leaves ``LqDone`` only with its entry (retired, killed, flushed); no state change
  takes it back to a wait or replay state (``a_done_kept`` in ``elm_lsu_lq``). So an older load
  found done stays done or has retired, and a load allocated later is younger than the fence.
* An older store only leaves the SQ, and a store allocated later is younger (the SQ position
  compare still holds against the same head).
* ROB ages are taken against commit's head of the checking cycle; the order of two entries in
  the ROB does not change as the head moves, and the older load named by the encoder cannot
  retire before it is done.

A killed or flushed fence is dropped in DC2 (its completion needs the stage live) or from the
queue. ``a_fence_dc1_holds`` checks that the registered DC1 answer still holds when a fence
completes in DC2 (a recomputation with the state of that cycle) and ``a_fence_ok_holds`` the
same for the queue's head. So no younger memory operation is selected in the fence's select
cycle or after it before the older loads have their data and the older stores are written. The
fence queue holds ``4 * num_agus`` entries.

Planned depth (slow corner, 2.5 ns): the DC1 check reads only flops (LQ head, valid, state and
ROB index registers; the SQ head, full and drained state; the fence's stage register; commit's
head index) through the oldest-pending encoder (rotation from the LQ head, lowest set bit,
32:1 AND-OR select of a 7-bit ROB index: 1.37 ns in the Application netlist of the revision
before this one, from the LQ head register to ``lq_pend_rob``), two 7-bit ROB-age subtractions
and a compare (each well below the 1.1 ns of a 32-bit add; 0.58 ns measured with the SQ terms,
``lq_pend_rob`` to the fence check) into ``fence_ok_s2_q``: about 2.0 ns, the depth of the
fence queue's head check, which computes the same function. The queue's entry check adds the
DC2 push condition (live stage, queue empty: about 0.1 ns) to that. The DC2 completion of a
fence starts at ``fence_ok_s2_q``: its completion select (about 0.2 ns) and the completion
ports into the ROB (about 1.5 ns of the measured path) make about 1.8 ns.

The predecessor and successor sets are not decoded: every FENCE orders all four pairs, which
is a superset of each set the ISA defines, and FENCE.TSO (``fm`` = 1000, RW,RW), whose
orderings are a subset of FENCE RW,RW, is performed the same way, as the ISA permits.

Load-load ordering on line invalidations
----------------------------------------

``snoop_inv_i`` (``dc_snoop_inv_t``) names a line that another agent invalidated this cycle
(elm_dcache drives it from its snoop path). The LQ classifies its entries by the line: those
that read it (done; in DC1 this cycle with a lookup of the line, whose tag compare sees the line
still valid and whose DC2 returns the old data; in DC2 this cycle with ``DcHit``; a crossing
load counts as reading any line) and those that may read it later (not done, with an unknown
address or the same line). A load in DC1 is in both classes; a load in DC2 without ``DcHit``
got no data from the line and may read it later. Every waiting load that is older than a load
that read the line is marked for refetch: a suffix OR over the entries in age order (vectors
rotated by the head). The D-cache's answer to a DC2 load comes late in its cycle (after the
SECDED decoder and the event grants), so the search leaves the DC2 loads out and applies their
two cases after it, from flop masks of the entries older than each DC2 load: the ``DcHit``
bits pass one AND-OR level into the mark registers. The DC1 loads' line compare takes the DC1
physical address (about 0.5 ns after the edge), earlier than the invalidation valid from the
snoop's ordering point that the search already waits for. The mark makes the older load's
completion flush and refetch from that load, so the younger load, which may hold the old
data, executes again after the older one. Marking the older load instead of the younger one
needs no completion slot and cannot race the younger load's retirement, which cannot happen
before the older load completes. ``ev_snoop_o`` pulses in each cycle that marked a load (for
the test report). Device loads are not searched and never marked: a mark that a load took
before its first pass found it to be a device access (its address unknown, it counted as one
that may read any line) is cleared then, since a device load is performed once, at the ROB
head, when every older load has its data. A load parked on a micro-TLB miss, or woken from it
and not yet translated again, counts as one with an unknown address (it may read any line once
translated).

The line of a walker A/D compare-and-set is searched in the same way. A hardware A/D update is
a write by this hart, and a load later in program order than the access whose walk makes it
must return the updated PTE. With loads parked on a micro-TLB miss, the access whose walk sets
A is an older load that has not produced data, and younger loads (a kernel reading the PTE it
has just caused to be updated, for example) may already have read the PTE's line. The walker
port's lock (``ad_lock_valid_i``, ``ad_lock_line_i`` from ``elm_dcache_ptw``'s
``lock_valid_o`` and ``lock_line_o``: high from the lock until the write has left DC3, the
line of the locked doubleword) replaces the invalidated line in the classification in every
cycle of the lock. Every waiting load older than a load that read the line is marked, so the
parked load's completion refetches and the younger load reads the PTE again after the write.
While the lock is held, LSU lookups of the locked doubleword are refused (``doc/units/dcache.rst``,
"Line holds"), so a load that reads it after the lock sees the new value, and a load that read
it before the lock is done (or in DC2) in some cycle of the lock. The search is a superset: a
compare that fails writes nothing, and a read of another doubleword of the line marks too (a
refetch, never a wrong value). Snoops wait while the lock is held, so a lock cycle never has a
snoop invalidation (``a_lock_no_snoop``). An A/D update for a store at the ROB head (D, or A
for a store) has no older load to mark: see ``doc/known_issues.rst``. The lock and the
invalidation share one comparator per entry (a 2:1 mux of the line before it, selected by the
lock flag, a flop output).

Uncorrectable data errors
-------------------------

A load whose data comes from a word with an uncorrectable (double-bit) error
(``dc_rsp_i.ecc_err`` with ``DcHit``) completes with ``ExcHardwareError`` and the load's
virtual address as ``tval``; commit takes it precisely on that load (not at whichever
instruction is at the ROB head). The wakeup is cancelled (no data). A load whose bytes are all
forwarded from the SQ does not consume the word and completes normally. elm_dcache answers a
double-bit error in a clean line with ``DcConflict`` after invalidating the line, so the load
replays and misses; ``ecc_err`` is set only for dirty data. The head sequencer's reads (LR,
AMO, crossing load) do the same.

FENCE.I
-------

When FENCE.I is ready to retire at the ROB head, commit raises ``clean_req_i``. The LSU stops
issue, replays and prefetches; once every committed store is written and the pipes are empty it
raises ``dc_clean_req_o``, and elm_dcache writes back every dirty line (the lines stay valid and
become clean). ``sq_drained_o`` stays low until ``dc_clean_done_i``, so commit invalidates the
I-cache only after memory holds every stored instruction.

Store drain
-----------

The oldest committed store whose drain has not started (drain pointer, ahead of the SQ head) is
written by a drain lookup: tag lookup and read of the word in AG/DC1, SECDED correction and byte
merge in DC2, write in DC3 (elm_dcache). The entry is freed at the end of DC3, so a load either
finds the store in the SQ (search in DC1 before the free) or reads the written word.

A drain takes a D-cache lookup port, not an issue slot. In each cycle it starts on the first of:

1. the empty slot of the last pipe, when the AG stage's internal select picks it (a head
   sequencer pass, a prefetch and the replay/drain alternation come first, as before);
2. a free lookup port: the port of a pipe whose AG operation does not use the cache, that is a
   store from the issue unit (a store writes the SQ in AG and looks nothing up), or, on a pipe
   other than the last, an empty issue slot while no load waits to replay; the last pipe is
   tried first (on a bank shared with a lower pipe the lower pipe wins, so a drain on the last
   pipe never blocks a load of pipe 0). The condition is taken from ``mem_issue_i``
   (registered in the issue unit) and the LQ's registered replay candidates, so it adds no
   path behind the address add or the micro-TLB. The drain travels in DC1/DC2 registers of
   its own beside the pipe's operation (``sd1_*``/``sd2_*`` in ``elm_lsu.sv``); elm_dcache
   sees an ordinary drain lookup on that port and answers it in DC2 on ``dc_rsp_o`` of that
   pipe, which the store in that DC2 stage does not use;
3. an issue slot, only after the drain has waited ``DrainWait`` (4) cycles without a port:
   ``agu_ready_o`` of the last pipe goes low (the old rule, which lowered it whenever a drain
   waited), and the slot two cycles later is case 1.

At most one drain starts per cycle (case 1 goes first), so drains reach DC2 one per cycle and
in SQ order, whatever pipe they use. A drain that misses allocates an MSHR (write-allocate) and
waits until the MSHR is free (a line is written only once valid); every younger drain already
in flight (pipe stages or the free-port registers) is squashed (``dc_kill_o`` in DC2 on its
pipe) and the drain pointer returns to the oldest failed entry, so stores are written strictly
in order. Drains of consecutive stores to one word are pipelined by a bypass in elm_dcache,
which compares set, way and bank on every pipe. Every rule of elm_dcache for a write (a line
being refilled, the victim of the last allocation, an open snoop's line, the data-port
priority) applies unchanged, because the drain is a lookup like before; only the port differs.

Why: in ``bench_daxpy`` every element takes two loads, one store and one drain; with the drain
in an issue slot that is four slots of two pipes, at least 2.0 cycles per element, the
target itself. Riding the store's own unused lookup port, the bound is three slots, 1.5 cycles
per element. Figures: ``doc/known_issues.rst`` and the README (``make test``,
``bench_daxpy``).

Completion ports
----------------

``mem_cpl_o[p]`` carries, in DC2, the completion of the operation in the pipe (load with data,
store, fence, exception, ordering mark). A slot left empty (bubble, cancelled load) carries one
deferred completion: a store whose completion was deferred by an ordering mark (oldest first,
an age mask from the SQ head and a priority encoder)
or the oldest waiting fence whose stores are written. While a deferred completion waits, no
replay is started (drains and prefetches complete nothing) and ``agu_ready_o`` of the last
pipe is low, so an empty completion slot comes within four cycles.

What the unit tests must show
-----------------------------

* load-to-use of three cycles on a hit; two loads per cycle to different banks; a bank
  conflict replays one load with a cancel and a later wakeup;
* forwarding: full overlap, partial overlap from two stores plus cache bytes, a committed
  store still in the SQ, no forwarding from a younger store;
* ordering violation: a store resolving after an overlapping younger load marks that load
  with ``refetch`` no later than its own completion; non-overlapping loads are not marked;
* miss, merge of a second load into the same MSHR, early restart on the critical chunk;
* device load only at the head, data and SLVERR/DECERR access fault; device store performed at
  the head with a precise store access fault on an error response;
* misaligned loads and stores within and across doublewords, lines and pages; misaligned
  LR/SC/AMO exceptions with ``tval``; every AMO of both widths, LR/SC success and failure,
  reservation cleared by SC;
* FENCE.I: no ``sq_drained_o`` before every dirty line is written back;
* mispredict restore of both tails (including a full LQ), flush with committed stores left
  draining; FENCE completion only after the older stores are written;
* free counts equal occupancy; no entry is lost or completed twice (scoreboard against a
  reference model of memory, not against the design).

What is built
-------------

Built: both pipes, LQ and SQ with phase-bit positions, forwarding with partial overlap,
ordering-violation marks, replay states (replays on every empty slot), stream prefetch, device
loads, device stores performed at the head with precise faults, the head sequencer (LR/SC,
AMOs, loads and stores crossing a doubleword), misaligned and access-fault exceptions, FENCE,
FENCE.I write-back, ordered store drain with write-allocate.

Built with the MMU: the data micro-TLB lookup (match in AG, translation and checks in DC1) for
every load and store (misaligned ones included) and for aligned LR, SC and AMOs, and the head sequencer's translation of the second
part of a crossing access (``doc/units/mmu.rst``); loads parked on a micro-TLB miss with
their translated replay. Built: store-set prediction, load-load
ordering marks on line invalidations (the D-cache's ``snoop_inv`` output is not connected
yet), FENCE satisfied by older loads and stores, the precise hardware-error exception on
uncorrectable data. Not built: see ``doc/known_issues.rst`` (the
store-address / store-data split, the refill delivery without replay). Built: store drains
on a free D-cache lookup port (a store's slot or an empty one), with an issue slot only after
four cycles of waiting. The top-level tests of ``dv/tests/top.list`` run the unit in the core (``make test``); the streaming target is measured there by
``bench_stream``.

Event outputs
-------------

``ev_viol_o`` (a store's ordering mark this cycle) and ``ev_snoop_o`` (line-invalidation marks
this cycle) are one-cycle pulses for the test report's counters; they change nothing in the
core.

Timing and the AG/DC1 retiming plan
-----------------------------------

Before this split the AG stage held, in one cycle, the 64-bit address add (about 1.5 ns), the
32-entry micro-TLB match and select (about 0.9 ns), PMP (about 0.85 ns), the LSU's
classification and the D-cache port arbitration into the tag-array read: 4.17 ns in
Application and 3.06 ns in Management after ``make synth`` and ``make sta``. The pipeline is now
split as in the stage table of "Address pipes" above (VIPT: each way equals the 4 KiB page, so
the set and bank bits are page-offset bits and need no translation):

* AG: address add; set VA[11:6] and bank VA[5:3] to the arrays; the port arbitration of
  elm_dcache and of the walker port (``elm_dcache_ptw``, whose lock refusal now compares the
  page offset only) sees the request valid, the op and the index bits, never the upper bits of
  the add or the micro-TLB; micro-TLB CAM match of VA[38:12], registered as a one-hot vector and
  a hit bit (``elm_utlb`` with ``CombLookup = 0``).
* DC1: AND-OR select of the physical page by the registered match, permissions, PMP,
  main-memory range check (``elm_lsu_dc1``); the tag compare takes the page (``dc_ppn_o``);
  SQ address write, LQ address write, SQ forwarding search and LQ ordering search with the
  physical address; the searches are enabled from the registered payload only, so the PMP
  result is not on their path. Registered: translated payload, forwarding select, violation.
* DC2: unchanged in function. The wakeup cancel comes from the registered DC1 outcome and the
  D-cache response. A first-pass load that DC1 found faulting, missing the micro-TLB or in
  device space had its D-cache lookup started in AG: ``dc_kill_o`` in DC2 (registered inputs)
  stops its allocation and reservation, also when a flush or a mispredict drops the operation
  in DC1.

Consequences for the queues: a store's SQ entry (and the LFST clear of its store set) is
written at the end of DC1 instead of AG, and a load's LQ address likewise; a load and an older
overlapping store in DC1 of two pipes in the same cycle therefore see each other in neither
search, and the load replays ("Ordering violation"). Load-to-use stays at
three cycles (``bench_load_use``).

Measured after synthesis of the whole core (``make synth SYN_CFG_ID=1``, ``make sta``,
Management, ``doc/architecture.rst``, "Measured timing"): LSU +272 ps; the D-cache (-571 ps),
walker port (-2 ps) and issue (-185 ps) misses left run from the DC2 valid register through the
LQ's replay choice into the next AG request (the revision before the registered replay
candidates of "Replay candidates"). The path from that register: the DC2 valid marked the
load in DC2 as having produced data (``in_dc2``), which fed the LQ's oldest-pending-load
encoder, the head fence's check and so the AG stage's replay permission, the AG choice and
the request. It is cut by counting only ``LqDone`` as done and registering the head fence's
check (FENCE); the candidate registers also take the replay select's priority encoders out of
the AG cycle. The AG choice, the D-cache request, the walker port's arbitration and the load
wakeup now start at flops and at the issue unit's registered micro-op. Earlier, out of
context:
``elm_lsu`` with the data micro-TLB (``elm_utlb``, ``CombLookup = 0``), Management
configuration, read with ``read_slang`` and mapped by Yosys with ``abc -D 2500`` and the
reference flow's ``abc_speed`` script (54,000 cells), timed by OpenROAD at the slow corner (ideal
clock, no wires, inputs at the clock edge, outputs unconstrained): worst setup path 1.63 ns
into a register, slack +0.83 ns, no failing endpoint. The D-cache side of DC1 (the page into
the tag compare and code select, about 0.5 + 1.0 ns after the edge by logic level) and the
Application configuration were not synthesized. The revision measured precedes the micro-TLB's
refill match (one 27-bit compare in AG beside the CAM).

The fence check of a DC2 completion. The Application netlist of ``make synth SYN_CFG_ID=0``
(``make sta``, slow corner, ideal clocks, no wires) of the revision before the registered DC1
fence check missed 2.5 ns by 1,215 ps in the commit unit on one cycle from the LQ head register
through the oldest-pending encoder (about 1.4 ns), the DC2 fence check, the DC2 completion and
the completion ports into the ROB's completion write. The check is now made in DC1 and
registered (FENCE), so that path starts at ``fence_ok_s2_q``; planned at about 1.8 ns (FENCE,
"Planned depth"). The encoder has no other user in the completion cycle: device loads, LR, SC
and AMOs are performed at the ROB head, where no older load is left, and read no LQ age search
(their head checks read registered ROB-head flags, "ROB-head flags"). Out-of-context figures
of ``elm_lsu`` are in ``doc/testplan.rst`` ("Registered fence check of the DC2 completion").
``make sta SYN_CFG_ID=0`` on the Application netlist of revision fea3651 (``make synth
SYN_CFG_ID=0``; the registered fence check, before the ROB-head flags): commit -673.5 ps, from
the D-cache's DC2 register through its SECDED decode and the LSU's DC2 completion valid (one
AO22 cell of 694 ps driving the ROB's completion write, unbuffered before placement) into the
ROB's FP flags, with no LQ head on the path; LSU -212.4 ps, from the same D-cache register
through a head-sequencer write's ordering mark (its ``DcHit`` and ``sc_fail``) into the
store-set table's training; D-cache +238.5 ps. The ROB-head flags have not been synthesized
with the whole core.
