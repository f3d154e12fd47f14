Issue queues and register files (elm_issue)
===========================================

``elm_issue`` (``rtl/issue``) holds the three issue queues, the integer and floating-point busy
tables, both physical register files and the register-read stage with its bypass. It receives
up to ``decode_width`` micro-ops per cycle from dispatch and drives ``issue_t`` to the ALUs,
the address pipes and the FPU. Operands in ``issue_t`` are final.

.. contents::
   :local:

Modules
-------

==================  ==========================================================================
Module              Function
==================  ==========================================================================
elm_issue           top: wakeup buses, queues, register read and issue registers,
                    write-port reservations for the multiplier and divider
elm_issue_dispatch  busy-table reads (registered state), same-group dependences, routing
                    into allocation slots by the slot valid bits, then the squash of killed
                    slots; integer class and FP pipe
elm_issue_pkg       internal types: speculative wakeup bus, operand state and its next-state
                    function (shared by the busy tables and every queue operand)
elm_busy_table      one per register file: ready bit and load-dependence bits per register
elm_iq_age          integer and FP queues: free-vector allocation, select per class; payload
                    type as a parameter (``int_payload_t``, ``fp_payload_t``)
elm_iq_mem          memory queue: free-vector allocation, oldest-ready select with barriers
                    (FENCE, ROB-head operations), two per cycle; ``mem_payload_t``
elm_iq_src          every queue: source tags, register files and operand state, their wakeup
                    and cancel (``src_next``), the dispatch cycle's cancels and wakeups of
                    allocated sources (the wakeups registered per allocation slot), per entry
                    all-ready and load dependence
elm_iq_head_flag    every queue: registered at-head flag per entry, loaded from commit's
                    next-cycle head (payload type as a parameter)
elm_iq_age_order    every queue: allocation order in the common ``elm_age_matrix``
                    (``rtl/common``), oldest and second-oldest requester in parallel, the
                    registered matrix for order rules
elm_prf             register file of flops with write-through read (the bypass network)
==================  ==========================================================================

Queue organisation
------------------

=====================  ===============  =============  ==========================================
Queue                  Application      Management     Select
=====================  ===============  =============  ==========================================
integer (elm_iq_age)   24 entries,      8 entries,     oldest ready per ALU (elm_age_matrix);
                       2 ports          1 port         ALU 0 takes a ready FuBranch first
memory (elm_iq_mem)    24 entries,      8 entries,     strictly age-ordered: the oldest ready
                       2 ports          1 port         entry, then the oldest of the rest
FP (elm_iq_age)        16 entries,      8 entries,     port 0: oldest ready FMA-pipe entry;
                       2 ports          2 ports        port 1: oldest ready misc or
                                                       divide/square-root entry whose pipe
                                                       is ready
=====================  ===============  =============  ==========================================

Each entry of the integer and FP queues holds the queue's payload (see Per-queue payloads), a
valid and an issued bit, and per source (``elm_iq_src``) its physical tag, register file,
ready bit and load-dependence bits. The integer
queue also holds the entry's class (single-cycle, ALU 0 only, multiply, divide); the FP queue
holds the FPU pipe (FMA: FMADD..FNMADD, FADD, FSUB, FMUL; divide/square root: FDIV, FSQRT;
misc: everything else).

