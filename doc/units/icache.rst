L1 instruction cache (elm_icache)
=================================

Top module ``elm_icache`` (``rtl/icache``). Read-only, virtually indexed and physically tagged,
64-byte lines, one fetch window per access (``Cfg.fetch_bytes``: two 16-byte halves in
Application, one in Management; the window aligned to its size that holds the request address),
answer two cycles after an accepted request. It instantiates ``elm_pmp`` (``rtl/mmu``) for the
fetch PMP of each 4-byte granule of the window.

.. contents::
   :local:

Structures
----------

=============================  ===========================  ===========================
Structure                      Application (32 KiB, 4-way)  Management (8 KiB, 2-way)
=============================  ===========================  ===========================
Sets                           128                          64
Data RAM, one per way          512 x 168 (elm_ram_1p)       256 x 168 (elm_ram_1p)
Tag RAM, one per way           128 x 46 (elm_ram_1p)        64 x 46 (elm_ram_1p)
ASAP7 macros per tag RAM       1 fakeram7_128x64            2 fakeram_32x46
Data bank (two per way)        256 x 168: 3 fakeram_256x64  128 x 168: 3 fakeram7_128x64
Valid bits                     128 x 4 flops                64 x 2 flops
Way predictor                  128 x 2 flops                64 x 1 flops
Miss entries (MSHR)            2 (``Cfg.icache_misses``)    2
=============================  ===========================  ===========================

The tag RAMs are marked as RAM macros (``ForceMacro``) in every configuration: read on every
fetch and probe, a 64 x 46 array in flops costs a write mux and a read mux tree per bit (the
Management tags were 5,888 flops). The data RAMs are above the wrapper's flop limit anyway.
The valid bits stay flops (a flash invalidate clears them in one cycle) and so does the way
predictor (read before the tag RAM address is known, 0.5 ns flop read in F0).

Data banks: bank 0 holds the even blocks of every line (blocks 0 and 2), bank 1 the odd ones
(after the even/odd banks of "Organization of the Motorola 88110 Superscalar RISC
Microprocessor", section "Instruction cache"). A window starts in block *b* = the address's
block with bit 0 cleared in Application (32-byte windows), the address's block in Management.
It reads block *b* (half 0) and, in Application, block *b* + 1 (half 1) from the other bank in
the same cycle, both in the predicted way: bank 0 at ``{set, (b+1)[1]}``, bank 1 at
``{set, b[1]}``. In Management only half 0 is read.

Data word (one 16-byte block of a line; address ``{set, block[1]}`` in its bank), 168 bits:
128 data bits at [127:0], 32 predecode bits at [159:128] (per 16-bit parcel: ``is32`` and
``cf_kind``), 8 parity bits at [167:160]. The protected word *w* (0 to 3) is data bits
[32w+31:32w] with the predecode bits of its two parcels [128+8w+7:128+8w]. Its parity is
interleaved two ways: bit [160+2w+g] (g = 0, 1) is the even parity of the bits of word *w* whose
position in the stored word has the evenness *g*, and it sits at a position of that evenness
itself. So every group holds every other bit of its word, with its check bit in the same
alternation.

Tag word, 46 bits: physical address bits [55:12] (the whole page number, 44 bits, so the tag is
correct whatever index bits come from the virtual address) at [43:0], the even parity of the
tag bits at even positions at [44] and of the odd positions at [45].

Detection (positions over the stored word, as the injection hook counts them): every single
flipped bit; every two flipped bits that are adjacent, or at an odd distance, or in two
different protected words (for the data word: two different 32-bit words or their predecode),
in both the data and the tag word. Not detected: two flipped bits of one protected word (or of
the tag word) at an even distance, for example bits 0 and 2 of the stored data word. The
syndrome names the protected word (``[3:0]``) or the tag (``[4]``), as before interleaving.

Fault state: the line address of a failed demand refill is kept per miss entry (one register
per MSHR), so two failed lines are both reported; each is cleared by the lookup that answers
its fault.

Predecode at refill, per parcel, as if an instruction started there: ``is32`` is
``bits[1:0] == 2'b11``; ``cf_kind`` is CfCond for BRANCH, C.BEQZ, C.BNEZ; CfJump for C.J and
JAL with rd not x1/x5; CfCallRet (pop, then push) for JALR with rd and rs1 two different link
registers and C.JALR with rs1 x5; CfCall for the other JAL/JALR with rd x1/x5 and C.JALR;
CfReturn for JALR with rd x0 and rs1 x1/x5 and C.JR with rs1 x1/x5; CfIndirect for other JALR
and C.JR. For a 32-bit instruction starting in the last parcel of a block, rs1 is incomplete;
the front end recomputes that instruction's kind from the assembled bits (same rule), both
inside a 32-byte window and across a window end.

Pipeline
--------

======  ===================================================================================
Cycle   Work (2.5 ns each)
======  ===================================================================================
F0      request accepted (``req_i.valid && ready_o``). Way predictor (flops) read with the
        set index; tag RAMs of all ways and the data RAM of the predicted way only are
        enabled, address ``{set, block}``.
F1      RAM data about 0.22 ns after the edge; tag compare of every way (44 bits), tag and
        data parity of both halves (two 20-bit XOR trees per protected word, 0.4 ns),
        valid bits, memory-region check, MSHR address compare; miss or way mispredict
        decided; half 1 present when its block is valid in the hit way (a line being
        refilled: when its block has been written); fetch PMP of every 4-byte granule of the
        window (``elm_pmp``, one per granule, after the micro-TLB's physical page at about
        0.4 ns: about 1.8 ns); response registered.
F2      ``rsp_o`` from registers (no logic between the flops and the port).
======  ===================================================================================

Way prediction: the tag RAMs are small and all are read on every access; only one 168-bit
data RAM is read per access (a quarter of the data-array read energy in the Application
configuration, half in Management). When the hit way is not the predicted way the response
is ``hit = 0`` (no miss, no bus access) and the predictor entry of the set is rewritten;
the front end's retry two cycles later hits. The alternative (all data ways read, late
select) costs four data reads per access and a 4:1 mux of 160 bits after the tag compare.

