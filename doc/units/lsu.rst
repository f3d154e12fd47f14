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
``rtl/lsu/elm_lsu.sv``        top: address pipes AG/DC1/DC2, internal operations, stream
                              prefetch, completion ports, fences, device sequencing
``rtl/lsu/elm_lsu_lq.sv``     load queue: entries, replay states, replay select, device
                              load candidate, ordering-violation search
``rtl/lsu/elm_lsu_sq.sv``     store queue: entries, commit pointer, forwarding search and
                              data merge, drain pointer, deferred store completions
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
======================  =====================  =====================

An LQ entry holds the physical address (56 bits), size, sign, FP and destination flags, the
destination register, ROB index, SQ position, branch mask, state and the MSHR it waits for
(about 100 bits). An SQ entry holds the physical address, byte enables, data (64 bits), size,
ROB index, LQ position, branch mask and the committed, device and completion-pending flags
(about 160 bits).

Every queue is below the 4,096-bit limit per array and is built from flops: the searches
(forwarding, ordering) need every entry in parallel.

Queue positions carry a phase bit above the index (``{phase, idx}``): the phase flips each time
the index wraps from ``entries - 1`` to 0 (sizes need not be powers of two). Position ``a`` is
older than ``b`` when the phases are equal and ``a.idx < b.idx``, or the phases differ and
``a.idx > b.idx``; this holds for any two positions less than ``entries`` apart, which every
pair compared here is. At dispatch the phase of ``uop.lq_idx``/``uop.sq_idx`` is the tail's
phase, flipped when the index is below the tail index (it wrapped within the group).

Allocation and release
----------------------

* Dispatch: a slot with ``FuLoad`` allocates LQ entry ``uop.lq_idx``; ``FuStore`` allocates SQ
  entry ``uop.sq_idx``; ``FuAmo`` allocates both. The tails advance by the number allocated.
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
priority, a stream-prefetch lookup, then a store drain or a load replay (alternating when both
wait); the empty slot of any other pipe carries a further load replay. When an internal
operation is waiting, ``agu_ready_o`` of the last pipe is low; the issue unit then selects
nothing for that pipe, so its AG slot two cycles later is free. The candidates come from
registered queue state in the AG cycle: the ``num_agus`` oldest LQ entries in ``LqReady``
(a rotating priority select from the LQ head) and the SQ drain pointer; the AG cycle muxes their
stored physical address, so a replay needs no address add.

=====  ===============================================================================
Stage  Work (2.5 ns budget)
=====  ===============================================================================
AG     VA = rs1 + sign-extended immediate (64-bit add, about 1.4 ns; the 9 index bits
       [11:3] come first); bare-mode translation PA = VA (hook: the 32-entry data
       micro-TLB lookup goes here and a miss will become a replay state); range checks:
       VA[63:56] nonzero is an access fault, outside ``[mem_base, mem_base + mem_size)``
       is device space; alignment check; SQ entry write for stores (address, byte enables,
       data aligned to the doubleword); LQ address write for loads; ``ld_wakeup_o`` for
       loads with a destination; D-cache request (``dc_req_o``: index, bank, op) for
       cacheable loads, replays and drains.
DC1    D-cache SRAM read and tag compare (in elm_dcache). In the LSU: forwarding search
       (SQ address compare with the doubleword address and per-byte youngest-older
       select), ordering-violation search for stores (LQ compare). Both results are
       registered.
DC2    D-cache way select, SECDED correction (in elm_dcache, ``dc_rsp_i``). In the LSU:
       per-byte merge of forwarded bytes over cache data, alignment (shift by PA[2:0]),
       sign or zero extension, NaN-boxing of FLW, ``ld_res_o``, ``ld_cancel_o``,
       ``mem_cpl_o``, LQ/SQ state update.
=====  ===============================================================================

Load-to-use is three cycles: AG in t, data on ``ld_res_o`` in t + 2, dependent in EX in t + 3.
DC2 path: DC1/DC2 register (72-bit code) -> SECDED correction (about 0.7 ns) -> byte merge
(one AND-OR level, forwarded bytes prepared in parallel) -> 8:1 byte shift -> extension:
about 1.6 ns.

