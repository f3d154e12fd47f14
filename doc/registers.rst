Control and status registers
============================

Every CSR the hart implements (``rtl/commit/elm_csr.sv``), by address. Access: RW read-write,
RO read-only, WARL fields keep only legal values. The lowest privilege that may access a CSR is
``addr[9:8]``; an address with ``addr[11:10] == 2'b11`` is read-only. An access to an address
not listed, below its privilege, or a write to a read-only CSR raises an illegal-instruction
exception. Reset values apply on ``rst_ni``; the hart resets in M mode.

.. contents::
   :local:

Unprivileged
------------

=======  ============  ======  =====  =========================================================
Addr     Name          Access  Reset  Fields and notes
=======  ============  ======  =====  =========================================================
0x001    fflags        RW      0      [4:0] NV DZ OF UF NX; illegal when ``mstatus.FS = Off``
0x002    frm           RW      0      [2:0] rounding mode (any value stored; a reserved value
                                      makes dynamic-rounding FP instructions illegal)
0x003    fcsr          RW      0      [7:5] frm, [4:0] fflags; writes set ``FS = Dirty``
0xC00    cycle         RO      --     ``mcycle``; from S needs ``mcounteren.CY``, from U also
                                      ``scounteren.CY``
0xC01    time          RO      --     ``time_i``; gated by the TM bits likewise
0xC02    instret       RO      --     ``minstret``; gated by the IR bits likewise
0xC03-   hpmcounter3   RO      0      ``mhpmcounter3..10``; gated by bits 3..10 likewise;
0xC1F    ..31                         11..31 read zero (gated by their bits)
=======  ============  ======  =====  =========================================================

Supervisor
----------

=======  ============  ======  =====  =========================================================
Addr     Name          Access  Reset  Fields and notes
=======  ============  ======  =====  =========================================================
0x100    sstatus       RW      --     view of ``mstatus``: SIE, SPIE, SPP, FS, SUM, MXR, UXL
                                      (RO), SD (RO)
0x104    sie           RW      0      ``mie`` bits delegated in ``mideleg``
0x105    stvec         RW      0      [63:2] base, [0] mode (0 direct, 1 vectored); bit 1 reads
                                      zero
0x106    scounteren    RW      0      [31:0] counter enables for U mode
0x140    sscratch      RW      --     64 bits
0x141    sepc          RW      0      bit 0 reads zero
0x142    scause        RW      --     64 bits, [63] interrupt
0x143    stval         RW      --     64 bits
0x144    sip           RW      --     ``mip`` bits delegated in ``mideleg``; SSIP writable
0x180    satp          RW      0      [63:60] MODE (0 Bare, 8 Sv39; a write of another mode is
                                      ignored), [59:44] ASID (16 bits), [43:0] PPN; illegal in
                                      S with ``mstatus.TVM``; read by the MMU (elm_mmu)
=======  ============  ======  =====  =========================================================

Machine
-------

=======  ==============  ======  ============  ====================================================
Addr     Name            Access  Reset         Fields and notes
=======  ==============  ======  ============  ====================================================
0x300    mstatus         RW      see below     [1] SIE, [3] MIE, [5] SPIE, [7] MPIE, [8] SPP,
                                               [12:11] MPP (WARL U/S/M; 2 becomes U), [14:13] FS,
                                               [17] MPRV, [18] SUM, [19] MXR, [20] TVM, [21] TW,
                                               [22] TSR, [33:32] UXL = 2 (RO), [35:34] SXL = 2
                                               (RO), [63] SD = (FS == Dirty) (RO); other bits zero
0x301    misa            RO      0x8000_0000   MXL = 2; A C D F I M S U. Writes are ignored.
                                 _0014_112D
0x302    medeleg         RW      0             WARL: bits 1-9, 12, 13, 15 writable; bit 0
                                               read-only zero (C is always on: no fetch is
                                               misaligned)
0x303    mideleg         RW      0             WARL: bits 1, 5, 9 writable
0x304    mie             RW      0             bits 1, 3, 5, 7, 9, 11 and 16 (bus error) writable
0x305    mtvec           RW      0             [63:2] base, [0] mode (0 direct, 1 vectored); bit 1
                                               reads zero
