Decode and rename
=================

This document specifies the decode unit (``elm_decode``, ``rtl/decode``) and the rename unit
(``elm_rename``, ``rtl/rename``): their structures in each configuration, their timing inside the
2.5 ns cycle, the hazards they handle, the checkpoint and free-list scheme, and what their unit
tests must show. The protocols at their ports are those of the architecture document ("Unit
boundaries"); this document refines them.

.. contents::
   :local:

Pipeline position
-----------------

::

   fetch queue --> D (elm_decode) --> R (elm_rename) --> DS (elm_rename) --> ROB, IQs, LQ/SQ
                   register           combinational      register + dispatch
                   dec_uops           map read, pops     dis_uops

* **D** (one cycle): RVC expansion, decode of the 32-bit instruction, illegal-instruction
  detection. The decoded group is held in the decode output register (``dec_valid``,
  ``dec_uops``).
* **R** (one cycle): reads the map tables, resolves dependencies inside the group, pops physical
  registers, allocates checkpoints and computes ``br_mask``/``br_tag``. The result is written into
  the dispatch register at the end of the cycle.
* **DS** (one cycle): the dispatch register drives ``dis_valid``/``dis_uops`` when the ROB, issue
  queues, LQ and SQ have room for the whole group; ``rob_idx``, ``lq_idx`` and ``sq_idx`` are
  added here from the tails of that cycle.

Decode
------

Structures
~~~~~~~~~~

=====================================  ==================  ==================
Structure                              Application         Management
=====================================  ==================  ==================
Decoders (RVC expander + decoder)      4                   2
Output register (``uop_t`` per slot)   4                   2
=====================================  ==================  ==================

``Cfg.fetch_width`` must not exceed ``Cfg.decode_width`` (checked at elaboration); slot *i* of the
fetch packet is decoded by decoder *i*.

Handshake
~~~~~~~~~

The output register loads a whole packet when ``fetch_ready_o`` is high:
``fetch_ready_o = !(any dec_valid_o) || dec_ready_i``. Rename takes the whole group or none of
it. ``flush_i`` (commit flush or branch redirect) clears the output register and drops the packet
offered in the same cycle, which belongs to the old path because the front end is redirected in
that same cycle.

Decoding rules
~~~~~~~~~~~~~~

* **RVC expansion** (``elm_rvc_expand``): every RV64C encoding of quadrants 0 to 2 is expanded to
  its 32-bit equivalent. Reserved encodings are illegal: the all-zero parcel and C.ADDI4SPN with a
  zero immediate, quadrant 0 funct3 100, C.ADDIW with rd = x0, C.ADDI16SP and C.LUI with a zero
  immediate, C.LWSP/C.LDSP with rd = x0, C.JR with rs1 = x0, the reserved C.SUBW/C.ADDW group
  (insn[12] = 1, insn[6:5] = 10 or 11). HINT encodings (C.NOP with an immediate, C.ADDI, C.LI,
  C.LUI, C.MV, C.ADD, C.SLLI with rd = x0, shifts by zero) are legal and expand to the
  corresponding base instruction, which writes x0 or nothing.
* **Full decode** (``elm_decoder``, FP part in ``elm_decoder_fp``): every funct3/funct7/funct5,
  fmt and rs2 field that the RV64GC specification fixes is checked; anything else is illegal.
  FENCE ignores its fm, pred, succ, rs1 and rd fields and FENCE.I its imm, rs1 and rd fields, as
  the unprivileged specification ("Memory ordering instructions", "Zifencei") requires of
  implementations. ECALL, EBREAK, MRET, SRET and WFI are matched on the whole word.
* **Rounding mode**: a static rm field of 101 or 110 is illegal in decode. A dynamic rm (111) is
  passed on as ``RmDyn`` and resolved (and checked against frm) at FP issue.
* **FP state**: when ``fp_enabled_i`` is low (mstatus.FS = Off) every F/D instruction, including
  FP loads, stores and moves, is illegal. The FP CSRs are checked by the CSR file.
* **Privilege** is not known to decode: MRET, SRET, WFI and SFENCE.VMA are decoded with their
  ``sys_op`` and commit raises the illegal-instruction exception when the privilege level, TSR,
  TW or TVM forbids them. ECALL and EBREAK carry ``sys_op`` only; commit maps the cause from the
  current privilege level.
* **Fetch fault**: a slot with ``fault`` becomes ``exc_valid`` with ``fault_cause`` and
  ``exc_hi = fault_hi``; it goes to ``IqNone`` with no register operands, whatever its bits.
* ``uop.insn`` keeps the raw bits (the 16-bit parcel for a compressed instruction), for the trace
  and for mtval.

Field usage
~~~~~~~~~~~

=========================  ================  ========  =========================================
Class                      iq                fu        notes
=========================  ================  ========  =========================================
LUI, AUIPC, OP, OP-IMM,    IqInt             FuAlu     LUI: ``AluLui``, result = imm; AUIPC:
OP-32, OP-IMM-32                                       op1 = PC; shifts: imm = shamt only
MUL*, DIV*, REM*           IqInt             FuMul /   ``is_word`` for the W forms
                                             FuDiv
JAL, JALR, Bxx             IqInt             FuBranch  op1 = PC, op2 = ``Op2Four`` (link), imm =
                                                       offset; ``cf_kind`` call when rd is x1 or
                                                       x5, pop-then-push (CfCallRet) for JALR
                                                       with rd and rs1 different link
                                                       registers, return for JALR with rd = x0
                                                       and rs1 x1 or x5 (any offset), jump for
                                                       JAL without link, indirect otherwise
CSRRW/S/C[I]               IqInt, at_head    FuCsr     imm[11:0] = CSR address (zero-extended);
                                                       ``csr_imm`` with the uimm in the ``rs1``
                                                       field
Loads, FLW, FLD            IqMem             FuLoad    imm = offset; FP loads have rd_type RegFp
Stores, FSW, FSD           IqMem             FuStore   FP stores have rs2_type RegFp
LR, SC, AMO*               IqMem, at_head    FuAmo     ``aq``/``rl``; LR has no rs2
FENCE                      IqMem             FuFence   ``is_fence``
F/D arithmetic             IqFp              FuFpu     ``fp_op``, ``fp_fmt``, ``fp_int_fmt``, rm;
                                                       register types per instruction
ECALL, EBREAK, MRET,       IqNone            FuNone    ``sys_op``
SRET, WFI, FENCE.I
SFENCE.VMA                 IqInt, at_head    FuCsr     ``sys_op`` = ``SysSfence``; rs1 and rs2
                                                       integer sources (renamed), whose values
                                                       ALU 0 hands to commit (no CSR access)
Illegal, fetch fault       IqNone            FuNone    ``exc_valid``, no register operands
=========================  ================  ========  =========================================

A destination x0 gets ``rd_type = RegNone``. An integer source x0 keeps ``RegInt`` with register
number 0; rename maps it to physical register 0 (see below).

Rename
------

Structures
~~~~~~~~~~

=============================================  ===================  ===================
Structure (flops)                              Application          Management
=============================================  ===================  ===================
Speculative map, integer / FP                  31 x 7 / 32 x 7      31 x 7 / 32 x 7
Architectural (retirement) map, integer / FP   31 x 7 / 32 x 7      31 x 7 / 32 x 7
Checkpoint maps, integer / FP                  8 x 32 x 7 each      4 x 32 x 7 each
Free-list pool (bit vector), integer / FP      128 / 128 bits       48 / 40 bits
Pre-selected list, per file                    4 x 7 + 4 + 3 bits   2 x 7 + 2 + 2 bits
Allocated-since vectors, integer / FP          8 x 128 / 8 x 128    4 x 48 / 4 x 40
Checkpoint busy bits, older-checkpoint masks   8, 8 x 8             4, 4 x 4
Dispatch register                              4 ``uop_t``          2 ``uop_t``
=============================================  ===================  ===================

Map entries hold ``preg_t`` (the width of the largest configuration; synthesis removes the bits
a smaller configuration keeps at zero); the integer x0 entry is a constant. No array exceeds 4,096 bits, and every one of them is
read in full in one cycle (checkpoint restore, free-list rebuild), so all are flops.

Integer register x0 is mapped to physical register 0 permanently: that entry of the maps is a
constant, physical register 0 is never in the free list, never allocated and never freed. The
issue unit must hold integer physical register 0 at zero and never mark it busy. FP f0 is an
ordinary register. At reset both maps are the identity (x\ *i* and f\ *i* to physical register
*i*) and physical registers 32 and up are free.

**Busy bits are not kept in rename**: the issue unit keeps the busy tables, marks each newly
dispatched ``pdst`` busy at dispatch and clears it on wakeup.

Free list
~~~~~~~~~

Per register file (``elm_rename_free_list``), the free registers are split in two registered
parts:

* the *pool*: one bit per physical register, 1 = free and not pre-selected;
* the *list*: ``DecodeWidth`` entries of pre-selected free registers (``preg_t`` each), taken out
  of the pool, with registered valid flags that form a thermometer code from entry 0 (entry *k*
  valid = at least *k* + 1 registers pre-selected) and a registered count of the valid entries.
  The valid flags are the registered "enough free" flags.

**Allocation** reads only these registers. The *k*-th destination of the group (in program
order, per register file) takes list entry *k*: a ``DecodeWidth``:1 mux of list flops, selected
by the number of older destinations in the group (a prefix count of four decode bits). The group
fits when the valid flag of entry *n* - 1 is set, *n* being the group's number of destinations
in that file (no destination: always fits). Rename never counts or searches the free registers
in the cycle it allocates, and the fan-out of each allocated bit (about 300 loads: dependency
muxes, map and checkpoint writes, the dispatch register, the allocated-since vectors) hangs on
list flops. A popped entry is OR-ed, as a one-hot decode of its register number, into the
allocated-since vector of every checkpoint in its micro-op's ``br_mask``.

**Refill** happens in every cycle without a restore or a flush, from registers:

1. ``elm_rename_rank`` (a Kogge-Stone prefix of saturating counters of
   ``clog2(DecodeWidth + 1)`` bits, 7 levels for 128 registers) over the registered pool gives
   every pool register the number of pool registers below it; pool register *j* is candidate
   *k* when its rank is *k* (an AND-OR per candidate).
2. The entries left after this cycle's pops (*left* = count - pops, pops = *n* when R fires,
   else 0) shift down to entries 0 .. *left* - 1; entries *left* and up take candidates 0, 1, ...
