Front end (elm_frontend)
========================

Top module ``elm_frontend`` (``rtl/frontend``): next-PC selection, branch prediction (gshare,
BTB, return stack), RVC realignment, the resume buffer and the fetch queue. The I-cache is
``elm_icache`` (see its document); decompression is done in decode.

.. contents::
   :local:

Structures
----------

Both configurations have the same predictor sizes; only the packet width differs
(``Cfg.fetch_width`` = 4 in Application, 2 in Management).

======================  ==========================================================================
Structure               Organisation
======================  ==========================================================================
gshare                  4096 two-bit counters in two banks of 256 rows x 16 bits (elm_ram_1p).
                        A row holds the 8 counters of one fetch block. Index bits
                        ``{row, col} = {pc[12:4], pc[3:1]} ^ ghist[11:0]``; ``row[0]`` is the bank.
BTB                     512 entries in two banks of 256 x 62 (elm_ram_1p each): valid, tag
                        ``pc[27:12]``, parcel offset of the branch in its block (3), kind
                        (cf_kind_e), target (39 bits, sign-extended). The two banks are the two
                        ways of a set at index ``pc[11:4]``: the bank is not a function of the
                        address. A fetch block reads both entries and a slot uses the entry whose
                        offset equals its parcel. The bank a branch is written into is chosen
                        at training (see below), so any two branches of one block, at any two
                        parcels, are both kept; a branch at a third parcel offset of the same
                        index replaces one of them.
BTB bank table          Flops beside the BTB RAMs, 256 indices x 2 banks x 4 bits: entry
                        written since reset, and its parcel offset. Reset to not written.
Return stack            16 x 64 flops, pointer to the top entry, a valid bit per entry.
Global history          12 bits (``Cfg.gshare_entries`` = 4096).
Block buffer            3 cache responses with their BTB and gshare reads (flops), between the
                        cache response and the F2 logic; bypassed when empty.
Resume buffer           ``Cfg.resume_packets`` (4) entries of one fetch block each (flops).
Fetch queue             ``Cfg.fetch_queue_entries`` (8) packets (elm_fifo, flops): per packet
                        the first PC, per slot raw bits, ``is_rvc``, ``cf_kind`` and
                        ``bp_meta.ghist``; prediction, fault and return-stack state once per
                        packet (only its last slot can be taken, a call or a return).
======================  ==========================================================================

Pipeline
--------

======  ===================================================================================
Cycle   Work (2.5 ns each)
======  ===================================================================================
F0      next PC: ``commit_redirect`` > ``br_redirect`` (or resume-buffer hit) > F2 redirect
        (predicted taken, miss retry) > sequential block. Request to the I-cache; BTB read;
        gshare bank read at ``row ^ ghist`` with the history after this cycle's update.