0x306    mcounteren      RW      0             [31:0] counter enables for S mode
0x30A    menvcfg         RW      0             [0] FIOM, [61] ADUE (hardware A/D update); other
                                               bits read zero
0x320    mcountinhibit   RW      0             [0] CY, [2] IR, [10:3] HPM3..HPM10 writable;
                                               others zero
0x323-   mhpmevent3      RW      0             [3:0] event number (table below), 0 = none; WARL:
0x32A    ..10                                  a written value above 11 (the whole 64-bit value)
                                               is stored as 0
0x32B-   mhpmevent11     RW      0             read zero, writes ignored
0x33F    ..31
0x340    mscratch        RW      --            64 bits
0x341    mepc            RW      0             bit 0 reads zero
0x342    mcause          RW      --            64 bits, [63] interrupt
0x343    mtval           RW      --            64 bits
0x344    mip             RW      0             [1] SSIP, [5] STIP, [9] SEIP: OR of the line and a
                                               software bit (writable); [3] MSIP, [7] MTIP,
                                               [11] MEIP: lines (RO); [16] bus error: set by the
                                               imprecise write-back error or by a CSR write of 1,
                                               cleared by writing 0
0x3A0,   pmpcfg0, 2      RW      0             eight 8-bit entries each (regions 0-7, 8-15):
0x3A2                                          [0] R, [1] W, [2] X, [4:3] A (0 OFF, 1 TOR,
                                               2 NA4, 3 NAPOT), [7] L; [6:5] read zero; W = 1
                                               with R = 0 is stored as W = 0; a locked entry
                                               ignores writes. pmpcfg1 and pmpcfg3 do not exist
                                               on RV64 (illegal)
0x3B0-   pmpaddr0..15    RW      0             [53:0] address bits [55:2] (granularity 4
0x3BF                                          bytes); [63:54] read zero; ignores writes while
                                               its entry is locked, or the next entry is locked
                                               in TOR mode
0xB00    mcycle          RW      0             64-bit cycle counter (stops with mcountinhibit.CY)
0xB02    minstret        RW      0             64-bit retired-instruction counter; a write by a
                                               CSR instruction replaces that instruction's count
0xB03-   mhpmcounter3    RW      0             64-bit count of the event its ``mhpmevent``
0xB0A    ..10                                  selects (stops with its ``mcountinhibit`` bit)
0xB0B-   mhpmcounter11   RW      0             read zero, writes ignored
0xB1F    ..31
0xF11    mvendorid       RO      0             non-commercial implementation
0xF12    marchid         RO      0             no architecture ID allocated
0xF13    mimpid          RO      0             --
0xF14    mhartid         RO      hart_id_i     from the ``hart_id_i`` port
0xF15    mconfigptr      RO      0             no configuration structure
=======  ==============  ======  ============  ====================================================

``mstatus`` resets with MIE = SIE = 0, MPRV = 0, MPP = U, FS = Off, UXL = SXL = 2. Registers
with reset "--" hold data only and are not reset.

Differences from Spike's default model that a comparison must allow for: ``marchid`` (Spike
reports its own ID), ``mie``/``mip`` bit 16 and the custom safety registers (Spike has none
and raises an illegal-instruction exception), and ``mhpmcounter3..10``/``mhpmevent3..10``
(Spike's read zero; compare them only where Spike defines the value, or check them in a
self-checking test). The 16 PMP regions match Spike's default
(``--pmpregions=16``). Cycle counts differ by design.

The MMU reads ``satp``, the privilege level, ``mstatus`` MPRV, MPP, SUM and MXR and the PMP
registers as levels; every write of these takes effect for the instructions after the writing
one (the write flushes the pipeline). Which CSR writes flush the pipeline, and why the others
need not, is specified in ``doc/units/commit.rst`` ("CSR execution"): ``mstatus``/``sstatus``,
``satp``, ``menvcfg``, the PMP registers, ``frm``/``fcsr`` and ``mie``/``mip``/``mideleg``
(and their S views) flush; every other CSR does not.

Hardware performance monitoring
-------------------------------