Responses: ``hit = 1`` with data and predecode, or ``hit = 1, fault = 1`` (page fault or
access fault of the micro-TLB lookup, which checks the parcel at the request address; fetch
address outside ``Cfg.mem_base``/``Cfg.mem_size``; or the line's refill answered
SLVERR/DECERR), or ``hit = 0`` (miss, way mispredict, parity error, or miss entries busy:
the front end retries). With every response, ``rsp_pmp_fault_o`` (from registers) has a bit per
4-byte granule of the window: set when the fetch PMP check of that granule fails (effective
privilege of fetch, ``mmu_ctrl_i``); bits beyond the window are zero. The front end uses it
per instruction (``doc/units/frontend.rst``, "Fetch faults per instruction"). ``kill_i`` in cycle *c* drops the request in F1, so no response
appears in *c* + 1; the response presented in *c* itself is the front end's to ignore.

Misses and refill
-----------------

A miss in F1 (not killed, in the memory region, no parity error) allocates a free MSHR
unless an MSHR already holds the line. The MSHR records the physical line address, the
victim way (an invalid way first, otherwise a round-robin counter; never the way of another
MSHR of the same set) and issues one AR: ``len = 3``, ``size = 16 bytes``, WRAP, starting at
the missing block (critical block first), ``id`` = MSHR index, ``cache`` = write-back,
``prot`` = instruction, secure, privileged. R beats are registered, then written into the data RAM
of the victim way in the next cycle, with predecode and parity computed on the way. In
that write cycle ``ready_o`` is low (one-port RAM). The first beat clears the victim's valid
bit and points the way predictor at the victim way; each written block is marked in the
MSHR's block mask, and a lookup of a block already written hits (the critical block is
therefore usable two cycles after its beat arrives, before the line is complete). The last
beat writes the tag and sets the valid bit. A beat with SLVERR/DECERR ends the line without
installing it; for a demand miss the line address is kept in its entry's fault register and the next
lookup of that line answers ``fault = 1`` (then the register is cleared).

