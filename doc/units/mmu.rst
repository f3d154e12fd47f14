Memory management unit (elm_mmu, elm_utlb, elm_pmp)
===================================================

The MMU translates Sv39 virtual addresses, checks page permissions and physical memory
protection (PMP), and reports page faults and access faults, as the RISC-V privileged
specification defines them (sections "Supervisor-Level ISA": Sv39, the A and D bits,
SFENCE.VMA, MPRV/SUM/MXR; "Machine-Level ISA": physical memory protection). Its structures
and the protocols with the units that call it are fixed here. All structs between the MMU and
its users are in ``rtl/pkg/elm_mmu_pkg.sv``.

.. contents::
   :local:

Organization
------------

The organization follows "Organization of the Motorola 88110 Superscalar RISC
Microprocessor", section "Address translation facilities": two independent, concurrent,
fully associative translation buffers, one for instruction and one for data addresses,
looked up by content-addressable match in the access cycle, with hardware table walks on a
miss and operations to invalidate single entries or whole classes of entries. The 88110 maps
variable-size blocks with separate block entries; here every entry carries its page size
(4 KiB, 2 MiB or 1 GiB), so superpages share the same entries. Behind the two first-level
buffers (the micro-TLBs) sits a shared second level: a set-associative L2 TLB, a walk cache
of non-leaf entries and the walkers.

