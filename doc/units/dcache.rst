L1 data cache (elm_dcache)
==========================

Non-blocking, write-back, write-allocate L1 data cache, virtually indexed and physically
tagged, with one lookup port per address pipe, Cfg.mshr_entries miss status holding registers
(MSHRs), a Cfg.wbb_entries write-back buffer (WBB) and the single-beat device port. It serves
``elm_lsu`` through the structs of ``rtl/pkg/elm_mem_pkg.sv``.

.. contents::
   :local:

Files
-----

====================================  =====================================================
File                                  Content
====================================  =====================================================
``rtl/dcache/elm_dcache.sv``          top: connects the submodules, the snoop freeze and the
                                      MSHR status outputs (no state of its own)
``rtl/dcache/elm_dcache_lstate.sv``   valid/dirty/poison/pseudo-LRU bits, LR/SC reservation
``rtl/dcache/elm_dcache_arb.sv``      line-readout, write-back-buffer reservation and
                                      error-event arbiters, ``err_o``, ``bus_err_irq_o``
``rtl/dcache/elm_dcache_hold.sv``     line holds against snoops: the AMO read-write window
                                      and the walker port's A/D-update lock
``rtl/dcache/elm_dcache_tag.sv``      tag macros, their port arbitration, tag injection
``rtl/dcache/elm_dcache_data.sv``     data macros, their port arbitration, refill encoders,
                                      line readout, data injection
``rtl/dcache/elm_dcache_dc1.sv``      one pipe: AG-to-DC1 register, tag and MSHR compare,
                                      way select, victim choice
``rtl/dcache/elm_dcache_dc2.sv``      all pipes: DC2 correction, responses, miss handling,
                                      error containment and events, drain merge, DC3
``rtl/dcache/elm_dcache_clean.sv``    FENCE.I clean sweep
``rtl/dcache/elm_dcache_snoop.sv``    snoop channel
``rtl/dcache/elm_dcache_mshr.sv``     MSHR file and the refill AXI port
``rtl/dcache/elm_dcache_wbb.sv``      write-back buffer and the write-back AXI port
``rtl/dcache/elm_dcache_dev.sv``      device AXI port (one single-beat access at a time)
``rtl/dcache/elm_dcache_ptw.sv``      walker port (in ``elm_core`` between the LSU and the
                                      cache, ``doc/units/mmu.rst``); its A/D-update lock
                                      (below, "Line holds")
``rtl/dcache/dcache.f``               file list
====================================  =====================================================

Organization per configuration
------------------------------

Each way is 4 KiB, one page: the set index (PA[11:6]) and the bank (PA[5:3]) lie in the page
offset, which is identical in the virtual and the physical address. Every virtual alias of a
physical line therefore selects the same set, and the physical tag compare finds the one copy:
the rule against synonyms of "CMOS and ECL implementation of MIPS RISC architecture" (R6000
data cache: page and cache size kept the same, so the cache is in effect physically indexed).
``elm_cfg_pkg::cfg_error`` rule 18 enforces it.

=============================  ====================  ====================
                               Application           Management
=============================  ====================  ====================
capacity, ways, sets           32 KiB, 8, 64         8 KiB, 2, 64
data macros (bank x way)       8 x 8 of 64 x 72      8 x 2 of 64 x 72
tag macros (pipe x way)        2 x 8 of 64 x 45      1 x 2 of 64 x 45
valid, dirty, poison (flops)   3 x 512 bits          3 x 128 bits
pseudo-LRU (flops)             64 x 7 bits           64 x 1 bit
MSHRs                          8                     2
write-back buffer              4 lines               4 lines
=============================  ====================  ====================

Data: one ``elm_ram_1p`` of 64 words x 72 bits per (bank, way); bank ``b`` holds 64-bit word
``b`` of every line of the way, with its Hsiao (72,64) SECDED check bits. A load reads one bank
in every way (all ways of the bank, one word each); a store, refill beat or write-back readout
uses one way. Macros have no write mask, so a store is a read-modify-write of one word.

Tags: one ``elm_ram_1p`` of 64 x 45 (PA[55:12] and an even parity bit) per way and per pipe.
Each pipe reads its own copy every cycle; a refill writes the tag of its way into every copy.
Valid, dirty and poison bits live in flops (reset, and written from several places).

Lookup pipeline (per pipe)
--------------------------

=====  ==============================================================================
Stage  Work and path at 2.5 ns
=====  ==============================================================================
AG     ``dc_req_i[p]`` (valid, op, PA[11:0], which equals VA[11:0]: each way is one
       4 KiB page): bank and way port arbitration; tag read of set PA[11:6] in all ways
       from the pipe's copy; data read of bank PA[5:3] in all ways; a refill completing
       on the set is noted (its tag port is written). A port taken by a higher priority
       user marks the way blocked for this request. Nothing here reads PA[55:12]. Path:
       request valid and the LSU's index bits (about 0.7 ns after the edge, the add's low
       bits), about 0.8 ns of arbitration to the macro inputs: about 1.6 ns.
DC1    ``dc_ppn_i[p]``: the physical page PA[55:12] from the requester's translation
       (about 0.5 ns after the edge from the micro-TLB's select). Tag compare and parity
       check per way (44-bit compare, array data 0.22 ns after the edge, about 0.5 ns
       after the later of the two), compare with the tag of a refill noted in AG, valid
       bits, MSHR address compare with the snapshot of refill chunks written, victim
       choice (invalid or parity-failed way, else pseudo-LRU, skipping ways reserved by
       MSHRs or by an open snoop), then the hit way selects its 72-bit code (one-hot
       AND-OR): about 1.5 ns from the edge. Registered: the request with its page, code,
       hit, way, victim, conflict, parity-failed ways.
DC2    SECDED correction of the selected code (about 0.7 ns) and classification of the
       error (about 0.3 ns); ``dc_rsp_o[p]``; miss handling (merge into a matching MSHR
       or allocate one); the event grant (the write-back buffer's event, then pipe 0,
       then pipe 1: pipe 1's status waits for pipe 0's decoder, about 1.9 ns in all);
       pseudo-LRU update; invalidation of failed ways; for a store drain, byte merge
       and SECDED encoding into the DC3 register (about 2.2 ns), for a load with a
       corrected single-bit error the corrected word into the DC3 register (scrub).
DC3    drain or scrub write of one (bank, way) macro; dirty bit set (not by a scrub).
=====  ==============================================================================

Tag-parity drops and writes in flight. The valid bits are shared by every pipe's tag copy, but
each pipe checks the parity of its own copy, so a way may fail in one pipe's copy and hit
through another's. A write must never be answered ``DcHit`` into a way that is dropped in the
same cycle, and the severity of a drop must count a write that is about to set the way's dirty
bit:

* **Same-cycle drop (DC2).** A write (drain, AMO write, SC) in DC2 answers ``DcConflict``
  (nothing performed) when, in the same cycle, another pipe's lookup in DC2 without a port
  conflict found a tag-parity error in the write's hit way of the same set, or the snoop is in
  SnpAct with a parity-failed way equal to the write's hit way in the same set (the sweep runs
  only with the pipes empty). The replay misses (the way is dropped) and refetches the line;
  a drop in an earlier cycle is already covered by the valid-bit compare in DC2. The compare
  uses only the DC1-to-DC2 registers and the snoop's registered failed ways (a 6-bit set
  compare and a way select, about 0.4 ns into the DC2 decision); it adds no path into the tag
  copies.