Eight counters, ``mhpmcounter3`` to ``mhpmcounter10``, each count the event whose number its
``mhpmevent`` holds, by one in every cycle in which the event occurs (an event that occurs
several times in a cycle, in several pipes, counts once), one cycle after it. Counting stops
while the counter's ``mcountinhibit`` bit is set. M mode writes a counter (the write replaces
that cycle's count). ``hpmcounter3..10`` read them from S mode when the counter's bit in
``mcounteren`` is set, and from U mode when its bit is set in both ``mcounteren`` and
``scounteren``; otherwise the read is an illegal-instruction exception, as for ``cycle``,
``time`` and ``instret``. Events (``elm_commit_pkg::hpm_event_e``):

======  =====================================================================================
Event   Counts the cycles in which
======  =====================================================================================
0       nothing (the counter holds)
1       the I-cache sends a line refill request (AR accepted by the bus interface): I-cache
        miss
2       the D-cache sends a line refill request (AR accepted; misses merged into one MSHR and
        prefetches count once per line): D-cache miss
3       a conditional branch resolves mispredicted (direction)
4       a jump (JAL, JALR, call, return) resolves with a mispredicted target
5       a fetch or load-store micro-TLB lookup misses
6       the page-table walker sends a memory access (PTE read or A/D update): L2 TLB misses
        and walk-cache misses