F1      I-cache SRAM; BTB tag compare; gshare row registered.
F2      cache response (registered in the cache) or block-buffer head; instruction
        boundaries from predecode ``is32`` starting at the fetch offset; up to
        ``fetch_width`` instructions; direction (counter of the branch's parcel) and target
        (BTB, or return stack for returns); first predicted-taken slot ends the packet and
        redirects F0 in the same cycle (two-cycle taken bubble); push into the fetch queue.
FQ      fetch queue; ``fetch_slots_o`` from the queue head (slot PCs are the packet's first
        PC plus the sizes of the earlier slots: short increments).
======  ===================================================================================

Timing: the longest path is the F2 to F0 loop: response flops, 8-step boundary chain
(two gates per parcel), per-slot BTB offset match and counter select, first-taken priority,
target and history mux, next-PC mux, SRAM address (about 1.9 ns planned). ``br_redirect_i``
is assumed to come from a register: its target is compared with the resume entries (64-bit
equality) in the F0 cycle.

Packets and realignment
-----------------------

A packet holds consecutive instructions of one fetch block, slot 0 first. It ends at the
block end, after ``fetch_width`` instructions (the rest of the block is sent next cycle
without a new cache access), at a predicted-taken branch, and after any call or return (so a
packet changes the return stack at most once and all its slots share ``bp_meta``). A 32-bit
instruction starting in parcel 7 leaves its low parcel, PC and prediction pending; it becomes
slot 0 of the packet made from the next block, whatever lies between (a line or a page
boundary, a miss and its retries). Its kind is recomputed from the assembled bits. A fault
response produces one slot with ``fault`` set (``fault_hi`` when the pending low parcel came
from the previous block) and stops fetch until a redirect.

Prediction and repair
---------------------

- Conditional: taken when the BTB has the branch at its parcel and the counter's upper bit is
  set. JAL and indirect: taken when the BTB has them. Return (predecode): taken to the
  return-stack top when that entry has been written since reset. Kinds come from predecode; a
  BTB entry counts only if its kind agrees.
- History: each conditional branch in a packet shifts its predicted direction into ``ghist``.
  ``bp_meta.ghist`` of every slot of a block is the history with which the block's gshare row
  was read; the training index is computed from it, so training hits the counter used.
- ``br_redirect`` (``from_branch``): history = ``{meta.ghist, taken}`` for a conditional,
  ``meta.ghist`` otherwise; return stack pointer and top entry restored from ``bp_meta``, then
  a call pushes ``link`` and a return pops. ``commit_redirect`` wins in the same cycle; it
  repairs only when ``from_branch`` is set.
- The history a block's row is read with is the one after the F2 update of its F0 cycle, so
  the branches of blocks then in F1, in the block buffer or not yet predicted are not in it.
  The index therefore depends on fetch timing; that costs accuracy, not correctness, because
  training uses the same recorded value.
- After reset the BTB banks are swept invalid and the gshare banks to weakly not-taken
  (256 cycles each, in parallel); meanwhile lookups miss, counters read weakly not-taken and
  training is dropped.
- Training from ``bp_update_i``: a conditional enters a 4-entry update queue (dropped when
  full); each update reads its row from the bank that fetch does not use in that cycle, then
  writes the new counter the same way (read-modify-write, one update at a time).
- BTB write: a mispredicted taken branch other than a return is written in the cycle of its
  ``bp_update_i``. The bank is chosen from the bank table at the branch's index, without
  reading the RAMs, in this order: the bank that holds the same parcel offset (the same
  branch, or the branch at that parcel of another block with the same index), a bank not yet
  written, otherwise a round-robin bit (one flop, toggled on each such choice). A parcel
  offset is thus held in at most one bank of an index, and two branches of one block stay
  until a branch at a third offset of that index is written. The write takes its bank's
  port: the block fetched in that cycle sees no hit from that bank. Fetch never stalls for
  training.

Resume buffer
-------------

After "MIPS R10000 Uses Decoupled Architecture", section "Speculative Execution Beyond
Branches". When a conditional branch predicted taken ends a packet and its fetch block has
parcels after it, the block (data, predecode, BTB and gshare reads, fault) is written into the
next entry (round robin) with the fall-through PC as its address. A ``br_redirect`` whose target
equals an entry's address loads that block into the block
buffer in the same cycle and requests the next block from the I-cache, so the first
fall-through packet is in F2 one cycle after the redirect and the next block two cycles after.
An entry is kept until it is used, overwritten by a newer allocation, or cleared by
``commit_redirect``. Only the branch's own block is kept, not the next sequential block.
Instruction bytes change for fetch only at a FENCE.I, which always comes with a
``commit_redirect``, so an entry that matches a ``br_redirect`` holds the current bytes.

Hazards
-------

- Cache responses after a redirect: ``ic_kill_o`` with every redirect drops the F1 request;
  the response arriving in the redirect cycle is not used.
- Block buffer credit: a request is issued only when buffered blocks plus requests in F1 and
  F2 are below 3, so a stalled F2 (fetch queue full, several packets per block) never loses a
  response.
- A miss or way mispredict (``hit = 0``) redirects F0 to the same address; the pending low
  parcel is kept.
- Redirects in the same cycle: ``commit_redirect`` over ``br_redirect`` over F2.
- FENCE.I: the back end raises the I-cache's ``invalidate_i`` (from a register) in the cycle
  of the ``commit_redirect`` to the instruction after the FENCE.I. Every fetch-side copy of
  instruction bytes is then dropped or refetched:

  ==========================  ==============================================================
  Store                       Across ``commit_redirect`` (with or without FENCE.I)
  ==========================  ==============================================================
  I-cache lines               FENCE.I only: flash invalidate once the refills in flight are
                              done, which also clears the lines they wrote (I-cache
                              document).
  F0 request, redirect cycle  With FENCE.I not accepted (``ready_o`` low from the
                              ``invalidate_i`` cycle on); issued again after the
                              invalidate, it misses and refetches.
  F1 request                  Dropped by ``ic_kill_o``; with FENCE.I its lookup also
                              answers ``hit = 0``.
  F2 response register        Not used in the redirect cycle.
  Block buffer                Emptied (every redirect).
  Partly sent F2 block        Dropped (every redirect).
  Pending low parcel          Dropped (every redirect).
  Resume buffer               Cleared (``commit_redirect`` only).
  Fetch queue                 Flushed (every redirect).
  ==========================  ==============================================================

  The first packet after a FENCE.I is therefore made from bytes read from memory after it.

What the unit tests must show
-----------------------------

Program order over straight-line 32-bit code, pure RVC code and mixed code with 32-bit
instructions at every parcel offset, including across a block, a line and a page; packets of
at most ``fetch_width`` slots; taken branch after training redirects in F2; return through the
return stack after call; ``br_redirect`` and ``commit_redirect`` in the same cycle;
mispredict repair of history and return stack; two branches of one block, at any two parcels,
both predicted after training; resume-buffer replay to the fall-through
address without an I-cache request for that block; fetch fault in slot with ``fault_hi``;
new bytes after FENCE.I with modified code (no stale line, block, parcel or packet);
fetch-queue backpressure without loss; both configurations.

Built and not built
-------------------

Built: all of the above. Not built: a second resume block per branch; prediction of more
than one taken branch per cycle; the micro-TLB page-fault path (bare mode).