Store-to-load forwarding
------------------------

A load compares its doubleword address (PA[55:3]) with every SQ entry whose address is known
and that is older than the load (position before the load's recorded SQ position, including
committed entries still draining). Per byte of the doubleword the youngest older store that
writes the byte supplies it (a rotating priority select starting below the load's SQ position);
bytes no store writes come from the cache. A load can therefore merge bytes from several
stores and the cache in one pass (partial overlap); no forwarding case replays. A load all of
whose bytes are forwarded completes even if the cache misses. Store data always arrives with
the address (``issue_t`` carries both), so a forwarding store never lacks its data.

Older stores whose address is still unknown are assumed not to alias; the ordering check
below repairs a wrong guess. (Store-set prediction is not built; it will delay loads
predicted to depend on an unresolved store.)

Ordering violation
------------------

A store in DC1 compares its doubleword address and byte enables with every LQ entry younger
than the store (position at or after the store's recorded LQ position) whose address is known
and that has produced data: completed loads, and loads in DC2 in this cycle (their search ran
before the store's address was visible). Loads in AG or DC1 in this cycle see the store in
their own search. In DC2 the store picks the oldest match and sends, on its own pipe's
``mem_cpl_o``, a completion of that load with ``refetch = 1``; the load's LQ entry is marked,
so any later completion of it also carries ``refetch``. The store's own completion is deferred
(``completion pending`` in the SQ) and sent on a later free completion slot, so the mark is
always earlier than the store's completion. The check is conservative (a load that got its
bytes from a younger store than the resolving one is refetched too). With the memory queue
issuing strictly in age order a store always resolves before younger loads execute; the check
is there for store-set prediction and out-of-order memory issue.

Load replay states
------------------

==================  =================================================================
LQ state            Leaves when
==================  =================================================================
``LqIssue``         dispatched, waits for its first pass from the issue unit
``LqWaitMshr``      miss merged into MSHR m: ready when m is free or the 16-byte chunk
                    of the load has been written (critical word first, early restart)
``LqWaitMshrFree``  no MSHR or write-back buffer entry: ready when the D-cache reports one
``LqReady``         port conflict, or woken: replays on the next free slot
``LqInPipe``        replay in flight
``LqWaitHead``      device load: waits for ROB head, empty committed SQ, idle device port
``LqDevWait``       device request sent: waits for the response
``LqDone``          data delivered (or exception completed)
==================  =================================================================

A load is never retried without a reason to succeed: it waits for the event that makes it
possible (MSHR progress, a free MSHR). A replay that follows a refill hits unless the line was
evicted again in between.

Stream prefetch
---------------

When cacheable loads step from one line to the next (line ``L + 1`` after ``L``), a stream is
active: the lines up to ``Cfg.mshr_entries - 1`` ahead of the newest demand line are looked up
by prefetch operations (one lookup per free last-pipe slot, before replays); a lookup that
misses allocates an MSHR like a load, and nothing is completed. A load at most that distance
behind the stream position is ignored (replays of older lines); a load to any other line ends
the stream. Configurations with fewer than four MSHRs do not prefetch. The prefetcher exists
for the streaming target (12 bytes per cycle against a 30-cycle memory): by Little's law about
eight lines must be in flight, while the LQ alone holds only four lines of 8-byte loads.

Device accesses
---------------

An access outside ``[Cfg.mem_base, Cfg.mem_base + Cfg.mem_size)`` is a device access (strongly
ordered, non-cacheable). A device load's first pass cancels its wakeup and parks the entry in
``LqWaitHead``. When ``commit_i.head_valid``, ``head_idx`` equals its ROB index, no committed
store is left in the SQ and the device port is idle, the LSU sends one single-beat read
(``dev_req_o``) and waits. The response data (or error) is kept in one register; the load then
replays through the last pipe, which returns the register's data aligned and extended instead
of cache data and completes with ``dev_ld = 1``. SLVERR or DECERR completes it with
``ExcLoadAccessFault`` and ``tval`` = the address.

Device stores complete normally (address and data in the SQ). After commit, when such a store
is at the SQ head, one single-beat write is sent (strobes from the byte enables); the entry is
freed when the B response arrives. A SLVERR or DECERR B response pulses ``bus_err_irq_o``
(elm_dcache). Only one device access is outstanding at any time.

A flush while a device load is outstanding drops the load; the response is discarded. The
device was read: commit must not take an interrupt on a device load whose request has been
sent (a request for the commit unit).

Misaligned accesses and unimplemented operations
------------------------------------------------

A load or store whose address is not a multiple of its size completes with
``ExcLoadMisaligned``/``ExcStoreMisaligned``, ``tval`` = the virtual address; splitting across
lines and pages is not built. LR, SC and AMOs (``FuAmo``) are not built: they complete with
``ExcIllegalInsn``. The plan: execute at the ROB head after the SQ is drained, as a locked
read-modify-write drain pass with an AMO ALU in an extra stage, and a reservation register
cleared by snoops and evictions of the reserved line.

FENCE
-----

``FuFence`` comes through a pipe. In DC2 it completes if no store older than it is left in the
SQ (the SQ head position equals the fence's recorded SQ position; when the SQ is full and the
indices are equal, the head entry's ROB age decides). Otherwise it waits in the fence queue,
and it completes on the first free completion slot once the condition holds. While a fence
waits or travels through AG/DC1/DC2, ``agu_ready_o`` is low on every pipe, so no younger memory
operation executes before the older stores are written. The fence queue holds
``4 * num_agus`` entries, enough for the fences selected before the first one becomes visible.

Store drain
-----------

The oldest committed store whose drain has not started is sent down the last pipe as a drain
operation (drain pointer, ahead of the SQ head): tag lookup and read of the word in AG/DC1,
SECDED correction and byte merge in DC2, write in DC3 (elm_dcache). The entry is freed at the
end of DC3, so a load either finds the store in the SQ (search in DC1 before the free) or reads
the written word. A drain that misses allocates an MSHR (write-allocate) and waits for it;
every younger drain already in the pipe is squashed (``dc_kill_o`` in DC2) and the drain
pointer returns to the oldest failed entry, so stores are written strictly in order. Drains of
consecutive stores to one word are pipelined by a bypass in elm_dcache.

Completion ports
----------------

``mem_cpl_o[p]`` carries, in DC2, the completion of the operation in the pipe (load with data,
store, fence, exception, ordering mark). A slot left empty (bubble, cancelled load) carries one
deferred completion: a store whose completion was deferred by an ordering mark (oldest first)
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
* device load only at the head, data and SLVERR/DECERR access fault; device store after
  commit with ``bus_err_irq_o`` on an error response;
* misaligned load and store exceptions with ``tval``; AMO illegal-instruction completion;
* mispredict restore of both tails (including a full LQ), flush with committed stores left
  draining; FENCE completion only after the older stores are written;
* free counts equal occupancy; no entry is lost or completed twice (scoreboard against a
  reference model of memory, not against the design).

What is built
-------------

Built: both pipes, LQ and SQ with phase-bit positions, forwarding with partial overlap,
ordering-violation marks, replay states (replays on every empty slot), stream prefetch, device
loads and stores, misaligned and access-fault exceptions, FENCE, ordered store drain with
write-allocate.

Not built yet: data micro-TLB and Sv39 translation (bare mode only, PA = VA), store-set
prediction, misaligned splitting, LR/SC and AMOs (illegal-instruction completion),
snoop-driven load replays, ECC recovery beyond correction and reporting. Only lint, slang,
Yosys elaboration and a directed smoke simulation outside the repository have been run; no
committed test exists yet, and the streaming target has not been measured by one (the smoke
simulation shows it is not met yet: each load that waits on a refill is replayed, and the
replays compete with new loads for the pipes).