7       the load-store unit completes a micro-op with a refetch request (memory-ordering
        violation and the LSU's other refetch causes)
8       decode holds micro-ops that rename does not accept (rename stall: no free physical
        register, ROB, queue or LQ/SQ entry, or a branch checkpoint)
9       an issue queue (integer, memory or FP) has no free entry
10      a load's speculative wakeup is cancelled (its dependents replay)
11      commit flushes the pipeline (trap, interrupt, xRET, FENCE.I, SFENCE.VMA, a flushing CSR
        write, refetch)
======  =====================================================================================

Rename stalls are counted as one event; the causes are not told apart, because the rename
unit reports only its ready signal to the top level. With ``menvcfg.ADUE`` = 0 a leaf with A =
0, or D = 0 for a store, gives a page fault; with ADUE = 1 the walker sets them (MMU document,
"A/D update").

Custom machine-mode safety registers
------------------------------------

The safety unit (``rtl/safety``, ``doc/units/safety.rst``) implements eleven registers in the
privileged specification's custom machine-level read/write range 0x7C0-0x7FF. The CSR file
forwards every access of the range to the unit; the generic checks above apply (M mode only),
and the unit adds its own: a write to a read-only register, and any access to 0x7CB-0x7FF, is an
illegal instruction. CSRRS and CSRRC with ``x0`` (and CSRRSI/CSRRCI with 0) do not write and are
legal reads of the read-only registers. The C register header is ``sw/elm_safety_regs.h``.

=======  ===========  ======  =====  ==========================================================
Addr     Name         Access  Reset  Fields and notes
=======  ===========  ======  =====  ==========================================================
0x7C0    msafestat    RO      0      [7:0] valid bit of each record, [8] overflow, [9]
                                     merged, [10] watchdog expired, [11] hardware-error
                                     request pending, [12] ``fault_corrected_o``, [13]
                                     ``fault_uncorrected_o``, [14] ``fault_fatal_o``, [15]
                                     safe state requested, [16] ``safe_state_grant_o``, [17]
                                     fatal safe-state request latched
0x7C1    msafeclr     WO      --     reads 0; a write of 1 frees record *k* ([7:0]) and clears
                                     overflow [8], merged [9], watchdog expired [10], one cycle
                                     after the write
0x7C2    msafesel     RW      0      [2:0] record shown by ``msafeinfo`` and ``msafeaddr``
0x7C3    msafeinfo    RO      0      selected record: [0] valid, [3:2] severity (1 corrected,
                                     2 uncorrected, 3 fatal), [12:8] source ID, [23:16]
                                     syndrome of the last event, [47:32] count (saturating);
                                     0 if the record is invalid
0x7C4    msafeaddr    RO      0      selected record: [55:0] address (per source); 0 if invalid
0x7C5    msafeinj     RW      0      [0] ARM (cleared when the array takes the injection), [1]
                                     DOUBLE, [2] FIRED (RO; cleared by writing ARM = 1), [11:8]
                                     array ID, [23:16] BIT0, [31:24] BIT1
0x7C6    msafebto     RW      0      [15:0] bus response timeout in core cycles; 0 = timers off
0x7C7    msafewdt     RW      0      [31:0] commit watchdog timeout in safety reference cycles;
                                     0 = off; WARL: 1-15 are stored as 16
0x7C8    msafectl     RW      1      [0] FATAL_SAFE: a fatal event requests the safe state
0x7C9    msafeinjx    RW      0      integer register-file injection, the ``msafeinj`` layout
                                     with the physical register in place of the array ID: [0]
                                     ARM (cleared when the register is written), [1] DOUBLE,
                                     [2] FIRED (RO; cleared by writing ARM = 1), [15:8]
                                     physical register, [23:16] BIT0, [31:24] BIT1 (bit
                                     positions over the stored {parity, data} word: 0-63 data,
                                     64 parity, 65 and up flip nothing)
0x7CA    msafeinjf    RW      0      FP register-file injection, the same layout
=======  ===========  ======  =====  ==========================================================

Unlisted bits read zero and ignore writes. Source IDs: 0 I-cache tag, 1 I-cache data, 2 D-cache
tag, 3 D-cache data, 4 instruction micro-TLB, 5 data micro-TLB, 6 L2 TLB and 7 walk cache
(address: the entry index, for the L2 TLB ``set * ways + way``; syndrome: the check-code
syndrome, ``doc/units/mmu.rst``, "Error protection and fault injection"; always corrected), 8
integer register file and 9 FP register file (address: the
physical register; syndrome: the read port), 10 ROB (no events yet), 16 bus
response timeout or abandoned transaction (address: the transaction's AxADDR; syndrome:
``{0, write, port[1:0], id[3:0]}``), 17 write-back bus error (address: its AWADDR), 18
watchdog. ``msafestat[9]`` (merged): an event arrived while an event of the same source was
waiting for the records; it was counted in that event's record, whose address it may not share
(``doc/units/safety.rst``, "Records"). Injection array IDs are the source IDs
0-15; the I-cache and D-cache arrays (0-3) and the MMU arrays (4-7; the next entry written
takes the flip, bit positions over the stored word of ``doc/units/mmu.rst``) have an injection
hook in this release; the
register files are injected through ``msafeinjx`` and ``msafeinjf`` (a register number past
the file's registers, or integer register 0, never fires). A register-file parity error makes
the micro-op that reads the register take the hardware-error exception (``mcause`` 19):
integer-queue micro-ops trap themselves with ``mtval`` 0; memory and FPU micro-ops get the
exception at the ROB head from the safety unit, with ``mtval`` the physical register
(``doc/units/safety.rst``, "Register files"). A double-bit word in a dirty D-cache line found
when the line is written back gives an uncorrected record (source 3, the word's physical
address) and the hardware-error exception at the ROB head with that address in ``mtval``; no
array error is recorded as fatal in this core (severity 3 comes from the watchdog only).
``msafestat[14]`` is the core-clock fatal flop; ``fault_fatal_o`` is also high while the
watchdog's reference-clock flop holds an expiry that the core clock has not recorded yet (the
core clock stopped), and ``msafestat[16]`` (grant) is read with the IDs still open on the bus
in the ``elm_core`` port ``axi_open_ids_o`` (no CSR shows them). Top-level tests
(``dv/tests/top.list``):
``safety_csr`` (every register and field 0x7C0-0x7C8, self-checking: Spike has no model of
them), ``safety_ic_parity`` and ``safety_ic_inject`` (I-cache injection and its records),
``safety_rf_inject`` (both register-file injection registers, the trap, the record and the
uncorrected output); ``dv/tests/known_fail.list`` gives the configurations where they fail and
why.

Not built yet
-------------

* ``senvcfg``, ``mseccfg``, debug and trigger CSRs: not built; accesses are illegal.
* ``mhpmcounter11..31`` and ``mhpmevent11..31``: read zero.