::

   I-cache F0/F1                 LSU AG (one port per address pipe)
        |                                  |
   +----|----------------------------------|---------------------------+
   | elm_mmu                               |                           |
   | +--v-------+ miss req / refill  +-----v----+                      |
   | | elm_utlb |<------------+ +--->| elm_utlb |  each with elm_pmp   |
   | | (insn)   |             | |    | (data)   |  per lookup port     |
   | +----------+         +---v-v--------------------------------+     |
   |                      | elm_mmu_l2: request arbiter, sfence  |     |
   |                      |  elm_mmu_l2tlb (elm_ram_1p per way)  |     |
   |                      |  elm_mmu_walk_cache (flops)          |     |
   |                      |  elm_mmu_walker x Cfg.num_walkers    |     |
   |                      |    (elm_pmp per walker)              |     |
   |                      +------------------+-------------------+     |
   +-----------------------------------------|-------------------------+
                                             | walker port (PTE read)
                              elm_dcache_ptw (AG slots of the last pipe's lookup port)
                                             |
                                        elm_dcache

Files
-----

==================================  ==========================================================
File                                Content
==================================  ==========================================================
``rtl/pkg/elm_mmu_pkg.sv``          control struct, SFENCE.VMA request, PMP registers,
                                    lookup, miss, refill and walker-port structs, PTE fields
                                    and the permission function
``rtl/mmu/elm_mmu_prot_pkg.sv``     check code of the MMU arrays (columns, check bits,
                                    syndrome), injection request and mask
``rtl/mmu/elm_pmp.sv``              combinational PMP checker (one per access port)
``rtl/mmu/elm_utlb.sv``             micro-TLB: lookup ports, miss slots, refill
``rtl/mmu/elm_utlb_entries.sv``     micro-TLB entry array: refill write, SFENCE.VMA, check
                                    code, error report, injection
``rtl/mmu/elm_mmu.sv``              top of the unit: both micro-TLBs and the second level
``rtl/mmu/elm_mmu_l2.sv``           second level: request arbiter, SFENCE.VMA sequencing,
                                    refill and walker-port arbitration
``rtl/mmu/elm_mmu_l2tlb.sv``        L2 TLB: RAM ways, valid and global flops, probe
                                    sequence, fill, invalidation, check code, injection
``rtl/mmu/elm_mmu_walk_cache.sv``   walk cache of non-leaf entries
``rtl/mmu/elm_mmu_walker.sv``       one page-table walker
``rtl/mmu/elm_mmu_lq_va.sv``        virtual page numbers of the load-queue entries (the VA of a
                                    replayed load, for its trap value and the retire trace)
``rtl/mmu/mmu.f``                   file list
``rtl/dcache/elm_dcache_ptw.sv``    walker port of the D-cache (page-table reads as load
                                    lookups in AG slots of the last address pipe)
``rtl/commit/elm_csr_pmp.sv``       ``pmpcfg0``, ``pmpcfg2``, ``pmpaddr0..15`` with their write
                                    rules
==================================  ==========================================================

Structures per configuration
----------------------------

==============================  ==========================  ==========================
Structure                       Application                 Management
==============================  ==========================  ==========================
instruction micro-TLB           16 entries, 1 port,         4 entries, 1 port,
                                1 miss slot                 1 miss slot
data micro-TLB                  32 entries, 2 ports,        8 entries, 1 port,
                                2 miss slots                1 miss slot
micro-TLB entry (flops)         valid, VPN 27, ASID 16,     the same
                                global, level 2, PPN 44,
                                R, W, X, U, D (95 bits; A
                                is always set), 7 check
                                bits
L2 TLB                          1024 entries, 4-way,        64 entries, 4-way,
                                256 sets                    16 sets
L2 TLB RAM                      4 x elm_ram_1p 256 x 102    4 x elm_ram_1p 16 x 102
L2 TLB flops                    valid and global,           valid and global,
                                2 x 1024 bits               2 x 64 bits
walk cache (flops)              16 entries of 80 bits       16 entries of 80 bits
                                and 7 check bits            and 7 check bits
walkers                         2                           1
PMP regions                     16                          16
PMP checkers                    1+8 (I) + 2 (D) + 2 walk.   1+4 (I) + 1 (D) + 1 walker
==============================  ==========================  ==========================

Page sizes: level 0 = 4 KiB, level 1 = 2 MiB (megapage), level 2 = 1 GiB (gigapage). ASIDs
are the full 16 bits of ``satp.ASID``.

L2 TLB word (102 bits): VPN (27), ASID (16), global, level (2), PPN (44), R, W, X, U, D and
7 check bits of the code of "Error protection and fault injection" (below). The whole VPN is
stored (the index bits are redundant; keeping them makes one word format for every page size). Valid and global bits are flops, so
SFENCE.VMA of everything or of one ASID clears them in one cycle without a RAM search.

Set index (S = log2 of the sets, at most 9): a page of level L lives in set
``VPN[9L + S - 1 : 9L]``. A lookup probes the three sets of a VPN, one per level. A fill writes
the way the probe found holding a stale copy of the page, else an invalid way of the set, else
the way of a round-robin pointer.

Walk cache entry (flops): valid, kind (pointer read at level 2, to a level-1 table; or read at
level 1, to a level-0 table), VPN[26:9] (a level-2 pointer compares VPN[26:18] only), ASID,
global, PPN of the next table. First invalid entry is replaced, else a round-robin pointer.

Interfaces and timing
---------------------

Control and SFENCE.VMA (from commit and the CSR file)
  ``mmu_ctrl_t`` (levels, from CSR registers): ``priv``, ``satp`` mode (Sv39 or Bare), ASID and
  root PPN, ``mstatus.MPRV``, ``MPP``, ``SUM``, ``MXR``, ``adue`` (hardware A/D update enabled:
  the Svadu behaviour, ``menvcfg.ADUE``; 0 gives the Svade behaviour, a page fault when A or D
  must be set) and ``pmp_csr_t`` (``pmpcfg0..15`` as bytes, ``pmpaddr0..15`` bits [53:0]).
  The CSR file applies the write rules of the specification (a locked entry and the address
  below a locked TOR entry ignore writes; ``W = 1`` with ``R = 0`` reads back ``W = 0``;
  ``NA4`` is kept since the granularity is 4 bytes). Every CSR write is followed by a flush,
  so a change reaches no access older than it.

  ``sfence_req_t``: a one-cycle ``valid`` when SFENCE.VMA retires, with ``rs1_nz``, ``rs2_nz``
  (register numbers not x0), ``vaddr`` (rs1 value) and ``asid`` (rs2[15:0]). The same struct
  goes to both micro-TLBs and elm_mmu.

  Operand path: decode sends SFENCE.VMA to the integer queue as an at-head operation of the
  CSR unit (``FuCsr``, ``at_head``), so it executes in ALU 0 when it is the oldest
  instruction, like a CSR access. ALU 0 makes no CSR access for it (``csr_req_o.valid`` = 0)
  and drives ``sfence_ops_t`` (``valid``, ``vaddr`` = rs1 value, ``asid`` = rs2[15:0]) to
  commit in the same cycle; commit keeps the values, and when the instruction retires (after
  the store queue drained) it takes ``rs1_nz`` and ``rs2_nz`` from the register fields of the
  instruction and drives ``sfence_req_t`` from registers in the next cycle, with the flush.
  Once it has had the head permission it is not interrupted (``doc/units/commit.rst``,
  "Interrupts"), so the values commit keeps are those of the instruction that retires.

  ``menvcfg`` (0x30A, M mode, in ``elm_csr``): FIOM (bit 0) and ADUE (bit 61) are writable and
  reset to 0; the fields of extensions that are not implemented (Zicbom, Zicboz, Svpbmt, Sstc,
  Smcdeleg, pointer masking) read zero. ``mmu_ctrl_t.adue`` is ADUE. ``henvcfg`` belongs to the
  hypervisor extension and is not implemented.

Lookup (requester -> micro-TLB), one port per requester
  Cycle t: ``tlb_lookup_req_t`` (``valid``, ``vaddr`` 64 bits, ``access`` fetch / load /
  store, ``size`` log2 of bytes (0..3; a fetch looks up its first parcel, size 1), ``nonspec``: the access is
  at the ROB head). The VA may arrive late in t (after the address add): t only holds the VPN
  compare of every entry (27-bit equality under the entry's page mask, about 0.5 ns), whose
  one-hot match vector and hit are registered with the VA. A refill that is written at the end
  of t and covers the VPN is compared too and matches as the entry it is written to (an entry
  rewritten or dropped at that edge never matches otherwise), so a requester that looks up
  again in the refill's cycle hits instead of walking again. A data access at the ROB head that
  needs the D bit set finds the fault record of a walk that faulted for it (a PMP fault on the
  PTE) before walking again.

  Cycle t + 1 (both sides, see "Data side as built" below): ``tlb_lookup_rsp_t``
  (``valid``, ``status``, ``pa`` 56 bits, ``cause``, ``slot``), combinational from registers: the physical page number by an AND-OR select of
  the matching entry (about 0.4 ns after the edge), then permission check, PMP check
  (about 1.4 ns more) and status (about 1.9 ns in total). ``kill_i[p]`` in t + 1 drops the
  lookup: no miss slot is allocated and no fault record consumed.

  =================  ======================================================================
  ``status``         Meaning and what the requester does
  =================  ======================================================================
  ``TlbHit``         ``pa`` valid; access allowed
  ``TlbMiss``        a walk for the page is pending in miss slot ``slot``: wait until
                     ``status_o.slot_busy[slot]`` is low, then look up again
  ``TlbMissFull``    no free miss slot: wait until ``status_o.slot_free`` is high, then
                     look up again
  ``TlbNeedHead``    a store hits a page whose D bit is clear, or a data access finds a
                     fault record: repeat the lookup with ``nonspec = 1`` when the
                     access is at the ROB head
  ``TlbFault``       exception ``cause``: page fault or access fault of the access type
                     (instruction, load, store/AMO)
  =================  ======================================================================

  The I-cache looks up in F0 and uses ``pa`` in F1 (its tag compare starts about 0.2 ns
  later than with the registered bare address); the LSU looks up in AG and uses ``pa`` in
  DC1, which moves the D-cache tag compare from the AG-supplied ``dc_req_t.pa`` to a DC1 page
  number (see "Changes in the other units").

Slot levels and pins (data side)
  ``ls_status_o`` (``tlb_status_t``, every cycle, from the slot flops): ``slot_busy[s]`` (Request
  or Walk) and ``slot_free`` (see "Micro-TLB"). ``ls_wait_i[s]`` (from LSU flops): a live load
  waits for the outcome of slot *s* (it was answered ``TlbMiss`` or ``TlbNeedHead`` for that
  slot and has not looked up since); the slot's load record is then kept for it.

Miss request and refill (micro-TLB <-> elm_mmu), one pair per side
  ``utlb_miss_req_t`` valid/ready: ``vpn``, ``access``, effective ``priv``, ``nonspec``,
  ``stale`` (queued across a change of ``satp``: answered Retry), ``slot``. Payload held until
  ready. ``utlb_refill_t`` (one cycle, from elm_mmu registers): ``slot``, ``result`` (``RefillFill`` with ``entry``, ``RefillFault`` with ``cause``,
  ``RefillRetry``: nothing learnt, look up again). Every accepted request gets exactly one
  refill for its slot.

Walker port (elm_mmu -> elm_dcache)
  ``ptw_req_t`` valid/ready: ``op`` (``PtwRead``, ``PtwCas``), ``id`` (walker), ``pa``
  (doubleword-aligned), ``cmp_data``, ``swap_data``. ``ptw_rsp_t`` one cycle: ``id``,
  ``rdata`` (the doubleword read), ``cas_ok``, ``err``. Responses may come in any order; each
  walker has at most one request outstanding, and ``elm_dcache_ptw`` holds one request slot per
  walker (``Cfg.num_walkers``: 2 in the Application configuration, 1 in Management), so a
  walk is accepted while another one waits for its D-cache miss. The request and response
  structs are type parameters of ``elm_dcache_ptw``.

Effective privilege and translation mode
----------------------------------------

Fetch uses ``priv``; loads and stores use ``MPP`` when ``MPRV`` is set, else ``priv``.
Translation is on when ``satp.MODE`` is Sv39 and the effective privilege is not M.

* Translation off: ``pa = vaddr[55:0]``; ``vaddr[63:56]`` nonzero is an access fault.
* Translation on: ``vaddr[63:39]`` not all equal to ``vaddr[38]`` is a page fault.

Permission check of a leaf (function ``elm_mmu_pkg::pte_allows``): fetch needs X, and U = 1
in U mode, U = 0 in S mode (SUM does not apply to fetch); load needs R, or X with MXR; store
and AMO need W; loads and stores in U mode need U = 1, in S mode U = 0 or SUM = 1. LR is a
load; SC and AMOs are stores.

Micro-TLB
---------

``elm_utlb #(Cfg, Entries, NumPorts, NumSlots, IsInsn)``: ``Entries`` fully associative
entries in flops, ``NumPorts`` lookup ports, ``NumSlots`` miss slots.

Lookup outcome in t + 1, in this order:

1. translation off: access fault for ``vaddr[63:56] != 0``, else PMP check -> ``TlbHit`` or
   access fault;
2. non-canonical VA: page fault;
3. an entry matches (valid, VPN under its page mask, ASID equal or global): permission fail
   -> page fault; a store with D = 0 -> ``TlbNeedHead`` (``nonspec = 0``), a miss that asks
   for the D update (``nonspec = 1``), or a page fault (``adue = 0``); else PMP -> ``TlbHit``
   or access fault;
4. a fault record of a miss slot matches (VPN and access type): ``TlbFault`` with its cause;
   the record is consumed. On the data side only a lookup with ``nonspec = 1`` (the access is
   at the ROB head) takes the record; any other data lookup answers ``TlbNeedHead``, so that a
   younger access to the same page, which may be squashed, cannot consume the fault that the
   head needs;
5. a pending miss slot has the VPN: ``TlbMiss`` with that slot (misses merge);
6. a miss slot is free (Idle first, else a fault record is reclaimed; on the data side by a
   lookup with ``nonspec = 1``, or by any lookup when the record is a load's and no live load
   waits for the slot, ``ls_wait_i[slot]`` low): ``TlbMiss`` with the new slot; else
   ``TlbMissFull``. Two ports missing on one VPN in the same cycle share one slot. A store's
   record is reclaimed only from the ROB head: the store completes with refetch and comes back
   from there for it.

The response's ``slot`` names the allocated or merged slot of a miss, and the record's slot of
a ``TlbNeedHead`` answered from a fault record (the LSU's load waits there for the ROB head and
pins the slot with ``ls_wait_i``).

Miss slot states: Idle, Request (waits for ``miss_ready_i``), Walk (accepted), Fault (holds
a fault record). The lowest slot in Request is offered to elm_mmu. On a refill for slot *s*:
Fill writes the entry and frees the slot; Fault stores the record; Retry frees the slot.
``status_o.slot_busy`` is high in Request and Walk. ``status_o.slot_free`` is high when a slot
is Idle or holds a record that any lookup may reclaim (the instruction side: every record; the
data side: a load's record whose slot no live load waits for); a lookup at the ROB head may in
addition reclaim every record, that is take any slot that is not busy. An assertion
(``a_full_no_usable``) checks that ``TlbMissFull`` is answered only when no slot is Idle,
reclaimable by that lookup, or taken by a lower port in the same cycle.

Refill write: every valid entry whose range overlaps the new entry (same ASID or either
global, VPN equal under the larger page mask) is invalidated and the new entry takes the first
of them, else the first invalid entry, else the round-robin victim. So no two valid entries
ever match one address, and the AND-OR select of the lookup is exact (an assertion checks
that the match vector is one-hot or zero).

``flush_i`` (the context flush of commit: every flush except the refetch of the head): fault
records are dropped; slots in Request or Walk are marked orphan: their Fill is still written
(the translation is valid for the ASID it carries), their Fault is dropped. Lookups continue.

PMP checker
-----------

``elm_pmp #(Cfg)``: combinational; ``addr`` (56-bit physical), ``size`` (log2 bytes, 0..4,
naturally aligned), ``access``, ``priv`` (effective), the PMP registers -> ``allowed``.
Granularity 4 bytes (G = 0). The access covers one to four 4-byte granules of one aligned
16-byte block. Per region:

* OFF never matches; TOR matches ``pmpaddr[i-1] <= a < pmpaddr[i]`` (0 for region 0);
  NA4 matches the 4-byte granule ``pmpaddr[i]``; NAPOT matches the block given by the
  trailing ones of ``pmpaddr[i]``.
* Each boundary value is compared once with the upper address bits [55:4] (greater, equal)
  and the result is refined per granule by its two low bits; TOR region i uses boundaries
  i - 1 and i.

The lowest-numbered region matching any byte decides: if it does not match every byte, the
access fails; else M mode succeeds unless L is set, and then like S and U needs R, W or X for
load, store or fetch. No matching region: M mode succeeds, S and U fail (16 regions are
implemented). A fetch lookup checks the parcel at the fetch address; the I-cache checks every
4-byte granule of the window with ``elm_pmp`` instances of its own (``doc/units/icache.rst``);
walker reads are S-mode loads of 8 bytes.

Estimated depth: 52-bit magnitude compare about 0.7 ns, granule refinement and region match
0.2 ns, lowest-region select over 16 regions 0.3 ns, permission 0.2 ns: about 1.4 ns.

L2 TLB, walk cache and walkers
------------------------------

Request acceptance (elm_mmu): the instruction and data requests are arbitrated round-robin;
one is accepted in a cycle when a walker is idle, the L2 probe sequence is free, no L2 fill is
waiting and no SFENCE.VMA is pending or arriving. The walker captures the request and the
translation context (root PPN, ASID, SUM, MXR, ``adue``) of that cycle.

Translation context: a request can wait in its slot across a CSR write (a slot in Request is
orphaned by the flush, not dropped). The walker checks the context when it accepts a request
and answers ``RefillRetry`` after the probe, without reading a page table and without filling
anything, when

* translation is off for the request's side (``satp.MODE`` = Bare, or the effective privilege
  of that side is M), or
* ``satp`` (mode, ASID or root PPN) changed while the request was queued: elm_mmu compares
  ``ctrl_i`` with a registered copy (one compare for both sides), the micro-TLB marks every
  slot in Request at the change and sends its request with ``stale`` set; the request offered in the cycle of the change keeps its
  payload (held until ready), and elm_mmu_l2 marks it itself (a per-side flag set by the change
  while that side's request waits, and the change cycle itself).

The requester looks up again in the current context (a parked load wakes on its slot no longer
busy; a fetch looks up again). A walk already accepted keeps the context it captured at the
acceptance (root PPN, ASID, SUM, MXR, ``adue``): its entries carry that ASID, so a fill after a
change of ASID never hits in the new context, and only SFENCE.VMA makes it stale. The monitor of
the unit testbench expects ``RefillRetry`` exactly in these cases and after an SFENCE.VMA
(``doc/testplan.rst``, "Micro-TLB miss parking and the MMU's context rules").

Timing: the change detect is an equality compare of 61 bits (mode, ASID, root; CSR flops
against a copy) into the slot flags (micro-TLB) and the per-side flag (elm_mmu_l2); the
acceptance reads the flags (flops) and the compare into the walker's stale register.

Probe sequence (elm_mmu_l2tlb): reads of the level-0, level-1 and level-2 sets in three
consecutive cycles (c, c + 1, c + 2), each compared in the next cycle (4 ways, VPN under the
level mask, level, ASID or global, check code); the result (hit, entry, level, way) is
registered at the end of c + 3. The smallest page that hits wins; a way in error never hits,
and the lowest way in error of the set is cleared and reported on ``err_o`` (recovery by
re-walk; "Error protection and fault injection").

Walker states:

============  =================================================================================
State         Work
============  =================================================================================
Idle          free
Probe         waits for the probe result. A usable hit (the access is allowed, and it is not
              a ``nonspec`` store with D = 0 while ``adue`` is set) refills at once. Otherwise
              the walk cache is searched: a level-1 pointer starts the walk at level 0, a
              level-2 pointer at level 1, else the walk starts at level 2 from ``satp.PPN``
Check         PTE address ``{table PPN, VPN[level], 000}``; main memory only (PMA) and PMP
              (S mode, load, 8 bytes), both registered; a failure ends the walk with an
              access fault of the original access type. A second PMP checker registers the
              S-mode 8-byte store check of the same address, used by Pte: an A/D update of a
              PTE that PMP does not let S mode write ends the walk with an access fault of the
              original access type and writes nothing
Read          ``PtwRead`` to the D-cache; waits for the response
Pte           decodes the registered PTE (below)
Cas           ``PtwCas`` with ``cmp_data`` = the PTE read, ``swap_data`` = it with A (and D)
              set; on ``cas_ok`` = 0 the PTE changed: back to Check at the same level
Fill          writes the L2 TLB (skipped for a refill from the L2 TLB, a fault, or a stale
              walk)
Respond       drives the refill of its side (one refill per side per cycle, lowest walker
              first), then Idle
============  =================================================================================

PTE decode, in the specification's order: V = 0, or R = 0 with W = 1, or any of bits 63..54
set (N, PBMT, reserved: Svnapot and Svpbmt are not implemented) -> page fault. R = 0 and
X = 0 is a pointer: D, A or U set -> page fault; at level 0 -> page fault; else the walk cache
takes the pointer and the walk goes down one level. A leaf: the permission check for the
request, then a superpage with nonzero low PPN bits -> page fault. Then the A/D rule below.
The leaf's global bit is ORed with the global bits of the pointers above it.
``err`` on a walker response (bus error or uncorrectable ECC on the PTE line) ends the walk
with an access fault.

A/D update
  A leaf that allows the access with A = 0, or a store with D = 0: with ``adue = 0`` a page
  fault. With ``adue = 1``: the A bit may be set for a speculative access (the specification
  allows speculative A updates); the D bit only for a store with ``nonspec = 1`` (D updates
  must be exact). A store without ``nonspec`` whose PTE has D = 0 sets only A (if needed) and
  refills with D = 0; its lookup then answers ``TlbNeedHead``. The update is one ``PtwCas``:
  the D-cache compares the doubleword with the PTE the walker read and writes the new value
  only if equal, in one read-modify-write that no store, drain, refill or snoop separates. A
  mismatch (another store changed the PTE) makes the walker read the PTE again and re-decode
  it, so the update always belongs to a PTE that grants the access. The update reaches memory
  before the refill, hence before the access that needed it.

SFENCE.VMA
  In the cycle of ``sfence_i.valid``:

  * micro-TLBs: x0, x0 clears every entry; rs1 only clears the entries that map ``vaddr``
    (any ASID, also global); rs2 only clears non-global entries of the ASID; both clears the
    non-global entries of the ASID that map ``vaddr``. One cycle (CAM compare, flops).
  * L2 TLB: x0, x0 clears every valid bit; rs2 only clears the valid bit of every non-global
    entry (a superset of that ASID's entries: the ASIDs are in the RAM); rs1 given: the three
    sets of ``vaddr`` are probed and the matching ways (ASID equal and not global when rs2 is
    given) are cleared. The probe runs when the probe sequence is free; until it is done no
    request is accepted.
  * walk cache (non-leaf PTEs only): x0, x0 clears every entry; rs2 only clears the entries
    of that ASID that are not global (a pointer reached through a global pointer keeps its
    global bit, as the specification's "accesses to global mappings are not ordered" allows);
    rs1 given: the specification orders only the leaf PTEs of ``vaddr`` (software that changes
    a non-leaf PTE uses rs1 = x0), so nothing would have to be cleared; the entries whose VPN
    tag covers ``vaddr`` (with the ASID condition when rs2 is given) are cleared as well, which
    costs only re-walks of that region.
  * every walk in flight is marked stale.

  Global entries survive an ASID fence in every structure: the micro-TLBs and the walk cache
  compare the global bit, and the L2 TLB's flash clear keeps the ways whose global flop is
  set. The L2 TLB keeps ASIDs only in the RAM, so an ASID fence clears every non-global entry
  of every ASID (a superset that the specification allows; the exact set would need the ASIDs
  in flops or a sweep of every set, see ``doc/known_issues.rst``).

  A stale walk keeps its memory access: a read or a compare-and-set already sent to the
  D-cache completes there (a compare-and-set is atomic, so it either set A on an unchanged PTE
  or found the PTE changed and wrote nothing). Then it stops at its next decision, writes
  nothing into the L2 TLB or the walk cache, and refills its slot with ``RefillRetry``; the
  requester walks again through the cleared structures. A refill presented in the SFENCE.VMA
  cycle is turned into Retry by elm_mmu and ignored as Fill by the micro-TLB. This is the rule
  for "SFENCE.VMA during an A/D update". Commit waits only for the store queue to drain: no
  translation cached before the fence survives it, and no walk that read a PTE before it
  fills anything after it. A compare-and-set of a stale walk can still set an A bit after the
  fence retired; A updates may be speculative, and a PTE store after the fence either comes
  after it or makes it fail.

Walks for squashed accesses
  A walk is never cancelled by a mispredict or flush: it completes and fills the L2 TLB and the
  micro-TLB (the translation belongs to the ASID captured at its start and is valid whoever
  asked). A fault for a squashed requester stays in its slot as a fault record until a lookup
  of the same page and access type consumes it, a flush or SFENCE.VMA drops it, or a new miss
  reclaims the slot (only when no slot is idle; a non-head data miss only when no live load
  waits for the slot, which is the case once the requester is squashed). Walks may be
  speculative; they read only main memory, and their faults become exceptions only through the requester at commit. A D update
  is only made for ``nonspec`` requests, which are never squashed by a branch (the store is at
  the ROB head and the head is not interruptible while it is an incomplete memory operation).

Error protection and fault injection
------------------------------------

Every MMU array is protected: the two micro-TLBs and the walk cache (flops) and the L2 TLB
(RAM). Their content is clean, a copy of the page tables in memory, so every detected error is
recovered by dropping the entry and translating again: the lookup that meets it is a miss, the
entry is invalidated, and the request goes to the second level (the L2 TLB, else a walk), or,
for the walk cache, the walk does not use the pointer. Use case 2 of the requirements ("double-
bit errors in clean state recover by refetch or re-walk"; single-bit errors "leave the trace
identical to Spike and log a corrected record") is met for single- and double-bit errors.

Code
  One check code per entry (not per field group): 7 check bits of a distance-3 code over the
  whole entry (``elm_mmu_prot_pkg``). The code detects every single-bit and every double-bit
  error of the stored word (entry and check bits); it does not correct (the copy in memory
  does). An error of three or more bits in one entry can escape (see "Not built or not
  integrated"). Columns: data bit *i* of the entry (bit 0 = the entry's least significant bit)
  has the column *c(i)* = the (*i* + 1)-th 7-bit value, in increasing order, that has at least
  two bits set (``c(0) = 0x03``, ``c(1) = 0x05``, ``c(2) = 0x06``, ``c(3) = 0x07``,
  ``c(4) = 0x09``, ``c(5) = 0x0A``, ...; 120 such values, so entries up to 120 bits). Check bit
  *j* is the XOR of the data bits whose column has bit *j* set, and has the column ``1 << j``.
  The syndrome is the stored check bits XOR the check bits recomputed from the stored entry:
  zero for a good word; for flipped bits, the XOR of their columns (never zero for one or two
  bits, since the columns are distinct and nonzero).

Stored words (bit positions used by the injection)
  ==============================  =========================================================
  Array                           Stored word, bit 0 first
  ==============================  =========================================================
  instruction and data micro-TLB  ``tlb_entry_t`` in bits 0-94 (D 0, U 1, X 2, W 3, R 4,
  entry; L2 TLB RAM word          PPN 5-48, level 49-50, G 51, ASID 52-67, VPN 68-94), check
                                  bits 0-6 in bits 95-101 (102 bits)
  walk cache entry                PPN of the next table 0-43, G 44, ASID 45-60, VPN[26:9]
                                  key 61-78, kind (pointer to a level-0 table) 79, check
                                  bits 0-6 in bits 80-86 (87 bits)
  ==============================  =========================================================

  The valid bits (and the L2 TLB's global flops, a copy of the RAM's G bit used by the flash
  clear) are control flops outside the code, reset like all control state.

Where the check runs
  * Micro-TLBs and walk cache: every valid entry is checked in every cycle, from its flops (the
    CAM compare of every lookup reads every entry, so every entry is a used read). An entry in
    error matches no lookup in that cycle (its bit of the match vector is forced low); a match
    registered in the previous cycle on an entry found in error in the response cycle answers
    as if no entry had matched (a miss). The refill bypass (a lookup in the refill cycle
    matches the entry being written) is not taken for a refill that is injected, so no lookup
    ever selects a word that has not been checked.
  * L2 TLB: every valid way of every set a probe reads (a lookup probe or the invalidating probe
    of SFENCE.VMA with an address) is checked in the compare cycle; a way in error does not hit
    (the probe goes on, and the walk follows when nothing else hits).

Invalidation and report
  In the cycle an entry is found in error, the lowest entry (micro-TLB, walk cache) or the
  lowest way of the set compared (L2 TLB) in error is invalidated at the end of the cycle and
  reported: ``array_err_t`` from a register, valid in the next cycle, ``uncorrectable`` = 0,
  ``addr`` = the entry index (micro-TLBs, walk cache) or ``set * ways + way`` (L2 TLB; set and
  way as ``{set, way}``), ``syndrome`` = ``{0, syndrome[6:0]}``. Each structure has one copy of
  an entry (the two lookup ports of the Application's data micro-TLB compare the same flops),
  so the invalidation clears every copy; the same page in another structure has its own check
  and stays. Further entries in error in the same cycle stay valid but masked (they never
  match) and are invalidated and reported one per cycle, lowest first (L2 TLB: further ways in
  error of the set stay valid, never hit, and are reported by a later read of the set), so no
  detected error is dropped; one that SFENCE.VMA clears or a refill overwrites before its turn
  is not reported (it was never used). The safety unit queues the events (never drops them): sources 4 (data
  side: 5), 6 and 7 on error ports of their own.

  Severity: corrected, for single- and double-bit errors alike. The entry is clean: the
  translation it held is read again from the page table, the failing word was never used, and
  no architectural state is lost, so the error is corrected in the sense of the requirements
  (recovered with an identical trace). The syndrome of a single-bit error is the column of that
  bit; that of a double-bit error is the XOR of two columns, which may equal the column of a
  third bit, so a record does not always tell the two apart (that would take an eighth check
  bit, which recovery does not need).

Fault injection (``msafeinj`` array IDs 4-7)
  ID 4 the instruction micro-TLB, 5 the data micro-TLB, 6 the L2 TLB, 7 the walk cache. While
  the array's ``inj`` request is armed, the next entry written into that array (the entry the
  hardware chooses for it: the micro-TLB refill's victim, the L2 TLB fill's way, the walk cache
  insert's entry) is stored with the stored-word bits BIT0 and, with DOUBLE, BIT1 inverted,
  after its check bits are computed; positions past the stored word flip nothing. The array
  pulses its fire output in the cycle of that write (the safety unit clears ARM and sets
  FIRED): one-shot. A write that does not happen (a refill presented in the SFENCE.VMA cycle, a
  walk cache insert in that cycle) does not fire. ``msafeinj`` has no entry field (its layout
  and its unused bits, which read zero, are fixed), so the entry is the next one written; the
  record's address names it.

  How software makes the injected entry be written and read (for tests):

  * micro-TLBs: after ``SFENCE.VMA x0, x0`` every entry is invalid and the next refill takes
    entry 0 (the victim is an overlapping entry, else the lowest invalid entry, else the
    round-robin pointer). Arm, then touch a page (data) or jump to a page (fetch) that misses.
    The injected entry is found in error in the cycle after the refill (record within 16
    cycles), the access misses again and refills from the L2 TLB; the trace equals Spike's.
  * L2 TLB: the next L2 fill is the next walk that completes (after ``SFENCE.VMA x0, x0`` all
    ways are invalid, and the fill takes way 0 of its set: the set of a 4 KiB page is
    ``VPN[S-1:0]``, S = 4 in the Management, 8 in the Application configuration). The corrupt
    word is read by the next probe of its set: the next micro-TLB miss of a page of that set and
    level, or ``SFENCE.VMA`` with ``rs1`` = an address of the page (the invalidating probe
    checks, reports and clears it).
  * walk cache: the next pointer a walk reads (a walk from the root after ``SFENCE.VMA x0,
    x0`` inserts its level-2 pointer first); found in error in the next cycle.

Timing inside 2.5 ns (estimates, not measured)
  * Check of a stored entry: 7 XOR trees of at most about 60 inputs (6 levels) and a 7-input
    OR, about 0.45 ns from the flops; in a micro-TLB this runs in parallel with the VA's
    address add, before the VPN compare (forcing a match bit low is one AND). The response
    cycle's "match on an entry in error" is an AND-OR over the entries (about 0.2 ns) into
    the hit term, well before the PMP result (about 1.9 ns).
  * Report: lowest entry in error (priority over at most 32) and the syndrome select into the
    event register: about 0.5 ns after the check.
  * Write: check bits of the refill, fill or insert word (6 XOR levels, about 0.35 ns) and the
    injection XOR (one level; the mask is decoded from ``msafeinj`` flops) before the entry
    flops or the RAM's write data.
  * L2 TLB: the check of the four words read (from the RAM's read data, about 0.22 ns after the
    edge) runs in parallel with the VPN compare; the hit is ANDed with it.

Interfaces
  ``elm_mmu`` ports: ``err_o`` (L2 TLB), ``itlb_err_o``, ``dtlb_err_o``, ``wc_err_o``
  (``array_err_t``, from registers); ``inj_i`` (``elm_mmu_prot_pkg::mmu_inj_t [4]``: arm,
  BIT0, DOUBLE, BIT1 per array, indexed ``MmuArrItlb`` 0, ``MmuArrDtlb`` 1, ``MmuArrL2tlb`` 2,
  ``MmuArrWc`` 3; default all zero, so a bench that leaves the port open injects nothing) and
  ``inj_fire_o`` (``logic [4]``, one cycle per injected write). ``elm_core`` connects them
  to the safety unit (``doc/units/safety.rst``, "Integration in elm_core").

Walker port of the D-cache (elm_dcache_ptw)
-------------------------------------------

``elm_dcache_ptw`` sits on every lookup port between the LSU and ``elm_dcache`` and uses the
D-cache's ordinary lookup operations (``DcOpLoad``, ``DcOpStore``) in AG slots of the last
address pipe. A select register, set in the cycle before from the slots' next state, gives the
last pipe's AG slot to a walker lookup; the LSU lookup of that slot is not sent and the port
answers it ``DcConflict`` in its DC2 cycle (the LSU replays it, as for any port conflict).

Request slots: one per walker. A slot takes a request when it is free (``ptw_ready`` = a
slot is free) and runs its own sequence:

============  ===============================================================================
Slot state    Work
============  ===============================================================================
Idle          free
Send          selected for the next cycle's AG slot of the last pipe while ``hold_i`` and
              the LSU's clean request are low (a hold or clean request that rises in that
              cycle cancels the lookup, which stays in Send); the lock's slot first, then the
              lowest. A compare-and-set step also waits for the lock and its three-cycle wait
Lookup        the lookup is in DC1 or DC2; the DC2 outcome is read from the last pipe's
              response, which the LSU sees as not valid: ``DcHit`` answers (or, for the read
              step of a compare-and-set, compares), ``DcMiss`` waits for the MSHR,
              ``DcNoMshr`` waits for ``mshr_avail``, ``DcConflict`` sends again
WaitMshr      a read goes on when its chunk is written or the MSHR is free; a write only when
              the MSHR is free (the line is valid then)
WaitAvail     waits for ``mshr_avail``
============  ===============================================================================

Two slots can be in the pipe in consecutive cycles; one DC2 outcome per cycle, so at most one
response per cycle (registered, one cycle ``valid``).

``PtwRead``: a doubleword load lookup; the response carries the corrected data, ``err`` for
an uncorrectable error or a poisoned line. Dirty data is returned (the walker sees every store
that has left the store queue; stores still in the store queue are ordered by SFENCE.VMA,
which waits for the queue to drain).

``PtwCas`` (the A/D update):

1. Lock: the slot takes the lock (one at a time) when it is in Send and the pipes are not
   held. From the next cycle every LSU lookup of the locked doubleword, on any pipe, is
   refused: the port compares its page offset, registered in AG, with the locked doubleword's
   in DC1, kills the lookup in DC2 (``dc_kill_o``: no allocation, no write, no reservation)
   and answers it with ``DcConflict`` (the LSU replays it). A walker lookup never waits for
   the LSU, so a store drain that retries every cycle cannot keep the walker out.
2. Wait three cycles, so that an LSU write of the doubleword sent before the lock has left DC3
   and is in the array.
3. Read step: a load lookup. Hit: the 64 bits are compared with ``cmp_data``; unequal (or an
   uncorrectable error) answers at once with the value read and ``cas_ok`` = 0; equal goes to
   the write step. Miss: as a read.
4. Write step: a store lookup with all byte enables and ``swap_data``; it writes in DC3 (SECDED
   encoded, dirty bit set). Hit answers ``cas_ok`` = 1; a miss (the line was evicted after the
   read, or is being refilled) waits for the MSHR and sends the write again: no other writer
   of the doubleword exists while the lock is held, so the refilled data equal the value
   compared (a dirty victim reaches memory before the refill reads it).
5. The lock ends with the response; LSU lookups of the doubleword stay refused until the write
   has left DC3.

Pipe holds: ``hold_i`` (a FENCE.I waiting at the head: commit's ``dc_clean_o``; the LSU's head
sequencer, when the LSU exports it) stops new lookups. A lock that is not in the pipe when the
hold rises is dropped and the compare-and-set starts again from its read step after the hold,
so a head-sequencer AMO or the clean sweep never waits for the walker. The LSU's clean request
reaches the D-cache (``clean_req_o``) only when no walker lookup is in DC1, DC2 or (a write)
DC3, so the sweep never overlaps a walker lookup.

``lock_valid_o`` / ``lock_line_o`` name the line held. What the D-cache must do with them when
snoops are built: a snoop (invalidate, clean, clean-and-invalidate) of that line waits until
``lock_valid_o`` falls (at most the compare-and-set's read, a miss and its write), so that no
other agent's write comes between the compare and the write; an eviction needs nothing (it is
handled above). Until then the update is atomic against this hart's stores, AMOs and SCs,
not against other agents.

Timing at 2.5 ns: a path from an LSU port to a D-cache port passes the walker port within one
cycle (``syn/elm_unit.sdc`` gives it 250 ps), so every select on those paths is a register:
the AG request multiplexer of the last pipe (``sel_q``; ``hold_i`` and the clean request gate
only its valid bit), the DC1 page multiplexer, and the DC2 kill and response multiplexers
(``conf2_q``, ``disp2_q``, the walker's DC2 flag). The lock's compare of nine page-offset bits
runs in DC1 on registers and ends in a register. The next select follows the slots' next state
(the DC2 outcome, about 0.7 ns of correction and 0.5 ns of decision) with a priority pick of
two slots. The DC2 compare of 64 bits and the slot decision end in registers.

What is built and what is not
-----------------------------

Built, in both configurations (Application / Management): instruction micro-TLB of 16 / 4
entries, data micro-TLB of 32 / 8 entries with 2 / 1 lookup ports and miss slots, L2 TLB of
1024 / 64 entries, 4-way, in ``elm_ram_1p`` ways, with ASIDs and superpages; 16-entry
walk cache; the check code, invalidation, error report and injection hook of every array
("Error protection and fault injection"); 2 / 1 walkers; SFENCE.VMA by address and ASID in every structure; a 16-region PMP
checker on every lookup port and walker. ``elm_mmu`` is the top of the unit and is instantiated
in ``elm_core``.

Integrated at the top level:

* Commit and CSR file: ``mmu_ctrl_t`` from registers (privilege, ``satp``, ``mstatus`` MPRV,
  MPP, SUM, MXR, PMP registers; ``adue`` = 0, see below), the PMP CSRs (``elm_csr_pmp``,
  ``doc/registers.rst``), ``sfence_req_t`` in the cycle after SFENCE.VMA retires (with the
  flush, after the store queue drained) and a context flush for the micro-TLBs' fault records
  (every commit flush except the refetch of the head). A write of ``satp``, ``mstatus`` or a
  PMP CSR flushes the pipeline like every CSR write, so no access older than it sees the new
  value and none younger sees the old one.
* Instruction side: the I-cache looks up the instruction micro-TLB in F0 for every accepted
  fetch and compares its tags with the physical page number in F1; a miss answers ``hit = 0``
  (the front end asks again until the walk is done), a fault answers ``fault = 1`` with the
  page-fault or access-fault cause, which travels with the fetch packet to commit (``tval`` is
  the address of the faulting parcel). The cache index stays virtual: with 8 KiB ways
  (Application) VA[12] selects the set, and each line address carries that bit next to its
  physical line address so that the refill writes the line at its virtual set.
* Data side: the LSU looks up the data micro-TLB for every first pass of a load or store in AG
  (below); replays, store drains and prefetches use the physical address kept in the queues.
  Page faults and access faults complete with ``tval`` = the virtual address; a load replayed
  from the load queue gets its virtual address back from ``elm_mmu_lq_va``.
* Walker port: ``elm_dcache_ptw`` sends each PTE read as a doubleword load lookup in an AG
  slot of the last pipe that it takes from the LSU (whose lookup there replays), so page-table
  reads see dirty lines and misses allocate or merge MSHRs like loads.

Data side as built
  The data micro-TLB is instantiated with ``CombLookup = 0`` like the fetch side: the LSU looks
  up in AG (VPN compare after the address add, match vector and hit registered) and takes the
  response in DC1 (``elm_lsu_dc1``), where the physical page goes to the D-cache's tag compare
  and to the LQ/SQ address writes. ``ls_kill_i[p]`` in DC1 drops the lookup of an operation
  killed by a flush or a mispredict. A load (not crossing a doubleword) whose lookup does not
  hit or fault (``TlbMiss``, ``TlbMissFull``, ``TlbNeedHead``) parks in the LQ, waits on
  ``ls_status_o`` (its slot no longer busy, a free slot, or the ROB head) and replays with a
  lookup of its virtual address (``doc/units/lsu.rst``, "Loads parked on a micro-TLB miss");
  while parked on ``TlbMiss`` or ``TlbNeedHead`` it holds ``ls_wait_i`` of its slot. Stores,
  LR, SC, AMOs and crossing loads complete with ``refetch``: the walk runs while the access
  travels to the ROB head, and the refetched access looks up again (a refetch does not drop the
  fault records, so the refetched access finds the fault its first pass caused). ``nonspec`` is
  set when the access is at the ROB head.

Not built or not integrated:

* The A/D update's lock is taken only with the D-cache's grant (no snoop open) and holds
  snoops back until its write is done. ``hold_i`` is the FENCE.I level of commit or the LSU
  head sequencer's hold during an LR, SC or AMO (``doc/units/dcache.rst``, "Line holds").
* The check code has distance 3: an error of three or more bits in one entry can escape
  detection and give a wrong translation.
* Top-level tests run Spike with ``--isa=rv64gc`` (the runner has one ISA string), so the
  hardware A/D update cannot be compared with Spike instruction by instruction there.
* Svnapot and Svpbmt (their bits fault), the hypervisor extension, PMP granularity above 4 bytes,
  performance counters of TLB events.
* The SFENCE.VMA of one ASID clears every non-global L2 TLB entry.
* The walker port's lock refuses LSU lookups by the page offset of the locked doubleword only
  (the LSU's page comes in DC1), so lookups of other pages at that offset also replay while a
  compare-and-set holds the lock.
* A store whose completion is deferred by an ordering-violation mark reports its physical
  address on the retire trace (the store queue keeps the PA only); a wrong trace address, not
  a wrong access.
* Every walker lookup takes the last pipe's AG slot ahead of an LSU lookup, which replays
  (at most one LSU replay per walker lookup sent); the rate is not counted.
* The LSU's stream prefetch steps physical lines and may cross into the next physical page
  (cacheable main memory only; the prefetch has no architectural effect).

Checks run: ``make lint`` and ``make elab`` (the whole core, both configurations); the unit
testbench ``dv/unit/mmu`` (its reference model now includes the PMP write check of the A/D
update) and its ``tb_elm_mmu_tlbs`` (``unit:mmu_*_tlbs_*``: hit or miss of every lookup and
the walker reads of every miss against a model of the micro-TLBs, the L2 TLB and the walk
cache); the top-level tests of ``dv/tests/top.list`` named below, compared with Spike
(``--isa=rv64gc``) unless marked:

* ``mmu_sv39_smoke``, ``mmu_sv39_user``, ``sv39_superpage``, ``sv39_ad``, ``sv39_sum_mxr``,
  ``sv39_sfence``: the existing Sv39 tests;
* ``sv39_sfence_asid``: SFENCE.VMA in each operand form between satp switches of two ASIDs,
  with non-global 4 KiB, 2 MiB and 1 GiB pages and global 4 KiB and 1 GiB pages, PTEs
  changed from the other address space, PTEs made invalid and valid again;
* ``smode_demand``: an S-mode kernel that maps every page of a U-mode process on demand from
  its page-fault handler (copy into a fresh frame, FENCE.I, SFENCE.VMA of page and ASID, SRET),
  three runs under two ASIDs and an ASID reused after its fence;
* ``sv39_svadu``: menvcfg.ADUE = 1, U and S pages that start with A = D = 0 (fetch, load,
  store, AMO, a read-only page, a 2 MiB and a 1 GiB page, a page whose PTE PMP does not let S
  mode write); a known failure, since the runner's Spike has no ``_svadu`` and keeps ADUE = 0;
  ``sv39_svadu_self`` runs the same program with ``compare=off``: its own checks of the
  page-table image (taken from the privileged specification, and passed by Spike run by hand
  with ``--isa=rv64gc_svadu``) and the memory scoreboard, which takes the walker port's
  compare-and-set writes as implicit stores.

Results of the last runs (final revision): the unit testbench passes its eight tests (both
configurations). In both configurations ``mmu_sv39_smoke``, ``sv39_sfence``,
``sv39_sfence_asid``, ``smode_demand``, ``sv39_svadu_self``, ``smode_kernel``, ``c_sort``,
``rand_alu_mem_a``, ``rv64i_alu``, ``fp_arith`` and ``trap_illegal`` pass, and ``sv39_svadu`` fails as
listed (its trace differs from Spike's at the ``menvcfg`` read); in the Management
configuration also ``mmu_sv39_user``, ``sv39_superpage``, ``sv39_ad``, ``sv39_sum_mxr``,
``smode_delegation`` and ``trap_ecall``, ``trap_access_fault``, ``trap_user``
(those passed in the Application configuration on the revision before the last walker-port
changes). Planted faults, each applied to a copy of the RTL and run in the Management
configuration:

========================================================  =====================================
Fault                                                     Caught by
========================================================  =====================================
SFENCE.VMA address one page off (commit keeps             ``sv39_sfence``, ``sv39_sfence_asid``
``vaddr ^ 0x1000``)                                       (Spike mismatch)
SFENCE.VMA ASID taken from rs1 (ALU 0)                    ``sv39_sfence_asid`` (Spike mismatch)
compare-and-set writes ``cmp_data`` instead of            ``sv39_svadu_self`` (memory
``swap_data``                                             scoreboard: PTE read without A)
========================================================  =====================================

A fourth fault, the walker port sending lookups while the pipes are held for FENCE.I (the
hold and clean-request terms removed from the free-slot condition), was not caught by
``smode_demand`` in the Management configuration: no walk fell into a clean sweep there, so
that check has no test that fails yet (listed in ``doc/known_issues.rst``).

Not run here: synthesis and timing of the MMU (``make synth``), coverage, and the races
"SFENCE.VMA during an A/D update" and "a walk completing for a squashed load" as directed
tests.

Error protection and injection (this revision), what was run:

* ``make elab`` (both configurations) on the first revision with the check code; the MMU unit
  testbench (``run_tests.py --unit-only --filter mmu_``, the runner of ``make test``): 8 of 8
  pass in both configurations on the final revision; its random L2 TLB word flips
  (``flip_bit`` on bits 0-95 of the 102-bit word) are found and re-walked with the new code.
  The safety unit testbench (``--filter safety_``): 26 of 26 pass (the safety unit itself is
  unchanged; the core connects 8 error ports).
* The injection ports were driven from a copy of the MMU unit testbench that was not kept (the
  injection tests belong to the test plan's own benches): random arming of all four arrays,
  single and double flips anywhere in the stored word. Every micro-TLB and walk cache
  injection gave exactly one error event, and the testbench's reference model found no wrong
  translation.
* Planted faults, each on a copy of the RTL, run in that driven copy (Management):

  ===============================================  =======================================
  Fault                                            Caught by
  ===============================================  =======================================
  micro-TLB entry in error not invalidated         ``a_err_invalidates`` (elm_utlb_entries)
  L2 TLB way in error may hit                      ``a_hit_checked`` (elm_mmu_l2tlb)
  L2 TLB way in error not cleared                  ``a_err_invalidates`` (elm_mmu_l2tlb)
  walk cache entry in error may hit                ``a_hit_checked`` (elm_mmu_walk_cache)
  walk cache entry in error not invalidated        ``a_err_invalidates`` (elm_mmu_walk_cache)
  micro-TLB refill fires without an armed request  ``a_fire_armed`` (elm_mmu)
  micro-TLB check bits computed after the flip     ``a_inj_detected`` (elm_utlb_entries)
  walk cache check bits computed after the flip    ``a_inj_detected`` (elm_mmu_walk_cache)
  ===============================================  =======================================

  Not caught: a micro-TLB whose lookups do not mask entries in error (the entry is invalidated
  one cycle after the corrupt refill, and no random lookup fell into that cycle); with the
  invalidation removed as well, the testbench's model reports the wrong translation before
  ``a_hit_checked`` of ``elm_utlb`` is sampled, so that assertion has not been seen to fire.
  The X checks cannot fire in Verilator's two-state simulation.
* Top-level tests in the Management configuration (``run_tests.py --top-only --cfg
  management`` with the tests of ``dv/tests/top.list`` whose names contain sv39, rand_vm,
  smode, race_walk, race_sfence or safety): 22 passed, 0 failed (``mmu_sv39_smoke``,
  ``mmu_sv39_user``, ``sv39_superpage``, ``sv39_ad``, ``sv39_sum_mxr``, ``sv39_sfence``,
  ``sv39_sfence_asid``, ``sv39_svadu``, ``sv39_svadu_self``, ``sv39_misaligned``,
  ``smode_kernel``, ``smode_delegation``, ``smode_demand``, ``irq_smode``, ``rand_vm_a``,
  ``rand_vm_b``, ``rand_vm_fp_traps``, ``race_walk_squash``, ``safety_csr``,
  ``safety_ic_parity``, ``safety_ic_inject``, ``safety_rf_inject``); ``race_sfence_ad`` runs in
  the Application configuration only and was not run. ``make lint`` passes.
* Not run: the Application configuration at the top level, ``make elab`` on the last
  revision (it passed on the first revision with the check code; the last one renames
  signals), synthesis and timing of the check code (the timing figures above are estimates).

Context rules and record reclaim (this revision), what was run: ``make lint`` (Verilator
``-Wall`` on both configurations, slang, Verible format) and ``make elab``; the MMU unit bench
(``python3 dv/scripts/run_tests.py --unit-only --filter mmu``: 12 passed, 0 failed)
with the monitor's Retry rule, the directed reclaim and queued-across-satp sequences and the
planted bugs of ``doc/testplan.rst`` ("Micro-TLB miss parking and the MMU's context rules").
``unit:mmu_app_3`` runs its 40,000 cycles as before: a version that also made every walk in
flight stale at a satp change retried the walks that would have filled 2 MiB pages in that
seed (no 2 MiB hit in 40,000 cycles; 31 with walks in flight kept), which is why a walk already
accepted keeps its context here. The top-level tests run on this revision are listed in
``doc/units/lsu.rst`` ("Loads parked on a micro-TLB miss"). Not synthesized or timed.

What the tests must show
------------------------

Expected values come from a reference model of Sv39 and PMP written from the specification
(or from Spike at the top level), never from the design.

* translation of 4 KiB, 2 MiB and 1 GiB pages with the right physical address for offsets at
  both ends of the page; Bare mode and M mode; MPRV with MPP = S and U for loads and stores,
  not for fetch;
* page faults: V = 0, R = 0 with W = 1, reserved bits, pointer at level 0, misaligned
  superpage, non-canonical VA, and every permission case (U/S, SUM, MXR, fetch of a U page in
  S mode) for fetch, load and store, with the cause of each access type;
* A/D: A set by a load walk, D set only by a ``nonspec`` store, ``TlbNeedHead`` for a
  speculative store, ``adue = 0`` faults, a compare-and-set that fails because the PTE changed
  and the re-read, the PTE image in a reference memory afterwards;
* SFENCE.VMA in its four forms on micro-TLBs, L2 TLB and walk cache: entries of other ASIDs
  and global entries survive where they should; an SFENCE.VMA during a walk and during a
  compare-and-set gives Retry and no stale entry;
* two walks in flight at once (instruction and data, and two data misses) with out-of-order
  walker responses; misses merging into one slot; ``TlbMissFull``;
* a walk for a squashed access completes and fills; its fault is dropped by a flush;
* PMP: OFF, TOR (including region 0 from address 0), NA4, NAPOT of several sizes; lowest
  region wins; an access partly inside a region fails; L bit in M mode; no match in M and in
  S/U; walker PTE reads outside PMP give access faults of the original access type;
* L2 TLB word error (``flip_bit``) gives ``err_o`` and a correct re-walk;
* injection into each array (IDs 4-7), single and double bit, in an entry field, a check bit
  and past the word: the trace equals Spike's, FIRED is set and ARM clear, one corrected record
  with the source, the entry index (or set and way) and the syndrome of the code table, or no
  record for a position past the word; a lookup never hits an entry in error.

Connections in the core
-----------------------

``elm_core`` instantiates ``elm_mmu`` (``u_mmu``) and ``elm_dcache_ptw`` (``u_dcache_ptw``,
between the LSU's and the D-cache's lookup ports). Commit drives ``ctrl_i``, ``flush_i`` (the
context flush) and ``sfence_i``; the I-cache drives the fetch lookup and its F1 kill; the LSU
drives the data lookups (``ls_kill_i`` is tied to zero); the walker port goes to
``u_dcache_ptw``. ``err_o``, ``itlb_err_o``, ``dtlb_err_o`` and ``wc_err_o`` go to error ports
of the safety unit, ``inj_i`` and ``inj_fire_o`` to its injection requests 4-7; ``busy_o``
is unused.
``rtl/pkg/elm_mmu_pkg.sv`` and ``rtl/mmu/mmu.f`` are in ``rtl/elm_core.f``.