Next-line prefetch: a demand miss to line *L*, and a demand hit to a line that a prefetch
installed (a flop per set and way, set when a prefetch refill completes, cleared on the first
demand hit), queue a probe of *L* + 1 when *L* + 1 is in the same 4 KiB page and in the memory
region. The probe reads the tag RAMs in a cycle without a fetch request (``ready_o`` does not
depend on it, so a queued probe never blocks fetch) and, if the line is absent and not
pending, allocates a free MSHR. A newer probe replaces a queued one. A prefetch refill that
fails installs nothing and records no fault.

Hazards
-------

- Refill write versus fetch read of the one-port RAMs: the refill wins, ``ready_o`` low.
- While a miss is outstanding the front end retries its address every two cycles; each retry
  reads the tags and one data way (the power cost of keeping the retry loop simple).
- Probe versus refill tag write: the refill wins; the probe waits.
- Two MSHRs for one set: distinct victim ways. Same line twice: the second miss finds the
  MSHR and does not allocate.
- Parity error in a valid way's tag, or in the data of the hit way: response ``hit = 0``,
  that way's valid bit cleared, one ``err_o`` event (``uncorrectable = 0``, ``addr`` = line
  address, ``syndrome``: [3:0] the protected data words with a failing group, [4] a failing
  tag group); the retry misses and refetches the line.
- FENCE.I (``invalidate_i``, a one-cycle event from a register, in the cycle of the
  ``commit_redirect`` that refetches the next instruction). From that cycle on, until the
  flash invalidate: ``ready_o`` is low (the request of the ``invalidate_i`` cycle itself is
  not accepted, since it would read a line about to be cleared), no MSHR is allocated (neither
  a demand miss nor a probe; the queued probe is dropped), and the lookup in F1 in the
  ``invalidate_i`` cycle answers ``hit = 0``. Refills already in flight finish and write their
  beats; once every MSHR and the beat register are idle and F1 is empty, all valid bits are
  cleared in one cycle (flash invalidate), with the fault registers. So every store of
  instruction bytes in the cache (lines, a partly written line, the R beat register) is
  cleared, and the first lookup after the invalidate misses and reads memory. The response
  register presented in the ``invalidate_i`` cycle holds an older lookup; the front end
  does not use it (commit redirect cycle).
- Aliases: in the Application configuration a way is 8 KiB, so index bit 12 is virtual. A
  read-only cache tolerates a line held under two indices (both copies are clean and equal);
  FENCE.I clears both.

Translation hook
----------------

The instruction micro-TLB is looked up in F0 for every accepted fetch, for one 16-bit parcel at
the request address (``size`` = 1): the parcel the front end needs first, so the lookup's
PMP check never faults a parcel before it. Its physical page is compared with the tags in F1
and drives the per-granule PMP checks; its fault is the response's.

What the unit tests must show
-----------------------------

Hit after refill with the right data for every block of a line, both halves, and both
configurations;
critical-block-first order and early hit on a partially filled line; two outstanding misses
with interleaved R beats of both IDs; way mispredict costs one ``hit = 0`` and no AR; SLVERR
and DECERR become ``fault = 1`` and the line is not installed; out-of-region fetch faults
without a bus access; ``kill_i`` suppresses exactly the F1 response; a flipped tag or data
bit (``flip_bit``) gives one ``err_o`` event and a refetch with correct data; FENCE.I
invalidates every line, including one being refilled; next-line prefetch issues one AR for
*L* + 1 and none across a page; a request in the cycle of ``invalidate_i`` is not accepted
and the first fetch after FENCE.I returns the modified bytes.

Built and not built
-------------------

Built: everything above, and the instruction micro-TLB lookup of ``doc/units/mmu.rst`` (F0,
tags compared with the physical page in F1). Not built: prefetch of more than one
line; AXI ``r_ready`` is always high (the cache never back-pressures the R channel).