* **Dirty in flight (DC2, SnpAct).** A tag-parity drop in DC2 or by the snoop counts a failed
  way as dirty (uncorrected event, ``trap``, ``ecc_err`` for a load with no other hit) when its
  dirty bit is set or the DC3 write of that cycle (not a scrub) is into that set and way: that
  write was answered ``DcHit`` one cycle earlier, and its data is lost with the line.

Port priority on each data macro: drain write (DC3) > refill beat > victim readout > lookup
read. ``DcConflict`` (replay at once) is reported for: a lookup whose hit way's data port was
taken; a second pipe reading the same bank at a different set (the lower pipe owns the bank);
a lookup that finds no hit in the cycle a refill completes, because that way's tag port was
being written and its tag is unknown (a lookup of the completing line itself hits); a miss
whose MSHR, seen in DC1, finished before DC2; and a write (drain, AMO, SC) whose DC1 hit is the
victim of the allocation made in the previous cycle: its valid bit was still set in the DC1
compare, and writing it would put the store into a line that has left the cache (a clean victim
is not written back; DC2 compares the way's valid bit now, which also covers a way dropped for
an error or by a snoop in the previous cycle). Further ``DcConflict`` cases: the last pipe's
tag port taken by a snoop in AG; a tag-parity error in the set (the failed ways are dropped);
an error event that the event port cannot take in this cycle; a double-bit error in a clean
line (the way is dropped: the replay misses and refetches); a load whose erroneous word was
rewritten by the DC3 write of this or the previous cycle; a double-bit error in a chunk of a
line still being refilled; and, while a snoop is open, a write that would hit its line or a
miss that would allocate its line or its held way. Two loads per cycle to different banks (or
to the same set and bank) never conflict; loads to consecutive words of a stream go to
different banks.

Writes on any port: a drain may come on the lookup port of any pipe (the LSU sends it on a
port that its own operation leaves free, ``doc/units/lsu.rst`` "Store drain"); every rule above
is per pipe. The LSU starts at most one drain per cycle and an AMO write or SC only with the
pipes empty, but the walker port's A/D compare-and-set write takes the last pipe's AG slot on
its own (``elm_dcache_ptw``), so a drain on a lower pipe and that write can reach DC2 in the
same cycle. There is one DC3 write register, so one write per DC2 cycle is performed:

* **One write per cycle (DC2).** A write (drain, AMO write, SC) on a pipe below the last one
  answers ``DcConflict`` and replays, performing nothing (no merge, no DC3 write, no dirty,
  pseudo-LRU or reservation update, no MSHR allocation, no event), whenever the last pipe has,
  in the same DC2 cycle, a write lookup whose DC1 found a hit (through the tags or a refilled
  chunk) and no port conflict. The last pipe's write then follows the rules above and below
  unchanged. The condition uses only the DC1-to-DC2 registers (three gates into the DC2
  decision), so the lower write may replay even when the last pipe's write ends up not
  performed (a rare extra replay). The last pipe wins because the A/D write comes only there
  and holds snoops while it waits (its replay would lengthen the lock), while a drain's replay
  costs the LSU one pass.
* Checked by ``a_one_write`` (at most one write hit per DC2 cycle) and ``a_hit_written``
  (``elm_dcache_dc2``): every ``DcHit`` answer to a write that is performed (not killed, not
  an SC failure, not a write into a poisoned line) has its set, way, bank and merged bytes in
  the DC3 register of the next cycle, so no hit is answered to a write whose data does not
  reach the array; ``a_no_write_into_drop``: no write hit into a way dropped in the same cycle.

In one cycle of three, chosen at random, the unit testbench's LSU model sends its drain on the
lower pipe's port when that pipe takes no new operation, and the random tests fail if no drain
went there.

Drain pipelining: a drain's word may be written by the drain one or two passes ahead of it
after it was read; the DC2 merge takes the word from the DC3 register or from the register of
the word written one cycle earlier when set, way and bank match. A drain three passes apart
conflicts on the macro port and retries.

Responses
---------

``dc_rsp_o[p].status`` in DC2: ``DcHit`` (data valid, corrected), ``DcMiss`` (wait for MSHR
``mshr_idx``: allocated now, merged, or the MSHR that reserved the chosen victim), ``DcNoMshr`` (no
MSHR or WBB entry: wait for ``dc_status_o.mshr_avail``) or ``DcConflict`` (replay at once).
``ecc_err`` is set on a ``DcHit`` of a load that read a double-bit error in dirty data, or that
found no hit in a set where a dirty way was lost through a tag-parity error: the LSU makes it a
precise hardware-error exception on that load. A hit through an MSHR (the chunk already refilled,
the line not yet valid) is a hit for a load; a write (drain, AMO, SC) gets ``DcMiss`` on that MSHR
and waits until it is free, because the last refill beat marks the line clean. A refill discarded
after an exception (below, Protection) shows no chunk: a load of its line also gets ``DcMiss`` and
waits until it is free. ``dc_kill_i[p]`` in DC2 suppresses allocation, the LR reservation and the
drain write: the LSU kills the squashed drains and the lookup of a first-pass load that its DC1
found faulting, missing the micro-TLB or in device space (the lookup started in AG before the
translation).

MSHRs
-----

One MSHR per outstanding line; a load or drain that misses on a line an MSHR already fetches
is merged (no new request, it waits on that MSHR). At most one allocation per cycle (pipe 0
first). Fields: line address, way, set, critical 16-byte chunk, victim tag and dirty flag, WBB
entry, chunk-written mask, error.

================  ================================================================
MSHR state        Meaning / transition
================  ================================================================
``MshrIdle``      free
``MshrAr``        send AR: ID = MSHR index, WRAP, 4 beats of 16 bytes, address of the
                  critical chunk; held while a WBB entry for the same line is waiting for
                  its B response (memory must see the write-back first). One AR at a
                  time, lowest MSHR first, from a registered selection.
``MshrRefill``    each R beat is encoded (two SECDED encoders) and written to banks
                  2c, 2c+1 of the way; its chunk bit is set (early restart)
(last beat)       tag written to every tag copy, valid set, dirty cleared, poison set if
                  any beat had SLVERR/DECERR (a clean poisoned line is dropped when the core
                  takes an exception, see Protection), pseudo-LRU points away from the way;
                  free. A refill discarded after an exception leaves the way invalid
================  ================================================================