Dispatch
  A slot of ``dis_valid_i`` whose ``uop.iq`` names a queue takes the next free entry of that
  queue. Slots going to one queue are numbered in program order by a prefix count; the integer
  and FP queues give the k-th one the k-th free entry, found by a chain of priority encoders on
  the registered free vector, and tell the age matrix the program order; the memory queue does
  the same. All three keep the order in one common cell (``elm_iq_age_order`` on
  ``elm_age_matrix``) and their sources in another (``elm_iq_src``). Rename only
  dispatches when ``*_iq_free_o`` covers the group; the counts are registered and include the
  allocations and frees of the previous cycle. The prefix counts are of the slot valid bits
  (``dis_valid_i`` and ``uop.iq``, from rename's register); a slot killed by a same-cycle
  mispredict or by ``flush_i`` loses its allocation valid after the routing and is not written;
  surviving slots have ``br_mask`` updated (see Dispatch and the busy tables).

Integer classes and ALU choice (at select)
  ``ClsSingle`` (FuAlu): either ALU. ``ClsAlu0`` (FuBranch, FuCsr): ALU 0 only, which resolves
  branches and owns the CSR path; these have priority on ALU 0. ``ClsMul`` and ``ClsDiv``: the
  last ALU (ALU 1 in Application, ALU 0 in Management), whose multiplier and divider results
  leave on a write port of their own. Nothing is bound to an ALU at dispatch. In each cycle:

  * ALU 0 takes the oldest ready ``ClsAlu0`` entry; without one, the oldest ready
    ``ClsSingle`` entry (``g0s``). With one ALU (Management), ALU 0 takes the oldest ready entry
    of any enabled class, ``ClsAlu0`` first.
  * ALU 1 takes the oldest ready entry among ``ClsSingle``, ``ClsMul`` (enabled) and ``ClsDiv``
    (enabled), excluding ``g0s`` when ALU 0 took it: a second age-matrix pass on the request
    vector with ``g0s`` masked out. The two oldest ready single-cycle micro-ops therefore issue
    in the same cycle whenever no branch is ready.

Select timing (IS, 2.5 ns; planning figures): source ready flops, the registered
dispatch-cycle wakeups of the allocation slots (Dispatch and the busy tables) and class
enables (no term of the branch update: Branch kill after the select) -> requests (0.35 ns) -> first age-matrix pass (one AND-OR over 24 bits, 0.25 ns) and,
in parallel, the ALU 0 priority pass -> mask of ``g0s`` and second pass for ALU 1 (0.3 ns) ->
one-hot mux of ``pdst`` and dependence bits (0.3 ns) -> 7-bit tag compare in every source of
every entry, with the fan-out of 48 sources (0.45 ns) -> ``src_next`` and ready flop setup
(0.2 ns): about 1.9 ns. The payload mux runs in parallel into the RF-stage register.

at_head micro-ops
  An entry with ``uop.at_head`` requests only while its registered at-head flag
  (``elm_iq_head_flag``, one cell that every queue instantiates) is set. The flag is computed
  one cycle early from commit's next-cycle head: it is loaded every cycle with
  ``commit_i.head_valid_next && commit_i.head_idx_next == rob_idx``, where ``rob_idx`` is the
  entry's own for an entry that stays and the allocation slot's for an entry written in the
  cycle. So in every cycle the flag equals ``commit_i.head_valid && commit_i.head_idx ==
  uop.rob_idx`` (an assertion per entry checks it): an at-head micro-op issues in the first
  cycle in which it is the head with the permission, as with the combinational compare, and
  never in a cycle in which it is not. The select sees one flop per entry instead of the ROB
  head pointer's fan-out tree and a 7-bit compare.

Fan-out of the head and of control registers
  The rule (``doc/units/commit.rst``, "Timing inside 2.5 ns"): the ROB head pointer and other
  control registers that reach every queue entry are registered per entry (or replicated next
  to the queue) where they are on the select path, and each such register has an assertion
  that it equals the compare it replaces. Budgets at the slow corner: commit's next-cycle head
  arrives at the port by about 1.9 ns; the flag's next state is the 7-bit compare of every
  entry (0.25 ns with its fan-out over 24 entries) and a 2:1 choice for the allocated entries
  (0.1 ns), into the flag's setup: about 2.3 ns. In the select cycle the flag is one AND term
  of the request (0.15 ns from the flop, part of the request figure above).

Squash
  An entry, a register-read stage slot or a dispatch slot with ``br_killed(br_mask,
  br_update_i)`` is dropped in the same cycle; on a correct resolution the mask bit is cleared
  everywhere. ``br_update_i`` comes from a register in ``elm_exec`` (the cycle after the
  branch's EX). ``flush_i`` empties every queue and the register-read stage and marks every
  register ready (after a flush only architectural mappings are live, and every one of them
  has been written).

Branch kill after the select
  The select does not see the branch update of its cycle: the requests come from the entries'
  flops (valid, issued, source ready bits, the at-head flag), and the kill of each entry's mask
  (``entry_kill``, in parallel with the select) is ANDed only after it. A grant whose entry the
  update kills (``sel_brk`` in ``elm_iq_age``, ``sel_drop`` in ``elm_iq_mem``: an AND-OR of the
  one-hot grant with the kill bits, beside the payload multiplexer) is cleared at the RF-stage
  register's input, so no killed micro-op enters RF or reaches a unit, and the entry is dropped
  in the same cycle (its issued bit, set or not, is cleared by the next allocation). No live
  entry is marked issued in its place: the ports that took killed entries simply select nothing
  that cycle, and the entries they passed over request again in the next cycle. The memory
  queue treats the load cancel and ``flush_i`` the same way (they are not in its request
  either; a grant cancelled there stays unissued in its entry, like one cancelled in RF).

  The integer queue's select-time wakeup of a killed grant is still driven. It reaches only
  killed entries and allocation slots, or no one: a micro-op that names the killed micro-op's
  destination is younger than it, and rename gives every younger micro-op the mispredicted
  branch's mask bit, so the same update kills it in the same cycle (entries in every queue,
  and dispatch slots, whose allocation valid takes the kill). No live micro-op reads that
  register: an older micro-op's sources were mapped before the killed micro-op allocated it,
  and a register is only reallocated after the last reader of its old value has left the
  queues. The busy tables may mark it ready; it returns to rename's free list and dispatch
  marks it busy again when rename allocates it. Assertion ``a_killed_wake_dead``
  (``elm_issue``, per ALU): such a wakeup names no source of a valid, unkilled entry of any
  queue and no source of a surviving allocation slot that takes the dispatch cycle's wakeups
  (integer register 0, the constant, excepted). ``a_killed_grant_dropped`` (``elm_iq_age``,
  ``elm_iq_mem``, per port): a grant of an entry whose mask the update kills never enters RF.

  Cost: an issue port whose grant is killed issues nothing in the update's cycle, even when a
  live micro-op was ready for it. This happens only in the cycle of a mispredict's update, when
  a ready micro-op younger than the branch is the oldest requester of a port; measured in
  What is built.

Wakeup, select and register read
--------------------------------

Pipeline of one micro-op: DS (entry written) -> IS (select) -> RF (register read) -> EX.

Wakeup buses (tag broadcast), ``NumWake = 2 * num_alus + num_agus + 3``:

* one per ALU, driven at select for single-cycle micro-ops (FuAlu, FuBranch, FuCsr) with an
  integer destination: selected in cycle c, the result is produced by ``elm_exec`` in EX (c + 2)
  and the dependent, selected in c + 1, reads it through the bypass in its RF (c + 2);
* ``muldiv_wakeup_i`` from ``elm_exec``: the multiplier in M1, two cycles before its write,
  and the divider two cycles before its write (see below);
* ``ld_wakeup_i`` from the LSU in the load's AG cycle (result in DC2, two cycles later);
* ``fpu_wakeup_i`` from the FPU, two cycles before the result (integer or FP per ``fp``);
* ``fma_wakeup_i`` from the FPU (the early FMA wakeup, F2 of the producer, three cycles before
  its result register): heard only by FP-queue sources, whose consumers take the value from the
  FPU's own result bypass (see FP issue). The busy tables and the other queues do not hear it.

A source matches a bus when ``valid``, ``fp`` equals the source's register file and ``pdst``
equals its tag. The ready bits are registered, so a broadcast in cycle c makes the dependent
selectable in c + 1.

Register read (RF): the RF-stage register holds the selected micro-op and its entry index;
``elm_prf`` reads the array with the source tags and returns, per read port, the data of a
write bus of the same cycle with the same tag, else of a write of the previous cycle (the
write register), else the array. The write buses of the current cycle and the write register
are the whole bypass network. The array is written from the write register, one cycle after
the result: the ALU result in EX drives only the bypass legs of the read ports and the D pins
of the write register, not the write decode and the 128 enables of the array. The ``issue_t``
outputs are registered at the end of RF.

RF timing (2.5 ns): the single-cycle loop is issue flop -> operand mux in EX (0.15 ns) ->
64-bit add (about 1.4 ns: two 32-bit planning adds with a carry select) -> result mux (0.15 ns)
-> bypass leg: per read port a 7-bit tag compare done in parallel from flops and an AND-OR of
the write buses (0.35 ns) -> ``issue_t`` flop (0.1 ns setup): about 2.15 ns. The write
register adds one flop load per result bit; the array write (decode of the tag, 128 enables,
write-data mux of the ports) runs from the write register in the next cycle.

Dispatch and the busy tables
  One ``elm_busy_table`` per register file (``int_pregs`` and ``fp_pregs`` entries). A
  dispatched ``pdst`` becomes busy; a wakeup makes it ready; a cancel makes it busy again (see
  below). Dispatch reads the table's registered state only: neither the wakeups nor the cancels
  of the dispatch cycle pass the table's read multiplexer, the routing or the queue's entry
  write multiplexer. The next state of an operand is the field-wise OR of a kept part (its
  state with the cycle's cancels, no wakeup) and a taken part (the cycle's wakeups that match
  its tag, from a busy state); ``src_next`` computes both, and the queue's source cell
  (``elm_iq_src``) gives each allocated source the two parts apart:

  * the kept part, ``src_next`` of the table's state with no wakeup and the cancels of the
    dispatch cycle c (a ready bit resting on a cancelled load is busy), is written into the
    entry at the end of c;
  * the taken part, ``src_next`` of a busy state with the wakeup buses of c (each allocation
    slot's routed source tag and register file compared with every bus the busy tables hear;
    a wakeup already cancelled is dropped and the load dependence is in the frame of c + 1),
    is registered per allocation slot; a one-hot register per entry names the slot that wrote
    it in c, and in c + 1 the entry ORs that slot's registered part into its sources' state
    before its ready bit, its dependence bits and its next state are taken.

  So in c + 1 an entry holds exactly the state the table's next state of c gave it before
  (assertions per slot and source: ``a_first_state``, the state in the entry's first cycle
  equals ``src_next`` of the table's state with the wakeups and cancels of c; and
  ``a_dis_wake_ready``, a source whose producer woke in c is ready in c + 1). A micro-op
  dispatched in the cycle of its producer's wakeup is selectable in c + 1, no wakeup is lost
  between rename and the entry write, and the paths select -> wakeup -> busy table -> queue
  source and load cancel -> busy table -> queue source of one cycle do not exist. The compare
  is per allocation slot, not per queue entry: Application 8 integer-queue, 8 memory-queue
  and 12 FP-queue sources against the buses (Management 4, 4 and 6), where a compare of every
  entry's sources against a registered copy of the buses would take 144 (Management 56). The
  early FMA wakeup is not compared at dispatch (the busy tables do not hear it): a micro-op
  dispatched in its cycle waits for the FPU's normal wakeup. A source that names the ``pdst``
  of an older slot of the same group is not ready and takes no wakeup of the dispatch cycle;
  neither does a source without a register, integer register 0 or a tag outside the file (the
  table's ``rd_match_o``). Integer physical register 0 is the constant zero: always ready,
  reads zero, writes to it are dropped; rename maps x0 to it and never allocates it. FP
  register 0 is an ordinary register.

  Squash at dispatch: the allocation slots are chosen by prefix counts of the slot valid bits
  and ``uop.iq`` alone; the branch update and ``flush_i`` then clear the allocation valid of a
  killed slot, and the branch mask is updated after the routing. The busy tables' allocation
  takes the slot valid bits without the kill: a killed slot's destination is marked busy,
  returns to rename's free list and is marked busy again when rename allocates it; a flush
  still makes every register ready, whatever is allocated in its cycle. The killed slots of a group
  are a suffix of it: the mispredicted branch has executed, so it is older than every slot of
  the group, and rename gives each slot the mask of the slot before it plus that slot's branch
  (``elm_rename_ckpt``), so every slot younger than a killed one carries the same branch. The
  killed allocation slots of a queue are therefore its last ones, and clearing them packs as
  routing by the surviving slots would (assertions: ``a_kill_suffix`` per pair of valid slots
  and ``a_alloc_count``, as many allocation slots per queue as surviving slots, in
  ``elm_issue_dispatch``; the queues' ``a_alloc_contig``). Same-group dependences compare with the
  older slots' destinations without their kill, for the same reason.

  Dispatch timing (DS, 2.5 ns; planning figures): busy-table read (dispatch register -> 128:1
  multiplexer of the 5-bit state flops, 0.5 ns) and, in parallel, the same-group compare
  (0.3 ns); routing to allocation slots (0.4 ns); the cancel AND of the kept part (0.1 ns) and
  the entry write multiplexer (0.3 ns) into the source state flops: about 1.3 ns from the
  dispatch register, and 0.4 ns from the load cancel. Taken part: the routed tags are ready at
  about 1.0 ns; from the select-time wakeup (about 1.2 ns into IS, Select timing) the 8-bit
  compare and the OR over the buses with the cancel of their dependence (0.45 ns) end in the
  slot register. Allocation valid: the branch update's mask-bit select and AND after routing
  (0.3 ns) into the entry valid, write enables and free count. In c + 1 the OR of the slot's
  registered part (an AND-OR over the allocation slots from flops, 0.2 ns) comes before the
  entry's ready bit: the select's source-ready term takes about 0.35 ns instead of 0.15 ns.
  Out-of-context synthesis and timing of this structure: What is built.

Speculative wakeup behind loads and cancel
------------------------------------------

The LSU wakes a load's ``pdst`` in its AG cycle t and, if the data does not come in DC2,
raises ``ld_cancel_i`` on the same pipe in t + 2 (same ``pdst``). Every operand state (queue
sources and busy-table entries) carries two dependence bits per address pipe:

* ``dq0[a]``: the ready bit rests on the load wakeup of pipe a one cycle ago;
* ``dq1[a]``: on the load wakeup of pipe a two cycles ago, which resolves in this cycle.

Each cycle the bits shift (``dq1 <= dq0``, ``dq0 <= 0``). A load wakeup sets ``dq0``. A wakeup
driven at select carries the selected micro-op's dependence (OR over its sources), so a
consumer of a consumer inherits it. When ``ld_cancel_i[a]`` is high, every operand with
``dq1[a]`` loses its ready bit, and a wakeup carrying that dependence is ignored.

A selected micro-op in IS whose dependence resolves as cancelled in the same cycle does not
enter RF; one in RF whose dependence (one cycle older) is cancelled leaves RF invalid. In both
cases its entry turns back to not issued, and its dependent sources are already not ready, so
it waits for the replayed load's next wakeup. Entries are freed only when their micro-op
leaves RF unkilled, which is the point where every load-sourced operand is confirmed (a
micro-op depends at most on loads woken one and two cycles before its select).

The memory queue treats a cancelled micro-op the same way: it returns to its entry and nothing
else is cancelled.

Correctness: a micro-op is issued to a unit exactly when it leaves RF valid, and its entry is
freed in the same cycle; a killed one keeps its entry and is selected again later, so none is
lost or issued twice. A micro-op woken behind a cancelled load is either killed in IS, in RF,
or never became ready, since the chain of select-time wakeups is at most two deep inside the
two-cycle window and each level carries the dependence.

No livelock: a cancelled micro-op does not retry by itself; it waits for a new broadcast of
its tag, i.e. for the LSU to replay the load when the data can arrive, which the LSU
guarantees (a replay after a refill hits).

Memory queue (elm_iq_mem)
-------------------------

The memory queue issues out of order with strictly age-ordered selection, as the address
queue of "MIPS R10000 Uses Decoupled Architecture" (Microprocessor Report, 1994, section
Dynamic Instruction Issue) prioritizes by age and issues out of order only past stalled older
entries: on each address pipe the oldest *ready* entry issues, through an age matrix. Port 0
takes the oldest ready entry and port 1 the oldest of the remaining ready entries (two AND-OR
levels over the 24-entry age matrix, one after the other); when only the last pipe is ready
it takes the oldest.

A load issues ahead of an older store whose address is not known; the LSU's ordering check
flushes from the load when the guess was wrong, and its store-set predictor makes a load that
was caught before wait in the load queue for the address of the youngest older store of its
set (``doc/units/lsu.rst``). A store issues when its base and data registers are both ready
(the store-address / store-data split is not built, see ``doc/known_issues.rst``).

Barriers. An entry is not ready while an older, unissued FENCE or ``at_head`` micro-op (LR,
SC, AMO) is in the queue. A FENCE is ready only when it is the oldest entry, is the last
micro-op selected in its cycle, and while it is in RF nothing is selected; from AG on the
LSU holds ``agu_ready`` low until the fence is satisfied. So no younger memory micro-op is
selected in the fence's own select cycle or after it before it completes. An ``at_head``
micro-op is handled the same way after its select: nothing is selected while it is in RF, and
from AG on the LSU holds ``agu_ready`` low until its head sequencer has performed it
(``doc/units/lsu.rst``, "Acquire and release"). So no younger memory micro-op is performed
before an LR, SC or AMO, whatever its aq and rl bits.

Select rule, per cycle t (what ``elm_iq_mem`` does and the unit bench checks on every cycle
without a load cancel in t - 1 .. t + 1 or a mispredict, flush or reset in t - 2 .. t + 1):

* an entry is *present* from the cycle after its dispatch until its micro-op leaves RF valid
  (its select cycle + 1, the entry is free from select + 2) or it is squashed; it is
  *unissued* until its select cycle (a micro-op cancelled in RF is unissued again);
* an entry is *ready* when it is unissued, every source is available, an ``at_head``
  micro-op is the ROB head, no older present entry is an unissued FENCE or ``at_head``
  micro-op (an ``at_head`` micro-op selected in t still blocks the younger ones in t), a FENCE
  has no older present entry (micro-ops still in RF count), and no FENCE or ``at_head``
  micro-op was selected in t - 1;
* ``agu_ready`` of t decides the pipes: with pipe 0 ready, port 0 takes the oldest ready
  entry and port 1 (pipe 1 ready) the second oldest, none when the oldest is a FENCE; with pipe
  0 not ready, port 1 takes the oldest. The selects of t are exactly these: fewer is a lost
  selection, another entry is an age-order error.

Store-set waits are not a queue rule: a load predicted dependent waits in the load queue
(``doc/units/lsu.rst``), and a pipe slot the LSU keeps for itself (a load replay, for
example) reaches the queue only as ``agu_ready`` low in the select cycle.

The select rule holds in the cycles the bench checks; in a cycle with a load cancel, a
mispredict's update or a flush the select does not see them (Branch kill after the select): a
grant they cancel or kill is dropped at the RF-stage register's input and its port selects
nothing in that cycle.

Stage budget at 2.5 ns (select cycle): ready (source bits, barrier AND-OR over the age row,
about 0.4 ns; no term of the branch update, the load cancel or the flush), first select
(AND-OR over 24 bits, about 0.4 ns), second select (0.4 ns), one-hot to payload mux (about
0.5 ns) into the RF-stage register: about 1.7 ns.

Register files
--------------

==================  ==========================  =========================================
                    Integer (``int_pregs``)     FP (``fp_pregs``)
==================  ==========================  =========================================
size                128 x 64 / 48 x 64          128 x 64 / 40 x 64
read ports          2 per ALU, 2 per address    3 for the FMA port, 2 for the misc port,
                    pipe, 1 for the FP misc     1 per address pipe (FSW, FSD data):
                    port (FMV.W.X, FCVT from    App 7, Mgmt 6
                    int): App 9, Mgmt 5
write ports         1 per ALU (``int_wr_i``),   1 per address pipe (``ld_res_i`` with
                    1 multiplier/divider        ``fp``), 2 FPU (``fpu_res_i`` with ``fp``
                    (``muldiv_wr_i``), 1 per    and ``rd_valid``): App 4, Mgmt 3
                    address pipe, 1 FPU (port
                    1: compares, classify,
                    FMV.X, FCVT to integer):
                    App 6, Mgmt 4
==================  ==========================  =========================================

Parity events (``doc/units/safety.rst``, "Register files"): per file one event a cycle,
registered at the end of RF (``rf_err_o``), with ``rf_err_trap_o`` set when a memory or FPU
micro-op flagged (their completions carry no exception) and ``rf_err_mask_o``, the AND of
those micro-ops' branch masks after the RF cycle's resolution (all ones when none flagged).
Masks of micro-ops in flight nest, so the AND is the oldest such reader's; the safety unit
holds its request until that mask is resolved and drops it when a mispredict squashes the
reader.

The FMA pipe never writes an integer register, so its result has no integer write port.
Both files are packed flop arrays with a write enable per register (a many-ported file is not
a one- or two-port RAM), written from the write register; reads bypass the write buses and
the write register.

Multiplier and divider write port
---------------------------------

The multiplier and the divider of the last ALU share one write port, wakeup bus and
completion path of their own (``muldiv_wr``, ``muldiv_wakeup``), so single-cycle micro-ops on
the last ALU are never held back by a multiply or a divide. Ports between ``elm_issue`` and
``elm_exec``:

* ``div_busy``: the divider holds a divide or one is in EX; with a divide in its own RF stage,
  the integer queue then selects no FuDiv.
* ``div_wb_req``: the divider holds a finished result that has not been given a slot; the
  integer queue then selects no multiply, so the port's wakeup slot (M1) comes free within
  three cycles.
* ``muldiv_stall``: the completion buffer of ``elm_exec`` may not have room for every
  multiply and divide in flight; the queue then selects no FuMul and no FuDiv.

A multiply selected in cycle s wakes in s + 2 (M1) and writes in s + 4 (M3). The divider takes
the slot in a cycle g with no multiply in M1: it wakes in g and writes in g + 2, when no
multiply can write (a multiply writing in g + 2 would have been in M1 in g).

FP issue
--------

Two FP issue ports (``fp_issue_o[0]``: FMA pipe; ``fp_issue_o[1]``: add/convert/compare pipe
and divide/square root), one age-matrix pass each, with the FPU's ready bits as class enables.
The FP queue does not wake at select.

FMA to dependent in four cycles: an FMA issued (F1) in t has its result in the FPU's port-0
result register in t + 4. The FPU announces it on ``fma_wakeup`` in t + 1; an FP-queue source
woken by it is selectable in t + 2, reads in RF in t + 3 and executes in t + 4. In RF the value
is not in any register file yet, so the RF stage marks the source for the FPU's result bypass
instead: ``byp[k]`` is set when source k is an FP source whose tag equals the ``pdst`` of the
early FMA wakeup of two cycles before (a registered copy, ``fma_wake_q2``), and the FPU takes
the operand from its port-0 result register in the first cycle of its pipe. Both FP issue
ports carry the bypass bits. The busy tables, the memory queue and the integer queue hear only
the normal FPU wakeups (two cycles before the result), since their consumers read the register
files.

Per-queue payloads
------------------

Each queue entry and each RF-stage slot holds a payload type of its own (``elm_issue_pkg``):
the fields that the units behind the queue read from ``issue_t.uop``, the source types and
tags register read needs, and ``at_head``, ``rob_idx``, ``pdst`` and ``br_mask`` for select
and squash. Source tags, register files and operand states are in ``elm_iq_src`` (as before);
the class bits of the integer and FP queues are beside the payload. At the end of RF,
``int_uop``, ``mem_uop`` and ``fp_uop`` rebuild the ``uop_t`` of ``issue_t`` with every other
field zero (``iq`` and, for FP, ``fu`` constant; ``is_fence`` from ``fu``); ``issue_t.rm`` is
zero on the ALU and memory ports (FP issue only). The interfaces to ``elm_exec``, the LSU and
the FPU keep their types; the zero fields are constants there.

===============  ==========================================================  =====================
Payload          Fields                                                      Bits; flops (App)
===============  ==========================================================  =====================
``uop_t``        every field of every unit (dispatch; before, every          438
                 queue entry and RF slot)
int_payload_t    ``pc``, ``insn`` (CSR address, tval of an illegal           377; 24 entries +
                 CSR access), ``is_rvc``, ``fu``, ``at_head``, the           2 RF slots
                 ALU, branch, multiply, divide, CSR and system ops,
                 ``is_word``, ``csr_imm``, ``rs1`` (CSR immediate),
                 ``cf_kind``, operand selects, ``imm``, ``rs1_type``,
                 ``rs2_type``, ``rd_type``, ``pred_taken``,
                 ``pred_target``, ``bp_meta``, ``prs1``, ``prs2``,
                 ``pdst``, ``rob_idx``, LQ/SQ tails, ``br_mask``,
                 ``br_tag``
mem_payload_t    ``pc`` (store-set index at AG), ``fu``, ``at_head``,        160; 24 entries +
                 ``mem_size``, ``mem_signed``, ``amo_op``, ``imm``,          2 RF slots
                 ``rs1_type``, ``rs2_type``, ``rd_type``, ``prs1``,
                 ``prs2``, ``pdst``, ``rob_idx``, ``lq_idx``,
                 ``sq_idx``, ``br_mask``
fp_payload_t     ``at_head``, ``fp_op``, ``fp_fmt``, ``fp_int_fmt``,         63; 16 entries +
                 ``rm``, source and destination types, ``prs1`` ..           2 RF slots
                 ``prs3``, ``pdst``, ``rob_idx``, ``br_mask``
===============  ==========================================================  =====================

Widths are ``$bits`` of the package types (Application and Management share them: the index
fields are sized for the largest configuration). Payload flops, Application: integer 26 x 377
= 9,802 bits, memory 26 x 160 = 4,160, FP 18 x 63 = 1,134, together 15,096 bits against
70 x 438 = 30,660 with ``uop_t`` (Management: 8-entry queues, one ALU and one address pipe,
9 x 377 + 9 x 160 + 10 x 63 = 5,463 against 28 x 438 = 12,264). The issue registers at the end
of RF keep ``issue_t``, and synthesis removes their constant fields.

Not narrowed yet: the integer payload carries the prediction state (``pred_target``,
``bp_meta``: 157 bits) and ``insn``, which a branch-information table beside the ROB, read
by ``rob_idx`` at resolution, would hold once per branch instead of once per entry; the
memory payload carries the whole PC, of which the LSU's store-set hash reads only the low
bits (narrowing it is an LSU interface change). Neither is built.

Tests that must pass
--------------------

* dependent ALU chains issue back to back (one cycle between selects);
* oldest-ready-first per port; a ready branch wins ALU 0 over an older ALU micro-op;
* memory queue: the oldest ready entry issues past older waiting ones, two per cycle in
  Application; in every checked cycle the selects are exactly those of the select rule above
  (no lost selection, no other entry); ``agu_ready`` low stops the pipe; an at_head micro-op waits for the head; a
  FENCE issues only as the oldest entry and alone in its select cycle, nothing in the cycle
  after it or after an at_head micro-op's select, and nothing younger passes an unissued FENCE
  or at_head micro-op;
* load wakeup then cancel: the dependent (and its dependent) is killed in RF or IS, is not
  lost and executes once after the replayed wakeup, with the correct data;
* each issue port carries exactly the fields of its queue's payload (the others zero);
* mispredict squash of entries, RF stage and dispatch slots; mask bits clear on resolution;
  flush empties the queues; free counts match the occupancy;
* register-file parity: an injected word flags at every array read of a source the micro-op
  uses (not through a same-cycle bypass, integer register 0 or the FMA result bypass); an
  integer-queue reader carries ``ExcHardwareError``; the event per file names the lowest
  flagged port and its register, ``trap`` when a memory or FPU reader flagged, and
  ``rf_err_mask_o`` the AND of those readers' masks after the RF cycle's resolution
  (``iq_app_parity``, ``iq_mgmt_parity``; every random test checks the events too);
* busy table: dispatch in the cycle of the producer's wakeup sees it ready; intra-group
  dependence not ready;
* bypass: an operand written in the same cycle is returned; integer register 0 reads zero.

What is built
-------------

Built, for both configurations: the queues with the ALU chosen at select
(``elm_iq_age_order``: oldest and second-oldest ready in parallel), the multiplier/divider
write port with its wakeup two cycles ahead and the stall from the completion buffer, the two
FP issue ports with the early FMA wakeup and the operand-bypass bits, the integer write ports
without the FMA pipe's, the busy tables, the register files and the memory-queue interface.
The registered at-head flags are built in the integer, memory and FP queues. Dispatch reads
the busy tables' registered state, with the dispatch cycle's wakeups compared per allocation
slot and registered, and the branch kill after routing (Dispatch and the busy tables). The
select does not see the branch update, nor, in the memory queue, the load cancel and the
flush: their kill is ANDed after it (Branch kill after the select). Not
built yet (``doc/known_issues.rst``): the write register of the register files (the array is
still written from the write buses in their own cycle). The per-queue payloads are built;
their remaining wide fields are listed in Per-queue payloads.

Branch kill after the select: ``make lint`` and ``make elab`` pass; the issue unit bench
(``run_tests.py --unit-only --filter iq_``, six tests, both configurations) passes; the
top-level tests ``bench_sort_hash``, ``bench_daxpy``, ``bench_load_use``, ``bench_branch``,
``bench_fma_chain``, ``bench_alu_chain``, ``rand_alu_mem_a``, ``rand_alu_mem_b``,
``rand_branchy``, ``rand_fp_a``, ``rand_traps``, ``rv64i_branch``, ``rv64m`` and
``irq_load_miss`` (``run_tests.py -j 2 --top-only`` with a list of these lines of
``dv/tests/top.list``) pass in both configurations, 26 of 26, before and after the change. The
figures and the runs' total cycle counts are the same before and after except two:
``bench_sort_hash`` 1.990 IPC (131,320 cycles between its marks, 131,367 before; 271,999
cycles in all, 272,105 before; 25 ordering violations instead of 23) and ``bench_branch``
(Application) 9,013 cycles in all instead of 9,001, with the same 8.000 cycles from branch
resolution to rename. In the cycles of a mispredict's update the ports select in another way
(a killed grant takes a port; a memory-queue grant cancelled by a load stays in its entry), and
what follows is scheduled differently: 12 cycles more in ``bench_branch``, 47 fewer in
``bench_sort_hash``. The lost issue slots, counted in a scratch copy of the tree whose queues
count, per port, the grants cleared after the select and those among them in a cycle with a
live requester for the same port (an upper bound of the slots lost: that requester may be the
one the other port took; the counters are not part of the project): ``bench_branch``
(Application, 451 mispredict updates) 370 killed grants on ALU 0 and 214 on ALU 1, at most 83
(all on ALU 0) with a live requester; Management 388 on its one ALU, none with a live one;
``rand_branchy`` (Application, 103 updates) 61 and 48, ``rand_alu_mem_a`` (98) 70 and 60,
``rv64i_branch`` (49) 40 and 41, none with a live one; ``bench_sort_hash`` (236 updates) 145
and 156, at most 18 with a live one. Memory queue (grants cleared after the select, killed or
cancelled): ``bench_sort_hash`` 18,018 on port 0 and 91 on port 1, at most 4,826 on port 0
with a live requester (in 271,999 cycles; nearly all are grants of micro-ops whose load is
cancelled in the select cycle); 0 to 9 in each of the other tests, none with a live one. The
FP queue: none.

Out-of-context timing of the change, Application (the same flow and script as the figures
below: the stock flow's synth step with ``syn/pnr.mk``, OpenROAD at the slow corner, ideal
clock, no wires, ``syn/elm_unit.sdc``; before is the netlist of the revision this change starts
from, whose issue unit differs from it in comments and assertions only):

================================  ======================  ======================
Figure                            Application before      Application after
================================  ======================  ======================
cells / flops (``synth_stat``)    620,885 / 37,641        624,081 / 37,641
worst register path, slack        -604.7 ps: branch       -506.9 ps:
                                  update to the memory    ``muldiv_stall_i`` to
                                  queue's sources         the memory queue's
                                                          sources
branch update to a queue source   -604.7 ps               +229.1 ps
branch update to the busy         -574.2 ps               no path
tables' state
branch update to the integer      -352.4 ps               +401.6 ps
queue's issued bits
branch update, worst              -604.7 ps               -107.4 ps: memory
                                                          queue's free count
load cancel, worst                -250.9 ps: memory       +129.6 ps: integer
                                  queue's RF payload      queue's free count
``flush_i``, worst                -182.8 ps: memory       +111.0 ps: integer
                                  queue's RF payload      queue's free count
``muldiv_stall_i``, worst         -360.3 ps: memory       -506.9 ps: the same
                                  queue's sources
``div_busy_i``, worst             -360.9 ps: the same     -505.1 ps: the same
dispatch input to a register      -271.6 ps: integer      -287.1 ps: memory
                                  queue's free count      queue's free count
register to register              +580.9 ps               +534.6 ps
worst output                      -287.9 ps:              -249.9 ps: the same
                                  ``rf_inj_fire_o``
================================  ======================  ======================

The branch update no longer reaches the select: its paths into the queue sources, the busy
tables and the issued bits meet, and its worst path left (the kill into the entry valid bits
and the free count) misses by 107 ps with the input at half the period. The unit still misses
out of context by 506.9 ps: every failing register path now starts at ``muldiv_stall_i``, the
completion-buffer stall from ``elm_exec``, which is a class enable of the integer queue's
requests (the multiply and divide classes of the last ALU) and runs through the same chain:
request, select, select-time wakeup, the source compare and ``src_next`` (ending in every
queue's sources, the busy tables at -465.9 ps and the slot registers at -491.8 ps). The
divider's ``div_busy_i`` and ``div_wb_req_i`` (-463.1 ps) take the same path. These paths
failed before as well, behind the branch update's (-360.3 ps), and are 146.6 ps slower in this
netlist; the cause was not traced (one synthesis per revision, flattened cells without names).
They arrive at half the period out of context; in the core their arrival depends on
``elm_exec`` (not timed here). The same kind of change for them (the class enables applied
after the select, or registered one cycle earlier) was not made. The dispatch inputs' worst path (-287.1 ps) and ``rf_inj_fire_o`` (-249.9 ps) are as
before. Management was not synthesized with the change; the whole core was not synthesized
with it.

Dispatch from the registered busy-table state: ``make lint`` and ``make elab`` pass; the issue
unit bench (``run_tests.py --unit-only --filter iq_``, six tests, both configurations) passes;
the top-level tests ``bench_sort_hash``, ``bench_daxpy``, ``bench_load_use``,
``bench_fma_chain``, ``bench_alu_chain``, ``rand_alu_mem_a``, ``rand_alu_mem_b``,
``rand_branchy``, ``rand_fp_a``, ``rand_traps``, ``rv64i_alu``, ``rv64m`` and ``rv64a``
(``run_tests.py -j 2 --top-only`` with a list of these lines of ``dv/tests/top.list``) pass in
both configurations, 24 of 24 (``bench_sort_hash`` and ``bench_daxpy`` are Application only),
with the same cycle counts as the revision before: ``bench_sort_hash`` 1.989 IPC (131,367
cycles), ``bench_daxpy`` 1.792 cycles per element (7,342 cycles), ``bench_load_use`` 2.995
cycles per load (Management 2.999), ``bench_fma_chain`` 3.958 cycles (Management 4.087),
``bench_alu_chain`` 1.036 cycles (Management 1.324). The rest of ``make test`` was not run.

Out-of-context timing of ``elm_issue`` (the stock flow's synth step with ``syn/pnr.mk``, the
command of ``doc/architecture.rst``, "Cell budgets"; OpenROAD at the slow corner, ideal clock,
no wires, ``syn/elm_unit.sdc``: inputs arrive at half the period, reset excluded; ``openroad
-no_init -exit`` on a script that reads the slow-corner Liberty files as ``syn/sta.tcl`` does,
``read_db`` of the flow's ``1_synth.odb``, ``read_sdc syn/elm_unit.sdc``, a false path from
``rst_ni``, then ``report_checks`` and ``find_timing_paths`` to the register data pins and the
outputs, per set of start and end points), before and after this change:

================================  ======================  ======================
Figure                            Management before       Management after
================================  ======================  ======================
cells / flops (``synth_stat``)    148,196 / 13,111        150,473 / 13,201
worst register path, slack        -13.0 ps: branch        +158.9 ps: branch
                                  update to the memory    update to the integer
                                  queue's sources         queue's sources (the
                                                          select loop)
load cancel to a queue source     +404.8 ps               +660.3 ps
to the busy tables' state         +243.4 ps               +182.4 ps
dispatch input to a register      +322.3 ps: memory       +217.3 ps: integer
                                  queue's free count      queue's free count
worst output                      -218.9 ps:              -219.3 ps: the same
                                  ``rf_inj_fire_o``
================================  ======================  ======================

================================  ======================  ======================
Figure                            Application before      Application after
================================  ======================  ======================
cells / flops (``synth_stat``)    606,356 / 37,245        620,885 / 37,641
worst register path, slack        -687.3 ps: branch       -604.7 ps: branch
                                  update to the integer   update to the memory
                                  queue's sources         queue's sources
load cancel to a queue source     -45.6 ps                +430.1 ps
to the busy tables' state         -201.9 ps               -574.2 ps
branch update to the integer      -113.8 ps               -352.4 ps
queue's issued bits (select)
dispatch input to a register      -147.7 ps: memory       -271.6 ps: integer
                                  queue's free count      queue's free count
worst output                      -272.5 ps:              -287.9 ps: the same
                                  ``rf_inj_fire_o``
================================  ======================  ======================

In the Application configuration the change does not close the issue unit: the load cancel's
paths now meet the clock out of context (by 430 ps), but every failing path left starts at the
branch update and runs through the integer queue's select into the busy tables' state, the
queue sources and the allocation slots' registers (-565.8 ps). The select's own paths are
slower in the netlist after the change than before (to the issued bits by 239 ps, to the busy
tables' state by 372 ps, to the queue sources better by 83 ps); the cause was not traced (one
synthesis run per revision, flattened cells without names). The whole Application core was
not synthesized with the change.

Management: the worst register path after the change is the select loop (branch update into
the integer queue's requests, select, the select-time wakeup, the source compare and
``src_next``), which no dispatch path joins any more; the load cancel's path to a queue source
is 0.25 ns shorter. The dispatch inputs' worst path is 105 ps longer (124 ps in Application):
the kill now follows the routing, so the routed branch mask, the branch update's mask-bit
select and the allocation valid lie in series before the free count (with the inputs at half
the period out of context; in the core the mask comes from rename's dispatch register through
rename's own update by the branch resolution, not timed here). The worst output, the register
file's injection report ``rf_inj_fire_o``, misses its half-period budget before and after;
this change does not touch it.

The whole core has not been synthesized with this change: ``make sta SYN_CFG_ID=1`` of the
revision before (whole-core Management netlist) misses in the issue unit by 28.2 ps, from the
D-cache's DC2 register through the LSU's cancel (at the issue unit's port at 1.59 ns) and the
busy table's next state, dispatch and the FP queue's entry write into its sources (0.93 ns in
the issue unit); the cancel's path in the issue unit now ends in the entry write multiplexer,
about 0.5 ns out of context, which would leave that path about +0.4 ns: an estimate, not a
measurement.

The registered at-head flags and the bench's drive of commit's next-cycle head (the head of a
cycle is the one the bench announced as next in the cycle before) pass ``make lint``, ``make
elab``, the issue unit bench (``iq_*``, both configurations) and the top-level tests of ``make
test``; the runs listed below are of the version before them.

Run: Verilator ``--lint-only -Wall`` and slang on both configurations, ``make elab``, and the
unit bench ``dv/unit/issue`` (random traffic with load cancels, mispredicts, flushes, resets,
divider and completion-buffer stalls, every clean memory select cycle against the select rule,
every issue port against its payload's fields; the chain test: dependent ALU selects one
cycle apart, load-to-use three cycles, FMA to dependent FMA four cycles through the bypass):
all six tests pass in both configurations. Top-level tests of ``dv/tests/top.list`` whose
names contain rv64, sort, bench or rand (31 lines, run by ``dv/scripts/run_tests.py
--top-only``, the runner of ``make test``): Application 26 passed and 5 known failures
(``bench_daxpy``, ``bench_stream``, ``irq_random``, ``irq_random_fast``, ``irq_random_safe``),
Management 27 passed. The rest of ``make test`` was not run for this version. Top-level
figures (``bench_alu_chain``, ``bench_fma_chain``): 1.044 cycles per dependent ADD (target at
most 1.1) and 3.974 cycles per dependent FMADD.D (target at most 4.1) in Application; 1.310
and 4.062 in Management (not checked there). No synthesis of that version was run; the stage
budgets of this document are planning estimates, the out-of-context figures above are
measured.

Assumptions on neighbouring units (checked by assertions where possible): ``ld_cancel`` comes
exactly two cycles after ``ld_wakeup`` on the same pipe with the same ``pdst``; a load, FPU
or divider micro-op killed by a mispredict or flush wakes nothing afterwards; ``agu_ready`` and
``fpu_ready`` are sampled in the select cycle, two cycles before the micro-op reaches the unit.
Destinations of squashed micro-ops stay busy until rename allocates them again (dispatch then
marks them busy anyway), and so do the destinations of dispatch slots killed in their dispatch
cycle; a killed grant's select-time wakeup may mark its destination ready instead. Either way
no live micro-op reads such a register before rename allocates it again.

Not built: payload RAMs. The queue payload is held in flops; in Application the integer and
memory queues' payloads (24 x 377 and 24 x 160 bits) are larger than 4,096 bits. A banked payload RAM needs one write port per
dispatch slot and one read port per issue port, which the RAM wrappers do not offer.
