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
                              prefetch, completion ports, fences, device loads, FENCE.I
``rtl/lsu/elm_lsu_hu.sv``     head sequencer: LR/SC, AMOs (with the AMO ALU), device stores,
                              loads and stores crossing a doubleword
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
(alternating when both wait); the empty slot of any other pipe carries a further load replay. When an internal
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
                   every committed store to be written (``sq_drained``)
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
* AMO: a read (the old value goes to rd at once), ``HuCalc``, then a write (``DcOpStore``) of
  the new value. A miss on either pass allocates an MSHR and the pass is sent again. Nothing
  else uses the cache in between, so the read-modify-write is atomic for this hart; snoops
  (not built) will have to wait for the sequencer.
* Crossing load: reads of the doubleword at the address and of the next one; the second read
  merges both (shift of the 16-byte pair by PA[2:0]) and completes. The two doublewords may be
  in different lines; in bare mode (PA = VA) a page crossing is the same case.
* Crossing store: writes of the low part (byte enables ``be``) and of the next doubleword
  (``be_hi``); the data is kept rotated to the byte offset, so both parts take their bytes from
  the same word.
* Device store: see below.

The acquire and release bits need nothing more: the operation starts after every older store
is written and no younger memory operation executes until it completes. Loads younger than the
operation that completed before the sequencer stopped issue are found by the ordering search of
each write pass (the SQ entries of sequencer stores do not forward) and marked for refetch; the
mark takes the write's completion slot, and the completion follows in a ``PipeHdCpl`` pass.

SC and AMO entries get no address or data in the SQ (``ex_nop``): they are marked performed at
execution and leave the SQ when they retire. Device and crossing stores are marked performed
when the sequencer takes them (``hd_take_i``) and leave when they retire. An exception of the
operation (misaligned LR/SC/AMO, device address, poisoned line, uncorrectable ECC error, device
store error) completes it with the exception and the flush drops its uncommitted entry.

Device accesses
---------------

An access outside ``[Cfg.mem_base, Cfg.mem_base + Cfg.mem_size)`` is a device access (strongly
ordered, non-cacheable). A device load's first pass cancels its wakeup and parks the entry in
``LqWaitHead``. When ``commit_i.head_valid``, ``head_idx`` equals its ROB index, no committed
store is left in the SQ, the head sequencer is idle and the device port is idle, the LSU sends
one single-beat read (``dev_req_o``) and waits. The response data (or error) is kept in one
register; the load then replays through the last pipe, which returns the register's data
aligned and extended instead of cache data and completes with ``dev_ld = 1``. SLVERR or DECERR
completes it with ``ExcLoadAccessFault`` and ``tval`` = the address.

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

Misaligned accesses
-------------------

A cacheable load or store whose address is not a multiple of its size is performed: within a
doubleword by the normal pipe (byte enables and shift by PA[2:0]); across a doubleword (and so
across a line or a page) by the head sequencer, in two passes. A crossing load's first pass
parks it in ``LqWaitHead`` (no forwarding is tried); a crossing store completes from the
sequencer. A misaligned device access raises ``ExcLoadMisaligned``/``ExcStoreMisaligned``
(before the access fault). LR, SC and AMOs need natural alignment: a misaligned LR raises
``ExcLoadMisaligned``, a misaligned SC or AMO ``ExcStoreMisaligned``; LR/SC/AMOs on a device
address raise the load or store access fault. ``tval`` is the virtual address.

FENCE
-----

``FuFence`` comes through a pipe. In DC2 it completes if no store older than it is left in the
SQ (the SQ head position equals the fence's recorded SQ position; when the SQ is full and the
indices are equal, the head entry's ROB age decides). Otherwise it waits in the fence queue,
and it completes on the first free completion slot once the condition holds. While a fence
waits or travels through AG/DC1/DC2, ``agu_ready_o`` is low on every pipe, so no younger memory
operation executes before the older stores are written. The fence queue holds
``4 * num_agus`` entries, enough for the fences selected before the first one becomes visible.

FENCE.I
-------

When FENCE.I is ready to retire at the ROB head, commit raises ``clean_req_i``. The LSU stops
issue, replays and prefetches; once every committed store is written and the pipes are empty it
raises ``dc_clean_req_o``, and elm_dcache writes back every dirty line (the lines stay valid and
become clean). ``sq_drained_o`` stays low until ``dc_clean_done_i``, so commit invalidates the
I-cache only after memory holds every stored instruction.

Store drain
-----------

The oldest committed store whose drain has not started is sent down the last pipe as a drain
operation (drain pointer, ahead of the SQ head): tag lookup and read of the word in AG/DC1,
SECDED correction and byte merge in DC2, write in DC3 (elm_dcache). The entry is freed at the
end of DC3, so a load either finds the store in the SQ (search in DC1 before the free) or reads
the written word. A drain that misses allocates an MSHR (write-allocate) and waits until the
MSHR is free (a line is written only once valid); every younger drain already in the pipe is
squashed (``dc_kill_o`` in DC2) and the drain pointer returns to the oldest failed entry, so
stores are written strictly in order. Drains of consecutive stores to one word are pipelined by
a bypass in elm_dcache.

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

Built with the MMU: the data micro-TLB lookup in AG for loads, stores, LR, SC and AMOs
(``doc/units/mmu.rst``). Misaligned accesses are not translated (a misaligned access under
Sv39 uses its virtual address, and a crossing's second pass the first pass's address plus 8).
Not built yet: store-set prediction, snoop-driven load replays
and reservation clearing by snoops, ECC recovery beyond correction and reporting. The
top-level tests of ``dv/tests/top.list`` run the unit in the core (``make test``); the
streaming target is measured there by ``bench_stream``.