A dirty victim sets the MSHR's evict flag: the victim line is read (8 banks of its way, one
cycle) into the reserved WBB entry in a cycle with no drain in DC1..DC3 and no refill beat for
that way; ``RREADY`` stays low for the MSHR's beats until then. The AR does not wait for the
readout.

At allocation the victim's valid bit is cleared at once (no new hit), its tag and dirty bit
are taken from the missing lookup's own DC1 read, and the way is reserved: no other MSHR picks
it and no drain writes it. A load waiting on an MSHR is woken by the chunk bit of its word or
by the MSHR becoming free (levels, so no event is lost).

Sizing for streaming (Application): 12 bytes/cycle against a 30-cycle memory needs
12 x (30 + about 8 cycles of bus interface, request and refill) / 64 = about 7 lines in
flight; 8 MSHRs cover it, and one refill beat per cycle (16 bytes) exceeds the demand. A
refill is accepted beat by beat: ``RREADY`` is low only while the beat's way is still being
read out as a victim, or a drain writes the same way and bank in that cycle.

Write-back buffer
-----------------

``Cfg.wbb_entries`` lines of 8 x 72 bits (SECDED codes as read) with line address.

============  =======================================================================
WBB state     Meaning / transition
============  =======================================================================
``WbbIdle``   free
``WbbWait``   reserved by an MSHR, victim not read yet
``WbbFull``   data captured; one entry at a time, oldest capture first (below), sends AW
              (ID = entry index, INCR, 4 x 16 bytes), then its four W beats, each decoded
              by two SECDED decoders
``WbbResp``   waiting for B; SLVERR/DECERR pulses ``bus_err_irq_o``; then free
============  =======================================================================

Send order. The buffer may hold two write-backs of one line: the clean sweep writes a line
back and leaves it valid, a later store dirties it again, and an eviction or a Clean snoop
writes it back again (a sweep ended by an interrupt or a flush leaves its entries waiting for
their B). The AXI IDs are the entry indices, so two write-backs of one line in flight at once
could reach memory in either order. Rules (``elm_dcache_wbb``):

* **Oldest first.** Entries are ordered by the cycle their data was captured (an age matrix,
  ``elm_age_matrix``, written at each capture); of the entries in ``WbbFull`` that may send,
  the oldest sends next.
* **One line in flight.** An entry in ``WbbFull`` does not send its AW while another entry of
  the same line is in ``WbbResp`` (its B not received); a younger entry of another line may
  pass it. So the write-backs of one line reach memory one after the other, oldest first.
* Timing: the same-line compares (50-bit line addresses between registers, about 0.5 ns) and
  the age select (about 0.3 ns) feed the send-state registers; nothing else waits for them.
* Checked by ``a_line_order``: no AW selected for a line while another entry of that line waits
  for its B, and none while an older full entry of the same line waits to send.

Protection and containment
--------------------------

Data: SECDED (72,64) per word. Tags: even parity over the 44 tag bits. Valid, dirty and poison
bits are flops shared by every tag copy, so dropping a way drops it in every copy.

=====================================  ======================================================
Error found (in DC2 unless said)       Action
=====================================  ======================================================
single-bit, load                       corrected data returned; corrected event; the
                                       corrected word is written back in DC3 (scrub) when no
                                       drain takes DC3 in that cycle (else a later read does)
single-bit, drain, AMO write, SC       the corrected word is merged and written (scrubbed)
double-bit, clean line                 the way is dropped, ``DcConflict``; the replay misses
                                       and refetches; corrected event (recovered from the
                                       copy in memory)
double-bit, dirty line, load           ``DcHit`` with ``ecc_err`` (precise exception on the
                                       load); uncorrected event; the word stays as stored
double-bit, dirty line, partial write  merged and written with the poison code (below): the
                                       word stays poisoned and reads as a double-bit error,
                                       also after one more bit flip; a write of the whole
                                       doubleword writes good data; uncorrected event
double-bit, chunk of a refilling line  ``DcConflict`` (no event yet): the replay after the
                                       refill finds it in a valid line
tag parity, any way of the set         the failed ways are dropped (valid and dirty cleared),
                                       ``DcConflict``; corrected event, or uncorrected when a
                                       failed way was dirty (its data is lost, never written
                                       back through the bad tag); then a load with no other
                                       hit gets ``DcHit`` with ``ecc_err`` (the precise
                                       exception on the load that missed), otherwise the
                                       event has ``trap`` set (the safety unit requests the
                                       exception at the ROB head)
tag parity in the sweep or a snoop     the failed ways are dropped before any write-back;
                                       event as above, ``trap`` when a dirty way was lost
double-bit in a write-back (WBB)       the data leaves the core: ``uncontained`` (fatal)
                                       event; a double-bit word of a beat is reported before
                                       a single-bit one of the same beat
poisoned line (no event)               the refill had SLVERR, DECERR or the bus interface's
                                       timeout answer. A load or walker read: ``DcHit`` with
                                       ``poisoned`` (precise access fault), every time until
                                       the core takes an exception (``trap_i``, from the
                                       retire trace in ``elm_core``); then every clean
                                       poisoned way is dropped, so the access retried after
                                       the trap refetches (one exception per failed refill).
                                       A refill still in flight whose error came before the
                                       trap's cycle is discarded (the MSHR's discard flag):
                                       from the next cycle its chunks show as not written
                                       (lookups and waiting loads wait for the MSHR, no
                                       poisoned hit), and its last beat, also in the trap's
                                       cycle, leaves the way invalid (no hit, also not for a
                                       lookup in AG then). An error in the beat of the trap's
                                       cycle or later is a new failure: poisoned until the
                                       next exception.
                                       A write is never merged into it (below): the line
                                       stays clean, so it is never written back
=====================================  ======================================================

Poison code of a word. A partial write into a word with a double-bit error in dirty data
stores the merged data with its check bits XORed with the poison syndrome 8'h7F
(``PoisonSyndrome`` in ``elm_dcache_dc2``: check bits 0 to 6, code bits 64 to 70, inverted),
so the stored word's syndrome is 8'h7F, of weight 7, whatever its data. Every column of the
Hsiao matrix of ``elm_secded72_pkg`` has weight 1, 3 or 5, so 8'h7F is no column and the
decoder reports a double-bit error; one more flip of any of the 72 bits gives 8'h7F XOR that
column, of even weight 2, 4 or 6 and never zero: again a double-bit error, never a
correctable or a good word, so a single upset can never make the scrub write a poisoned word
back as good data. (A weight-2 pattern of two check bits is one check-bit flip from a
weight-1 column and would read as a corrected word.) Two more flips may reach a correctable
word, which is beyond the SECDED guarantee. The XOR is on the DC3 encoder's output, as
before (no new path). Checked at elaboration in ``elm_dcache_dc2`` against
``elm_secded72_pkg::DataColumns`` and the check-bit columns (the syndrome is no column, and
no single flip of the 72 code bits gives zero or a column), and at run time by
``a_poison_syndrome`` (every poisoned DC3 word has that syndrome).