3. The count becomes min(``DecodeWidth``, *left* + pool registers), and the candidates moved
   into the list leave the pool.

Registers returned in a cycle enter the pool at its end and the list, at the earliest, at the end
of the next cycle, so a returned register can be allocated two cycles after its return (one
cycle later than a free list searched in the rename cycle). After a refill the list is full
unless the pool gave it all it had.

* **After an allocation**: the refill of the same cycle replaces the popped entries, so the list
  is full again in the next cycle as long as the pool holds ``DecodeWidth`` registers.
* **After a retirement**: ``stale_pdst`` of each retiring slot is OR-ed into the pool (one-hot
  decode); it reaches the list through the refill of the next cycle.
* **Mispredict (restore)** of checkpoint *t*: the pool takes the allocated-since vector *t*,
  minus the registers the list holds (see below), plus the retirements of the cycle. The list is
  kept as it is and not refilled in that cycle (R does not fire, so nothing was popped). In the
  cycle after a restore the list is as full as before the mispredict, so rename can allocate for
  the first correct-path group at once; the restored registers are in the pool and reach the list
  by the refills from that cycle on.
* **Flush (rebuild)**: the pool becomes the complement of the registers the architectural map
  holds (including the retirements of the same cycle) and of the list entries; the list is kept
  and not refilled in that cycle. List entries are free registers that no micro-op holds, so they
  belong to neither map and survive both recoveries.

