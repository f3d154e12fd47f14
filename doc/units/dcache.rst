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

=================================  ======================================================
File                               Content
=================================  ======================================================
``rtl/dcache/elm_dcache.sv``       top: arrays, per-pipe lookup (AG/DC1/DC2), drain write
                                   (DC3), pseudo-LRU, valid/dirty/poison bits, err_o
``rtl/dcache/elm_dcache_mshr.sv``  MSHR file and the refill AXI port
``rtl/dcache/elm_dcache_wbb.sv``   write-back buffer and the write-back AXI port
``rtl/dcache/elm_dcache_dev.sv``   device AXI port (one single-beat access at a time)
``rtl/dcache/dcache.f``            file list
=================================  ======================================================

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
Stage  Work
=====  ==============================================================================
AG     ``dc_req_i[p]``: bank and way port arbitration; tag read of all ways from the
       pipe's copy; data read of bank PA[5:3] in all ways. A port taken by a higher
       priority user marks the way blocked for this request.
DC1    tag compare and parity check per way (44-bit compare, 0.22 ns after the clock
       edge plus about 0.5 ns), valid bits, MSHR address compare with the snapshot of
       refill chunks written, victim choice (invalid way, else pseudo-LRU, skipping ways
       reserved by MSHRs), then the hit way selects its 72-bit code (one-hot AND-OR),
       about 1.3 ns in total. Registered: code, hit, way, victim, conflict.
DC2    SECDED correction of the selected code (about 0.7 ns), ``dc_rsp_o[p]``; miss
       handling (merge into a matching MSHR or allocate one); pseudo-LRU update; for a
       store drain, byte merge and SECDED encoding into the DC3 register.
DC3    store drain write of one (bank, way) macro; dirty bit set.
=====  ==============================================================================

Port priority on each data macro: drain write (DC3) > refill beat > victim readout > lookup
read. ``DcConflict`` (replay at once) is reported for: a lookup whose hit way's data port was
taken; a second pipe reading the same bank at a different set (the lower pipe owns the bank);
a lookup that finds no hit in the cycle a refill completes, because that way's tag port was
being written and its tag is unknown (a lookup of the completing line itself hits); a miss
whose MSHR, seen in DC1, finished before DC2; and a write (drain, AMO, SC) whose DC1 hit is the
victim of the allocation made in the previous cycle: its valid bit was still set in the DC1
compare, and writing it would put the store into a line that has left the cache (a clean victim
is not written back). Two loads per cycle to different banks (or to the same set and bank)
never conflict; loads to consecutive words of a stream go to different banks.

Drain pipelining: a drain's word may be written by the drain one or two passes ahead of it
after it was read; the DC2 merge takes the word from the DC3 register or from the register of
the word written one cycle earlier when set, way and bank match. A drain three passes apart
conflicts on the macro port and retries.

Responses
---------

``dc_rsp_o[p].status`` in DC2: ``DcHit`` (data valid, corrected), ``DcMiss`` (wait for MSHR
``mshr_idx``: allocated now, merged, or the MSHR that reserved the chosen victim),
``DcNoMshr`` (no MSHR or WBB entry: wait for ``dc_status_o.mshr_avail``) or ``DcConflict``
(replay at once). A hit through an MSHR (the chunk already refilled, the line not yet valid)
is a hit for a load; a write (drain, AMO, SC) gets ``DcMiss`` on that MSHR and waits until it
is free, because the last refill beat marks the line clean. ``dc_kill_i[p]`` in DC2 suppresses
allocation and the drain write.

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
                  any beat had SLVERR/DECERR, pseudo-LRU points away from the way; free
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
``WbbFull``   data captured; one entry at a time, lowest index first, sends AW (ID =
              entry index, INCR, 4 x 16 bytes), then its four W beats, each decoded by
              two SECDED decoders
``WbbResp``   waiting for B; SLVERR/DECERR pulses ``bus_err_irq_o``; then free
============  =======================================================================

Protection
----------

* Data: SECDED (72,64) per word. A single-bit error is corrected on every read (load, drain,
  write-back) and reported on ``err_o`` (``uncorrectable = 0``, syndrome, physical address);
  the stored word is not rewritten (scrubbing is not built). A double-bit error is reported
  with ``uncorrectable = 1``; a load completes with ``ExcHardwareError``. Recovery (refetch of
  a clean line, containment of dirty data) comes with the safety unit.
* Tags: even parity over the 44 tag bits. A parity error makes that way miss for the lookup
  and is reported (``uncorrectable`` when the way is dirty).
* One ``err_o`` event per cycle: pipe 0, pipe 1, write-back decode, in that order (others of
  the same cycle are dropped; they recur on the next read).

Device port
-----------

One access at a time from ``dev_req_i`` (valid/ready): a load is one AR (``len`` 0, ``size``
from the access, ``AxCACHE`` device), a store one AW and one W beat (data and strobes on the
16-byte lane of the address). ``dev_rsp_o`` returns the read data or the B outcome with
``err`` for SLVERR/DECERR. Device stores are non-posted: the LSU waits for the B response at the
ROB head and turns an error into a precise store access fault, so only write-back errors pulse
``bus_err_irq_o``.

LR/SC reservation
-----------------

``DcOpLr`` is a load that, on a hit, sets the reservation: valid bit, the physical address of
the LR and the way of its line. ``DcOpSc`` is a write that is performed only when the
reservation is valid, holds the same address and the line hits; otherwise it answers ``DcHit``
with ``sc_fail`` and writes and allocates nothing. Every SC that reaches DC2 without a port
conflict clears the reservation. An allocation that evicts the reserved way clears it too: a
line that left the cache can no longer be watched (the snoops that will clear it on another
hart's write are not built). The reservation set is the addressed bytes, as the reference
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

Snoops
------

Not built: ``snoop_rsp_o.req_ready`` is tied low, so the L2 never gets a request accepted. The
plan: a snoop takes a lookup slot of the last pipe, compares with the MSHRs (a snoop on a line
being refilled waits for the refill), the WBB (answered from the WBB) and the SQ drain, and
writes back dirty data through the WBB before the response.

What the unit tests must show
-----------------------------

* hit, miss with refill (WRAP, critical chunk first, early restart), merge of same-line
  misses, eviction of a dirty line with write-back data and address from a reference memory;
* two loads per cycle on different banks, conflict report on a blocked way and on a same-bank
  different-set pair;
* drain writes of consecutive stores to one word (bypass), write-allocate on a store miss;
* MSHR and WBB exhaustion with ``DcNoMshr`` and later progress; refill with randomized
  latency, back-pressure and interleaved beats; refill SLVERR gives poisoned lines;
* single-bit errors injected with ``flip_bit`` corrected with an ``err_o`` event, double-bit
  errors reported uncorrectable, tag parity error reported;
* device load and store, error responses, ``bus_err_irq_o`` on write-back errors only;
* LR reservation, SC success and failure (other address, no reservation, evicted line), the
  clean sweep leaving no dirty line and memory equal to the cache.

What is built
-------------

Built: arrays, lookup pipes, MSHRs with merging and early restart, refill, victim readout,
write-back buffer, device port, pseudo-LRU, SECDED correction and reporting, tag parity,
poisoning on refill errors, the LR/SC reservation, the clean sweep for FENCE.I.

Not built yet: snoops, scrubbing of corrected words, recovery of double-bit errors, the
fault-injection CSR hooks. The cache runs in the top-level tests of ``dv/tests/top.list``
(``make test``) and in its unit testbench ``dv/unit/dcache`` (reference model of the memory
image, random loads, drains, LR/SC, clean sweeps, device operations and bus errors, both
configurations).