Writes into a poisoned line. The bytes of a poisoned line that a store does not write were
never received from memory (the refill failed; after a time-out they are zeros, not memory's
data), so no write may make such a line dirty:

* A store drain or an AMO write (``DcOpStore``) that hits a poisoned line (a tag hit on a
  way whose poison bit is set, or the line of a refill completing in its AG cycle with an
  error) is not performed: nothing is merged, DC3 writes nothing, the dirty, poison and
  pseudo-LRU bits are unchanged. It answers ``DcHit`` with ``poisoned`` set, so the LSU
  completes it (a drained store is committed and cannot fault precisely), and, unless
  ``dc_kill_i`` cancels it, ``bus_err_irq_o`` pulses one cycle after its DC2 cycle: the
  imprecise bus-error interrupt that a failed write-back raises, because memory did not
  take the store's bytes. The store's bytes are lost; loads of the line keep faulting until
  the next exception drops the clean poisoned way, and the access retried after it
  refetches the line from memory.
* An AMO's read pass on a poisoned line already takes the precise store access fault, so an
  AMO write reaches a poisoned line only when its line was dropped and refetched with an
  error between the two passes; it then behaves as a drain.
* An SC (``DcOpSc``) that hits a poisoned line answers ``DcHit`` with ``sc_fail`` and
  ``poisoned``: nothing is written, no interrupt (an SC may fail; the LR that retries it
  faults precisely on the poisoned line). It clears the reservation like any SC.
* A write that hits a chunk of a line still being refilled waits for the MSHR (``DcMiss``,
  as before); it replays when the refill is complete and then finds the poison bit.
* Consequence, checked by ``a_no_poison_dirty`` in ``elm_dcache_lstate``: no way is ever
  both poisoned and dirty, so a write-back never carries bytes the core did not have.

Error events (``err_o``, ``elm_safety_pkg::err_event_t``, registered): at most one per cycle.
Order: the write-back buffer's event (it is always taken, so an error in data leaving the core
is never dropped), then pipe 0, pipe 1, the snoop, the clean sweep. A pipe whose event is not
taken answers ``DcConflict`` without acting, and its replay reports it (at most two cycles of
waiting behind the other sources in a cycle, then the replay); the snoop and the sweep repeat
the step. ``src`` is ``SrcDcTag`` or ``SrcDcData``; the address is the physical word (data) or
line (tag) of the lookup; the syndrome is the SECDED syndrome, or 0x01 for a tag. The safety
unit's pending register per port can still drop an event that follows its predecessor within
its selection time (``doc/units/safety.rst``).

Fault injection (``inj_tag_i``, ``inj_data_i``: ``elm_safety_pkg::inj_req_t``, source IDs 2 and
3): while ``arm`` is high, the next word written into that array has ``bit0`` (and ``bit1`` with
``double_flip``) inverted after its check bits are computed, and ``inj_*_fire_o`` is high in
that cycle. Data: the DC3 word, else the lower word of a refill beat (the critical chunk of a
refill is its first beat). Tag: the tag written by a refill's last beat, in every copy.

Assertions (at the end of each module): one tag hit and one hit way per lookup (where the hit vector
is formed, ``elm_dcache_dc1``) and per snoop compare, one MSHR per line, one event grant per cycle,
no invalidation without its event, ``ecc_err`` only on a ``DcHit``, no poisoned scrub, one
write-back buffer reservation and one line readout per cycle, the write-back buffer's event always
taken, the sweep (a step or its tag read) and a snoop never both in their line-state phase, a sweep
step within ``StepBound`` cycles (``a_step_bound``), no readout in a cycle that writes its way, no
write-back through a tag that failed parity, the snoop response stable until taken and never dirty
without hit, no write merged into a poisoned line and no way both poisoned and dirty, no snoop past
SnpWait while a hold is active and no grant with a snoop open, no ``DcHit`` to a write whose word
does not reach the DC3 register (``a_hit_written``), no write hit into a way dropped in the same
cycle (``a_no_write_into_drop``), the poison syndrome on every poisoned DC3 word
(``a_poison_syndrome``), no snoop response while a write-back of its line is in the buffer
(``a_snoop_after_wb``), a snoop whose line was in the buffer at its request answered hit and dirty,
with that write-back's error (``a_wb_at_req_dirty``, ``a_wb_at_req_err``), every entry the sweep
reserves read out (``a_reserve_readout``, ``a_evict_held``), no poisoned answer after an exception
for a refill that failed before it (``a_no_poison_after_trap``, ``elm_dcache``), one snoop tag event
per error (``a_snoop_one_event``), the snoop's write-back buffer priority held until it has its
entry (``a_prio_held``), the write-back order of one line (``a_line_order``), a walker write only
after an equal read (``a_cas_write_after_read``), no walker lookup sent while the head sequencer
holds the pipes, and known values on every valid and request output.

Device port
-----------

One access at a time from ``dev_req_i`` (valid/ready): a load is one AR (``len`` 0, ``size``
from the access, ``AxCACHE`` device), a store one AW and one W beat (data and strobes on the
16-byte lane of the address). ``dev_rsp_o`` returns the read data or the B outcome with
``err`` for SLVERR/DECERR. Device stores are non-posted: the LSU waits for the B response at the
ROB head and turns an error into a precise store access fault, so a device store never pulses
``bus_err_irq_o`` (write-back errors and stores into poisoned lines do).

LR/SC reservation
-----------------