Why the restore masks the list: an allocated-since vector may keep a register that a younger
checkpoint's mispredict already returned. That register can meanwhile have moved from the pool
into the list; OR-ing it into the pool again would put it in both, and it could be given to two
micro-ops. The restore therefore takes vector *t* AND NOT the list's one-hot mask (four decodes of
the registered list). Registers of the vector that are in the pool already are OR-ed in again
harmlessly, and those now held by micro-ops younger than *t* are freed with them.

Reset: the pool holds physical registers 32 and up, the list is empty; the first refill, in the
cycle after reset, fills it, so the first group with a destination renames in the second cycle
after reset.

Retirement returns ``stale_pdst`` of each ``retire_i`` slot (one-hot OR into the pool).

Checkpoints
~~~~~~~~~~~

``Cfg.checkpoints`` checkpoints; each holds the integer and FP maps, a mask of the checkpoints
older than it, and per register file an *allocated-since* vector of the physical registers popped
since it was taken.

* **Allocation** (R): every ``FuBranch`` micro-op takes the *k*-th free checkpoint (*k* = its
  number among the group's branches); ``br_tag`` is that checkpoint. Its map snapshot is the map
  *after* the branch itself (JAL/JALR write their link register and survive their own
  mispredict). Its allocated-since vectors start with the registers popped by younger micro-ops of
  the same group.
* **br_mask** of a micro-op = busy checkpoints at R, minus the one resolved correctly in the same
  cycle, plus the checkpoints of older branches of the same group. A popped register is OR-ed into
  the allocated-since vector of every checkpoint in its micro-op's ``br_mask``.
* **Correct resolution** (``br_update`` valid, not mispredict): the checkpoint is freed and its bit
  is cleared in the older-checkpoint masks, in ``br_mask`` of the R group and of the dispatch
  register, and on ``dis_uops_o``.
* **Mispredict** of checkpoint *t*: in one cycle the speculative maps are loaded from checkpoint
  *t*, the free lists OR in allocated-since vector *t* (every register held by a micro-op younger
  than the branch), checkpoint *t* and every checkpoint whose older-checkpoint mask holds *t* are
  freed, the dispatch register is cleared and R does not fire. Registers a younger checkpoint
  already restored stay in vector *t*; OR-ing them in again is harmless because, while *t* is
  busy, every pop belongs to a micro-op younger than *t*.
* **Flush** (``flush_i``): the speculative maps take the architectural maps (including the
  retirements of the same cycle), the free lists are rebuilt as the complement of the registers
  the architectural maps hold, every checkpoint is freed and the dispatch register is cleared.

Every micro-op in the dispatch register is younger than every dispatched branch, so a mispredict
kills all of it; its registers and checkpoints are returned through vector *t* and the
older-checkpoint masks (an assertion checks that each of them carries bit *t*). The decode
register is cleared by decode's own flush input, which the core drives with ``br_redirect``; rename
assumes ``br_redirect.valid`` and a mispredicting ``br_update`` come in the same cycle.

Retirement and the architectural map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``retire_i`` slots are in program order; for the same register the youngest retiring slot wins.
The architectural maps are only used by the flush rebuild.

Dependencies inside the group
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A source (or the old mapping of rd, ``stale_pdst``) of slot *i* is read from the speculative map
and replaced by ``pdst`` of the youngest older slot of the group writing the same register of the
same file. The map read and the comparisons start from registers; only the final selection waits
for the popped register numbers. The map is written with the youngest writer of each register.

Stalls
~~~~~~

* R fires when the decode register holds a group, the group's destinations fit in the free
  registers of each file, its branches fit in the free checkpoints, and the dispatch register is
  empty or dispatches in the same cycle, with no flush or mispredict in that cycle. ``dec_ready_o``
  is that condition without the valid term and without the flush and mispredict: the dispatch
  register counts as free when it is empty or its group fits in the ROB, queues, LQ and SQ.
  Nothing is popped or allocated unless R fires, so a stalled group is neither lost nor
  duplicated.
* ``dec_ready_o`` does not depend on ``br_update_i`` or ``flush_i``: both fan out to most of rename,
  and a path from them to the ready is a pass-through (see "Pass-through paths and the unit layout"
  below). Its value in a flush or mispredict cycle does not matter: the core drives decode's flush
  with the commit flush or the branch redirect, and the execution unit raises the redirect in the
  cycle of every mispredicting ``br_update``, so decode clears its register and takes no packet in
  every cycle in which rename kills, whatever the ready says; the front end's fetch queue is flushed
  by the same two redirects, so its pop (decode's ``fetch_ready_o``) does not matter there either.
  The assertion ``a_kill_drops_group`` checks decode's side from rename: in the cycle after a flush
  or mispredict decode offers no group. The only other reader is performance event 8 (rename stall,
  ``elm_core``): in a kill cycle it now counts a stall only when the dispatch register's or the
  decode group's resources do not fit, where before it also counted a kill cycle with a group
  waiting in the dispatch register; the event's definition does not say what a dropped group is.
* DS dispatches when ``rob_free_i`` >= micro-ops in the group, each ``*_iq_free_i`` >= the
  micro-ops for that queue, ``lq_free_i`` >= LQ users and ``sq_free_i`` >= SQ users (the counts
  are computed in R and registered with the group), and there is no flush or mispredict.
  ``dis_valid_o`` is high only in that cycle.
* The free counts and tails are taken to exclude, in the cycle after a dispatch, the entries that
  dispatch took (each unit updates its registered count with the dispatch of the cycle).

LQ users are loads and LR; SQ users are stores, SC and the other AMOs. FENCE uses neither.

Dispatch indices
~~~~~~~~~~~~~~~~

``rob_idx = rob_tail_i + position`` among the valid slots, wrapped by one compare and subtract
(``Cfg.rob_entries`` need not be a power of two). ``lq_idx = lq_tail_i +`` number of older LQ
users in the group (so a load gets its entry and any other micro-op the tail at its position),
wrapped at ``Cfg.lq_entries``; ``sq_idx`` likewise.

Timing inside 2.5 ns
~~~~~~~~~~~~~~~~~~~~

Estimates from the slow-corner figures of the reference flow (a 32-bit add about 1.1 ns, a
gate level about 0.1 ns); measured figures are in ``doc/known_issues.rst`` (``make sta``).

* D: RVC expansion (a few mux levels on 16 bits) then decode (opcode and function-field compares,
  about ten gate levels) into the output register.
* R, allocation and map path: from registers, in parallel, the 32:1 map reads, the
  source/destination compares within the group and the checkpoint prefix (about 0.8 ns); the
  list entry mux (4:1 by a 2-bit prefix count of the decode bits, 0.3 ns) and the buffer tree of
  the allocated register (0.3 ns) arrive before the dependency compares are done. Then the final
  dependency mux, the map and checkpoint write muxes and the dispatch register: about 1.6 ns.
* R, fit check: the registered valid flags, a 5:1 mux by the destination count (0.2 ns), AND with
  the checkpoint and dispatch-register terms into ``dec_ready_o`` and, with the flush and
  mispredict, ``r_fire`` (about 0.6 ns with the dispatch check from registered counts). ``r_fire``
  enables the map, the checkpoint and allocated-since registers (several thousand flops): its
  fan-out tree is about 0.4 ns, 1.0 ns in all.
* R, refill (a path of its own into the list and pool flops): rank prefix over the registered
  pool (7 levels of 3-bit saturating adds, about 1.3 ns), candidate AND-OR (0.4 ns), then the
  list merge mux (0.3 ns): about 2.0 ns. The late ``r_fire`` and branch resolution only select
  the number of pops, the last mux level before the list flops (each merge is computed for
  every pop count), and the pool's take compare (rank < candidates taken) is the same depth as
  the merge.
* Restore into the pool: 8:1 mux of the allocated-since vectors by the resolution tag, AND NOT the
  list mask, OR into the pool: about 0.8 ns after the resolution arrives.
* DS: one 7-bit add with wrap per index and the dispatch valid gate.

Pass-through paths and the unit layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit constraints of ``make pnr`` (``syn/elm_unit.sdc``) give every input 1,250 ps of the
period outside the unit and every output 1,250 ps, so a path from an input to an output of rename
has 250 ps less the 50 ps setup uncertainty; the input and output buffers that the flow adds take
about 90 ps of that, which leaves two or three gates. Rename's specified interface has these
paths: ``dec_ready_o`` (the fit of the decode group's destinations and branches, and of the
dispatch register's group in the free counts), ``dis_valid_o`` (the free counts and the kill), the
``br_mask`` bit cleared by a correct resolution in the dispatch cycle, and ``rob_idx``,
``lq_idx`` and ``sq_idx`` (the tails plus the slot's position, with wrap).

``make pnr-elm_rename BUILD_DIR=<dir> JOBS=4`` (Management) on revision 560dc90 (``dec_ready_o``
independent of ``br_update_i`` and ``flush_i``): 36,211 cells from synthesis, 38,393 after clock
tree synthesis; the flow's repair after clock tree synthesis left setup at -183.5 ps at the slow
corner on ``dec_ready_o`` (27 failing endpoints, all of them outputs, total -1,893 ps), hold
+25.1 ps. The run was stopped in global routing: no routed layout, no DRC count, no fast-corner
figure. The worst path per input group, timed on the flow's database after clock tree synthesis
(``4_1_cts.odb``, placement parasitics, slow corner, OpenSTA ``find_timing_paths -from`` the
group ``-to`` the output; a one-off script):

=====================================  ===============  ===============  ======================
Inputs                                 ``dec_ready_o``  ``dis_valid_o``  ``dis_uops_o``
=====================================  ===============  ===============  ======================
``dec_valid_i``, ``dec_uops_i``        -183.5 ps        none             none
``*_free_i`` (ROB, three IQs, LQ, SQ)  -154 to -176 ps  -119 to -145 ps  none
``br_update_i``                        none             -75.0 ps         -96.7 ps (``br_mask``)
``flush_i``                            none             +14.4 ps         none
``rob_tail_i``                         none             none             -67.8 ps (``rob_idx``)
``sq_tail_i``                          none             none             -11.5 ps (``sq_idx``)
``lq_tail_i``                          none             none             +1.2 ps (``lq_idx``)
=====================================  ===============  ===============  ======================

Every register endpoint met the period (worst +381 ps at the slow corner in the same timing run).
The rename layout before this change (``dec_ready_o`` through the kill) failed by -203.1 ps on
``br_update_i`` to ``dec_ready_o``; without that path the same output fails on the decode group's
fit check and the free counts. None of the remaining paths can leave rename without changing its
interface: a registered ready needs a skid register for one decode group, a registered dispatch
decision needs the free counts of the cycle before (stalling for the entries freed in the last
cycle), and the ``br_mask`` clear would move to every receiver. The indices could be computed in R
from the tails and the dispatch of that cycle, if the tails move only by dispatch, mispredict and
flush (the last two empty the dispatch register; the ROB, LQ and SQ were not read for this); that
is not built.

What the unit tests must show
-----------------------------

Decode (expected values from the RISC-V specifications or Spike's disassembler, never from the
design):

* every RV64GC instruction class decodes to the ``iq``, ``fu``, operation select, immediate and
  register types of the table above; call/return/jump/indirect classification;
* every RVC encoding expands to the same micro-op as its 32-bit equivalent; every reserved RVC
  encoding and a sweep of illegal 32-bit encodings (wrong funct fields, fmt H/Q, static rm 101
  and 110, opcode not in RV64GC) raise an illegal-instruction exception;
* FP instructions are illegal with ``fp_enabled_i`` low;
* fetch faults pass with their cause and ``exc_hi``; flush clears the register; back-pressure
  holds the output stable.

Rename (against a reference rename model in the testbench):

* every source maps to the destination of the youngest older in-flight writer, or to the
  architectural register; ``stale_pdst`` is the previous mapping of rd;
* conservation: each physical register is in exactly one of the free list, the architectural map
  and the in-flight destinations, every cycle, under random retire, mispredict and flush;
* mispredict restores the maps and free list in one cycle, including uops in the dispatch
  register and branches in the same group; correct resolution frees the checkpoint and clears
  the ``br_mask`` bit, also in the cycle of dispatch;
* stall on each resource (ROB, each IQ, LQ, SQ, int/FP registers, checkpoints) without loss or
  duplication; index wrap of ROB (96), LQ and SQ (24);
* both configurations.

What is built and what is not
-----------------------------

Built: ``elm_decode`` (with ``elm_rvc_expand``, ``elm_decoder``, ``elm_decoder_fp``) and
``elm_rename`` (with ``elm_rename_map``, ``elm_rename_free_list`` with the registered list of
pre-selected free registers, ``elm_rename_ckpt`` and ``elm_rename_rank``), each with run-time
assertions at its end. The rename unit bench (``dv/unit/rename``, its reference model written
from this document, including the list and its refill) runs in ``make test`` on both
configurations; the decode unit bench (``dv/unit/decode``) likewise. No timing figure of the
list has been measured: the rename row of ``make sta`` in ``doc/known_issues.rst`` is of the
revision before it.

Not built: micro-op fusion or cracking (every instruction is one micro-op); a fetch width larger
than the decode width.