``DcOpLr`` is a load that, on a hit, sets the reservation: valid bit, the physical address of
the LR and the way of its line. ``DcOpSc`` is a write that is performed only when the
reservation is valid, holds the same address and the line hits; otherwise it answers ``DcHit``
with ``sc_fail`` and writes and allocates nothing. Every SC answered ``DcHit`` or ``DcMiss``
clears the reservation (a replayed one does not). The reservation is also cleared as soon as
its way is seen invalid: an allocation that evicts it, an error that drops it, or a snoop that
invalidates the line (another agent's write); a line that left the cache can no longer be
watched. The reservation set is the addressed bytes, as the reference
simulator checks it, not the whole line.

Clean sweep (FENCE.I)
---------------------

``clean_req_i`` (a level, raised by the LSU with no lookup in flight and held until
``clean_done_o``) starts a sweep: for each set, the tags are read from pipe 0's copy, the lowest
dirty valid way gets a WBB entry (its line address from the tag) and is marked clean, its eight
words are read into the entry like a victim (after any victim readout an MSHR waits for), and
the set is looked at again until no dirty way is left. After the last set the sweep waits for
the WBB to empty (every B response received) and raises ``clean_done_o``. The lines stay valid.
Refills of earlier misses may complete during the sweep (their lines are clean).

Snoops during the sweep. The sweep of a full cache writes back up to every line (512 in the
Application configuration), each through one of the four WBB entries up to its B, so it lasts
as long as the write-backs' B responses take, thousands of cycles under a slow memory; a snoop
must not wait for all of it. Rule (``elm_dcache_clean``, ``elm_dcache_snoop``): the sweep and a
snoop take turns at the sweep's step boundaries.

* A *step* of the sweep is its tag read of a set (ClnRead, in the cycle the read is taken),
  ClnCheck (one cycle) and, when it reserves an entry, ClnEvict up to the readout (``step_o`` is
  ClnCheck or ClnEvict). The sweep takes the tag read of its next step only in a cycle in which no
  snoop is in its line-state phase (``snp_busy``: leaving SnpWait, SnpTag, SnpCmp, SnpAct,
  SnpRead); a snoop that may leave SnpWait in that cycle goes first.
* A snoop in SnpWait waits for the sweep only while a step runs (``cln_step_i``), never for the
  sweep's write-backs or its end. A line the sweep has already written back is clean in the tags
  and in the WBB until its B: the snoop answers after that B, hit and dirty ("Ordering" below).
* Bound: a step lasts at most ``StepBound`` = 2 + MSHRs x (beats per line + 1) cycles while the
  request is held (42 in Application, 12 in Management): ClnCheck is one cycle, and the readout
  in ClnEvict waits only for the victim readouts of MSHRs and for refill beats into their ways or
  its own (with the request held the pipes are idle and no MSHR is allocated, so each waiting
  cycle is one of those readouts or one beat of a refill already in flight). So a snoop waits at
  most ``StepBound`` cycles for the sweep, on top of its other waits. Checked by ``a_step_bound``
  (``elm_dcache_clean``) and ``a_snoop_clean_excl`` (``elm_dcache``: no snoop in its line-state
  phase during a step or its tag read).
* The sweep is not starved either: one snoop is open at a time, and between its SnpRead (or
  SnpAct) and the next snoop's acceptance at least its SnpWbb/SnpRsp and the idle cycle pass,
  in which the sweep takes its next tag read; from then the next snoop waits for that step.
* Timing: the snoop's start condition takes ``step_o`` from the sweep's state register (one
  gate); the sweep's tag-read condition takes the snoop's busy signal (its start condition, the
  MSHR line compare, about 0.6 ns) as one more input ahead of the tag-port request, about 1.2 ns
  in all.

Early end. The sweep ends when ``clean_req_i`` falls before ``clean_done_o`` (the FENCE.I left
the head: an interrupt, a bus-error interrupt, a hardware-error exception or a flush), except
from a reservation to its readout: the cycle that reserves an entry (and marks the way clean)
goes on to the readout, also when the request falls in that cycle, and the readout is done
before the sweep goes idle. So every reserved entry receives its line and is written back; the
entries left then wait for their B as usual, and a FENCE.I executed again finds the buffer
emptying. Checked by ``a_reserve_readout`` and ``a_evict_held`` (``elm_dcache_clean``: a
reservation is followed by the readout state, which is held until the readout). Timing: the
request term of the next-state logic takes the reservation condition (free entry, no
allocation with a dirty victim) as one more input, one gate on that path into the state
register.

Snoops
------

The snoop channel (``elm_bus_pkg``, ``doc/integration.rst``) is served by ``elm_dcache_snoop``,
one snoop at a time: ``req_ready`` is high only while no snoop is open (and low during and
right after reset), the response is held until ``rsp_ready``, and then the next request is
taken. From acceptance to its response a snoop is open on its line; while it is open and its
line is not held (below, "Line holds"), a lookup gives no allocation of that line or of the
way the snoop holds, and no write (drain, AMO write, SC) into that line: they answer
``DcConflict`` and replay (the snoop freeze). Loads that hit the line are served.

=========  ===================================================================================
State      Work
=========  ===================================================================================
SnpWait    waits while its line is held (an open AMO window or the walker port's A/D lock on
           the line: the snoop never splits their read-modify-write), while a step of the
           clean sweep runs (one set's check and readout, "Clean sweep"), and while an MSHR
           refills the line (the refill completes and the line becomes valid; no new MSHR for
           the line can be allocated while the snoop is open and the line is not held)
SnpTag     reads the set's tags from the last pipe's copy when that pipe has no lookup; after
           ``SnpSlotWait`` (2) cycles it takes the port from the lookup, which replays; a
           refill's tag write goes first
SnpCmp     tag compare and parity (0.22 ns + 0.5 ns, registered)
SnpAct     the ordering point: the hit way is checked still valid; ways whose tag failed
           parity are dropped in the cycle their event is granted (the event may have to wait
           a cycle), also when the step then repeats for a write-back buffer entry: the
           repeated step finds them invalid and has no event (one event per error);
           Invalidate drops the line (dirty data is discarded), Clean marks a dirty line
           clean, and CleanInvalidate drops it; a dirty line to be cleaned gets a write-back
           buffer entry (after an MSHR's dirty victim, else the step repeats; after
           ``SnpWbbPrio`` = 4 cycles of asking the snoop has priority, below); an
           invalidating snoop pulses ``snoop_inv_o`` with the line, whether it was present or
           not (a clean line may have left silently); the LR reservation of the line is
           cleared when its way turns invalid. Path: valid and dirty bit select (about 0.5 ns),
           write-back buffer line compare (about 0.5 ns), grants (about 0.3 ns); the priority
           flag and the failed ways come from registers
SnpRead    reads the dirty line out into its entry (after a victim readout and the sweep's,
           with no write in DC1..DC3 and no refill beat in its way); the way stays held
SnpWbb     waits until no write-back buffer entry holds the line: its own write-back, an
           eviction of the line found there, a clean sweep's write-back of a line still
           valid (below, "Ordering"); the line compare is between registers, into the state
           register
SnpRsp     ``rsp_valid`` with ``hit`` (the line was in the tags at the ordering point, or in
           a write-back buffer entry that did not get its B in the cycle after the
           acceptance, up to the ordering point), ``dirty`` (dirty data of the line: in the
           tags, written back by the snoop for Clean and CleanInvalidate and discarded for
           Invalidate, or in such a write-back buffer entry, whose B the response follows,
           also when that B came while the snoop waited) and ``resp`` ERROR when one of
           those write-backs got SLVERR/DECERR
=========  ===================================================================================

Latency bound: a snoop with nothing to wait for in SnpWait and no dirty data is answered 5 cycles
after its request handshake (SnpWait, SnpTag, SnpCmp, SnpAct, then ``rsp_valid``), and at most
``SnpSlotWait`` + 2 = 4 cycles later under any lookup traffic, streaming loads included (one cycle
for a refill's tag write, one for a waiting event). Dirty data adds the wait for a write-back buffer
entry (bound below), the readout (at most 3 cycles behind writes in flight) and the write-back up to
its B; a write-back of the line already in the buffer adds the time to its B; a refill of the line,
an AMO window or A/D lock on the line (bounds in "Line holds") adds its own duration, and a clean
sweep at most one of its steps (``StepBound``, "Clean sweep"). The directed unit test measured 6
cycles for a clean or absent line, counted from the cycle the request is first valid.

Ordering with the other paths to the same line:

* Write-back (an evicted dirty line, or a line the clean sweep wrote back, in the write-back
  buffer): the response waits in SnpWbb while any entry of the write-back buffer holds the
  line (``WbbWait``, ``WbbFull`` or ``WbbResp``), so it never comes before a write-back of its
  line has its B, also when the line is still valid and clean in the tags (a sweep ended by
  an interrupt or a flush leaves its entries waiting for their B). The ordering point may come
  before that B: the entry's data is older than the line in the tags, the send order of one
  line ("Write-back buffer") puts it before the snoop's own write-back, and no new entry of the
  line can enter while the snoop is open (its line takes no write and no allocation, and it is
  clean or invalid after the ordering point). A line with an entry in the buffer from the cycle
  after the acceptance up to the ordering point answers ``hit`` = ``dirty`` = 1 (an entry whose
  B reaches the buffer in that first cycle had its AXI B in the request's cycle: not counted),
  with ERROR when the B of one of those entries (or of the snoop's own write-back) was
  SLVERR/DECERR, so the L2 has the data before the response. From the cycle after the
  acceptance, SnpWait, SnpTag, SnpCmp and SnpAct note every entry that holds the line and
  every SLVERR/DECERR B of one (two flag registers), so an entry whose B comes while the snoop
  waits (in SnpWait for a refill of the line that waits for that B, or in SnpAct for an entry)
  still counts. Such an entry had its AXI B after the request: the bus interface passes a B
  to the write-back buffer one cycle after AXI (its B register; a B it generates for a
  timed-out write goes first and can delay it), so an entry that stays past the cycle after
  the acceptance had no AXI B in or before the request's cycle. Checked by
  ``a_wb_at_req_dirty`` and ``a_wb_at_req_err`` (``elm_dcache_snoop``: an entry of the line
  in the buffer at the acceptance, with no B in that cycle or the next, makes the response hit
  and dirty, and its error makes it ERROR). Timing: the line compare with the buffer entries
  (about 0.5 ns, between registers) feeds the two flag registers with one OR each; the response
  registers take the flags as one more OR input. Whether the line is also in the tags does not
  matter for the wait; its own dirty data is acted on as usual. A refill of the line waits
  for those B responses as well (MSHR rule). Checked by ``a_snoop_after_wb`` (no response
  while an entry holds the line).
* Clean victims are not written back for a write that replays: a victim is written back when it is
  dirty, when its DC3 write is under way, or when a write in DC2 hits its way that is not replayed
  for a port conflict, a stale or losing hit, a same-cycle drop or the snoop freeze (DC2: the other
  pipe's conditions above, from registers and the valid bits, then a set and a way compare, about
  1.2 ns, ahead of the allocation decision, which already waits for the lower pipe's classification
  after the SECDED decoder). So a snoop that finds its line in the buffer finds dirty data (a write
  that replays for a tag-parity error or a busy event port may still write back a clean victim).
* Write-back buffer entry for the snoop (bound): SnpAct asks for an entry while MSHRs with
  dirty victims may take them first. After ``SnpWbbPrio`` = 4 cycles of asking (counted from
  the first SnpAct cycle that asks, in ``elm_dcache_snoop``; the flag is a register, ANDed into
  the free-entry signal of DC2 and ``mshr_avail``), no allocation with a dirty victim takes an
  entry (such a miss answers ``DcNoMshr``) until the snoop has its entry; the sweep does not
  run while the snoop is in SnpAct. So the snoop has its entry at most 4 cycles after it first
  asks, or, when every entry is in use then, in the cycle after the first of those entries is
  freed by its B (each write-back is bounded by the bus interface's write-response timer; an
  entry still in ``WbbWait`` first needs its victim readout, which waits for writes in
  DC1..DC3). Checked by ``a_prio_held`` (the priority stays until the snoop leaves SnpAct).
* Refill: the snoop waits for the refill to complete; the line is then valid and the snoop acts
  on it. Loads served by the refill before the ordering point read the old data, which is
  allowed (they are ordered before the snoop); the LSU's search on ``snoop_inv_o`` orders
  younger loads that read it against older ones that did not.
* Device access: device space is never cached, so no snoop concerns it; the device port is
  independent of the snoop.
* Store drains, AMO writes and SCs into the line replay while the snoop is open and the line
  is not held; a drain that reached DC2 before the acceptance completes first (its DC3 write
  is before the ordering point).
* AMO and A/D compare-and-set: their read and write are never split by a snoop of the line
  ("Line holds").

Clean sweep: a snoop accepted during the sweep waits in SnpWait only while a step of the sweep
runs, at most ``StepBound`` cycles; the sweep starts, and takes the tag read of each step, only
while no snoop is in its line-state phase ("Clean sweep (FENCE.I)", "Snoops during the sweep").
Safe-state entry: snoops are served as usual; a snoop that needs a write-back waits while the
bus interface grants no new AW (quiesce), so its response may follow the release of the safe
state; one that needs no write-back is answered. Reset: an open snoop is dropped without a
response and ``req_ready`` is low while the reset is asserted; after reset the cache is empty, so
every snoop answers ``hit`` = 0 until lines are refilled.

Line holds: AMO window and A/D lock
-----------------------------------

Two read-modify-writes must not be split by a snoop of their line: an AMO performed by the
LSU's head sequencer (a read pass, a compute cycle, a write pass) and the walker port's
compare-and-set of a PTE (``elm_dcache_ptw``: a read and, if equal, a write). Each takes a
hold with a request/grant handshake, which the snoop respects (``elm_dcache_hold``). The snoop
freeze alone cannot do it: it starts at the snoop's acceptance, so a snoop waiting for a
read-modify-write would refuse that read-modify-write's own write (deadlock). A hold holds
back every snoop, not only one of its line: it lasts a few cycles, one snoop is open at a
time, and no line compare is then needed in the grant, the snoop's wait or the freeze.

==========================  ====  =========================================================
Signal (``elm_dcache``)     Dir   Meaning
==========================  ====  =========================================================
``amo_window_i``            in    head sequencer: an AMO asks for its window (level)
``amo_window_gnt_o``        out   the window is open (level, in the cycle of the request)
``ptw_lock_valid_i``        in    walker port: the A/D lock is held (from its take until
                                  the compare-and-set write has left DC3)
``ptw_lock_gnt_o``          out   a lock may be taken in this cycle (no snoop open)
==========================  ====  =========================================================

Rules (``elm_dcache_hold``, ``elm_dcache_snoop``, ``elm_dcache_ptw``, ``elm_lsu_hu``):

* **Grant.** A hold is granted only while no snoop is open: ``amo_window_gnt_o`` = request
  and (window already open, or no snoop open); ``ptw_lock_gnt_o`` = no snoop open. "Open" is
  the registered snoop state (accepted, not yet answered), so a snoop accepted in the grant
  cycle is open one cycle later and finds the hold: the hold goes first. A granted window
  stays open while its request stays high and closes in the cycle the request falls; the lock
  is held while ``ptw_lock_valid_i`` is high (the walker port takes it only in a cycle with the
  grant).
* **Held snoops.** While a hold is active (window open or lock valid), an open snoop waits in
  SnpWait (it reads no tags and has no ordering point yet), and the snoop freeze is lifted:
  writes and allocations of its line are performed, and what they write is ordered before the
  snoop, whose ordering point comes after the hold ends. Invariant (``a_held_snoop_waits``):
  while a hold is active the snoop is idle or in SnpWait.
* **Head sequencer (``elm_lsu_hu``).** For an AMO (not LR, SC, crossing or device accesses)
  it raises ``amo_window`` from a flop in the cycle after its drain is complete (three quiet
  cycles, empty pipes, committed stores written) and sends the read pass in the cycle after
  the grant. It keeps the request until the AMO ends: the write pass's DC2 outcome, an
  exception outcome of the read pass, or a flush. The LSU exports it as ``amo_win_req_o`` /
  ``amo_win_gnt_i``.
* **Walker port (``elm_dcache_ptw``).** A compare-and-set takes the lock only in a cycle with
  ``lock_gnt_i``. The lock refuses only LSU lookups of the same PA[11:3] (below, "Walker port")
  and the victim choice does not avoid the locked line, so another miss may evict the PTE line
  between the read and the write.
  Rule: the write step is performed only as a ``DcHit`` without ``poisoned``; any other answer to
  the write step (``DcMiss``, ``DcNoMshr``, ``DcConflict``, or ``DcHit`` with ``poisoned``) starts
  the compare-and-set again from its read step, under the same lock (a ``DcMiss`` first waits for
  its MSHR, ``DcNoMshr`` for ``mshr_avail``), so the write always follows a read and an equal
  compare of the line as it is in the cache. The decision is in the walker port's slot state (DC2
  outcome into its registers), no new path into the cache. Checked by ``a_cas_write_after_read``
  (``elm_dcache_ptw``): a write step is sent only after a read step of the same slot answered
  ``DcHit`` with equal data and no error, with no write-step answer in between. The lock's read
  and write lookups, like every walker lookup, take the last pipe's AG slot before an LSU lookup,
  which answers ``DcConflict`` and replays, so that the lock's duration does not depend on LSU
  traffic.
* **Bounds.** AMO window: granted in cycle g, the read pass is in AG at g+1 and DC2 at g+3, the
  compute cycle at g+4, the write pass in AG at g+5 and DC2 at g+7; the request falls at g+8, the
  cycle of the write's DC3 array write. A waiting snoop leaves SnpWait in g+8 and reaches its
  ordering point at g+11 at the earliest, after the write. A write pass that carries an ordering
  mark (``HuCpl``, ``doc/units/lsu.rst``) keeps the request through its completion pass: 4 cycles
  more. A/D lock: taken in cycle t, the read is in AG at t+4 (three cycles for older writes to leave
  DC3), DC2 at t+6; the write in AG at t+7, DC2 at t+9, DC3 at t+10; the lock is valid in t+1..t+10
  and a waiting snoop leaves SnpWait at t+11 (a failed compare ends the lock at t+7). So a snoop
  waits at most 8 (window; 12 with a completion pass) or 10 (lock) cycles for a hold whose lookups
  hit; each ``DcConflict`` replay of one of those lookups adds 3 cycles (a write step of the lock
  that does not hit adds its read and write again: 6 cycles, plus a refill on a miss), a miss adds
  its refill (bounded by the bus interface's response timer) and ``DcNoMshr`` the wait for a free
  MSHR and write-back entry. These are design bounds from the pipeline timing above; no test
  measures them yet (``doc/known_issues.rst``). A window and a lock may overlap (the head
  sequencer's hold, below, drops a lock not in the pipe, which ends it). A hold waits for at most
  one snoop: the snoop open at the request is answered (its waits are for refills, write-backs, the
  sweep and the L2's ``rsp_ready``, none of which depends on the hold's requester), no second snoop
  is accepted before that response, and the hold wins the cycle in which the next one is accepted.
* **No deadlock.** A snoop waits for a hold only once the hold is granted, and a granted
  hold's lookups are never refused for that snoop (freeze lifted); a hold waits only for a
  snoop that was open before it and waits for nothing the hold's requester owns.

Walker hold by the head sequencer. While the head sequencer performs an LR, SC or AMO (from
the cycle after it takes the operation until it is idle again) the LSU raises
``walker_hold_o``; ``elm_core`` drives the walker port's ``hold_i`` with it or the FENCE.I hold.
Under the hold the walker port sends no lookup and drops a lock that is not in the pipe (the
compare-and-set starts again with its read afterwards). A walker lookup already sent when the
hold rises has left DC3 before the head sequencer's first pass reaches AG (the sequencer waits
three quiet cycles and for empty pipes first), so no walker lookup or A/D update falls between
the passes of an AMO or next to an LR or SC at the head. Crossing loads and stores and device
stores do not hold the walker: a crossing access's translation pass may need a walk.

Timing: the grants are formed from registers (the snoop state, the head sequencer's request
flop, the window register) with two gates, into the head sequencer's next state and the walker
port's lock register; the held flag comes from these and the walker port's lock registers with
one gate more and enables the DC2 freeze compare, one gate on that path: the freeze's enable
is planned at about 0.2 ns after the clock (flop 70 to 100 ps and three gates, the figures of
the whole-core netlists), beside the line compare of the snoop's line register with the
lookup's DC2 address register. The head sequencer's drain check (the SQ's drained compare) is
therefore kept off the request (``doc/units/lsu.rst``, "The AMO window request"). Timed in the
whole core only: ``make sta SYN_CFG_ID=1`` on the Management netlist of revision 3e3f5e9 (the
holds and the request flop as here; ``doc/architecture.rst``, "Measured timing": slow corner,
ideal clocks, no wires) reports each unit's worst path only: the grants' paths end in the
D-cache (the DC2 freeze; the unit's worst path, +367 ps, is commit's flush register to a tag
copy's read register), in the LSU's head sequencer (unit worst +227 ps) and in the walker
port's lock (+1,020 ps), so each has at least that slack. The Application netlist timed
(revision 08f5c53) predates the request flop; no layout holds the D-cache.

Walker port
-----------

``elm_dcache_ptw`` (``doc/units/mmu.rst``, "Walker port of the D-cache") sits in ``elm_core`` on
every lookup port between the LSU and the cache. A path from an LSU port to a cache port passes
it within one cycle (``syn/elm_unit.sdc`` gives such a pass-through 250 ps of logic), so each
multiplexer on those paths has a registered select and the lock's compare is off them:

=====  ======================================================================================
Stage  Work
=====  ======================================================================================
AG     ``dc_req_o[Last]`` is the walker's lookup when the select register ``sel_q`` is set
       (decided in the cycle before from the request slots' next state: the lock's slot
       first, then the lowest ready slot; none while ``hold_i`` or the clean request is
       high), else ``lsu_req_i[Last]``. ``hold_i`` and the clean request gate only its valid
       bit: one that rises in the select's cycle cancels the walker lookup. The LSU lookup of
       a selected slot is not sent (displaced). Every pipe's LSU lookup that is sent has its
       PA[11:3] registered, and the lock state (held, or the walker's write in DC1..DC3) with
       the locked doubleword's PA[11:3].
DC1    ``dc_ppn_o[Last]`` is the walker's page when its lookup is in DC1. Conflict: an LSU
       lookup whose registered PA[11:3] equals the registered locked one while the lock was
       effective in its AG cycle (nine-bit compare of registers, into a register).
DC2    A conflicting LSU lookup is killed (``dc_kill_o``: no allocation, no drain, AMO or SC
       write, no reservation) and answered ``DcConflict``; a displaced one is answered
       ``DcConflict`` (the cache has no lookup for it). The walker's own DC2 response goes to
       its slot, not to the LSU.
=====  ======================================================================================

The rule stays that of "Line holds": no LSU lookup of the locked doubleword is performed while the
lock is held or its write is in DC1..DC3. A killed lookup still reads the arrays: its single-bit
correction may scrub the word with the corrected value it read (no scrub is done for a word
rewritten since it was read, and a write has the DC3 port first), a tag-parity or double-bit error
it finds is reported and handled as for any lookup, and it takes its data bank like any lookup.
Cost: every walker lookup displaces the LSU lookup of its AG slot (at most one replay per walker
lookup sent); a walker lookup does not wait for an idle slot. Checked by ``a_locked_dw_refused`` (an
LSU lookup of the locked doubleword, compared on its full physical address with the page from DC1,
is killed and answered ``DcConflict``), ``a_lsu_answered`` (every LSU lookup is answered in DC2),
``a_sel_ready`` (the select names a slot ready to send) and the unit bench's ``dc_*_ad_lsu``.

What the unit tests must show
-----------------------------

* hit, miss with refill (WRAP, critical chunk first, early restart), merge of same-line
  misses, eviction of a dirty line with write-back data and address from a reference memory;
* two loads per cycle on different banks, conflict report on a blocked way and on a same-bank
  different-set pair;
* drain writes of consecutive stores to one word (bypass), write-allocate on a store miss;
* MSHR and WBB exhaustion with ``DcNoMshr`` and later progress; refill with randomized
  latency, back-pressure and interleaved beats; refill SLVERR gives poisoned lines;
* single-bit errors corrected with an event and scrubbed; double-bit errors in a clean line
  dropped and refetched; in dirty data ``ecc_err`` on the load, kept poisoned by a partial
  store, and an uncontained event on a write-back; tag parity errors dropping the way, with
  ``ecc_err`` when a dirty line was lost and no write-back through the bad tag; the injection
  hooks (one and two data bits, a tag bit) firing once;
* device load and store, error responses, ``bus_err_irq_o`` on write-back errors and stores
  into poisoned lines only;
* LR reservation, SC success and failure (other address, no reservation, evicted line, line
  invalidated by a snoop), the clean sweep leaving no dirty line and memory equal to the cache;
* snoops, random against the reference model and directed: every response (hit, dirty,
  error, order, time-out), the memory image at each Clean or CleanInvalidate response, one
  ``snoop_inv_o`` per invalidating snoop, no later hit on an invalidated line without a new
  refill, Invalidate on lines that the L2 model rewrites, and counted cases: lines being
  refilled, in the write-back path, LR-reserved, dirty, during a clean sweep, under an AMO
  window;
* line holds: a snoop of a line under an open AMO window or A/D lock is answered after the
  hold's write (a Clean or CleanInvalidate response finds the AMO's or the A/D update's value
  in the memory image; an Invalidate never falls between the read and the write); a snoop
  accepted in the grant cycle waits for the hold; an AMO or A/D update started while a snoop
  is open starts its read only after that snoop's response; the waiting times stay within
  the bounds above;
* no walker lookup in DC1..DC3 between the first and the last pass of an AMO, LR or SC at the
  head;
* one write per cycle: a drain on pipe 0 in the DC2 cycle of a write with a DC1 hit on the
  last pipe answers ``DcConflict`` and its replay is performed (the memory image keeps both
  stores); a write in the DC2 cycle of a tag-parity drop of its way by the other pipe or the
  snoop answers ``DcConflict`` and is performed by its replay after the refetch; a drop in the
  DC3 cycle of a write into the failed way is an uncorrected event;
* snoops during a long clean sweep (hundreds of dirty lines, late B responses): a snoop of an
  absent, a clean and a dirty line each answered while the sweep runs, within its latency bound
  plus one sweep step, and the sweep still finishes with memory equal to the reference;
* snoop ordering against write-backs: a snoop of a line whose write-back (sweep ended early, or
  eviction) is still waiting for its B is answered only after that B, with
  ``dirty`` only for dirty data in the tags; two write-backs of one line reach the AXI model one
  after the other, in data order; one tag-parity event per snoop while SnpAct waits for a
  write-back buffer entry; a snoop needing an entry under steady dirty evictions has it within
  the bound of "Ordering";
* the walker port: a compare-and-set whose write step misses or conflicts reads and compares
  again before it writes; LSU stores and loads of the locked doubleword on every pipe in every
  cycle of compare-and-set traffic are never performed under the lock (every store answered
  ``DcHit`` kept, every load's value, every walker answer), and lookups of its page offset in
  another page are refused too;
* the poison code: a poisoned word and each of its 72 single flips decode as double-bit
  errors;
* writes into a poisoned line (refill SLVERR, DECERR, time-out): a drain or AMO write is not
  performed, the line is never written back, ``bus_err_irq_o`` pulses once per write that
  was not killed, an SC fails, and loads of the line take the precise access fault; the
  memory image keeps memory's bytes of that line.

What is built
-------------

Built: arrays, lookup pipes, MSHRs with merging and early restart, refill, victim readout,
write-back buffer, device port, pseudo-LRU, SECDED correction, scrubbing and containment of
double-bit and tag-parity errors, poisoning on refill errors (no write merged into a poisoned
line) and of double-bit words under partial writes, the error-event arbiter, the injection
hooks, the LR/SC reservation, the clean sweep for FENCE.I, the snoop channel, and the line
holds (AMO window and A/D lock) with the walker hold by the head sequencer. The cache runs in
the top-level tests of ``dv/tests/top.list`` and in its unit testbench ``dv/unit/dcache``
(reference model of the memory image, random loads, drains, LR/SC, snoops, clean sweeps,
device operations and bus errors, both configurations). The unit testbench instantiates
``elm_dcache`` with the walker port between its LSU model and the cache, as ``elm_core`` does
(walker reads and compare-and-sets, the A/D lock and its grant: ``dc_*_ad_snoop``,
``dc_*_ad_lsu``, ``dc_*_lock_refill_snoop``), but without a head sequencer: it drives
``amo_window_i`` itself, so the walker hold by the head sequencer runs in the top-level tests
only.
