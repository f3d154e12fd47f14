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
elm_issue_dispatch  squash of dispatch slots, busy-table reads, same-group dependences,
                    routing into allocation slots, integer port assignment
elm_issue_pkg       internal types: speculative wakeup bus, operand state and its next-state
                    function (shared by the busy tables and every queue operand)
elm_busy_table      one per register file: ready bit and load-dependence bits per register
elm_iq_age          integer and FP queues: free-vector allocation, age matrix, select
elm_iq_mem          memory queue: free-vector allocation, age matrix, oldest-ready select with
                    barriers (FENCE, ROB-head operations), two per cycle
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
FP (elm_iq_age)        16 entries,      8 entries,     oldest ready whose FPU pipe is ready
                       1 port           1 port
=====================  ===============  =============  ==========================================

Each entry holds the full ``uop_t`` (payload), a valid and an issued bit, and per source its
physical tag, register file, ready bit and load-dependence bits. The integer queue also holds
the ALU port of the entry and its class (single-cycle, branch, multiply, divide); the FP queue
holds the FPU pipe (FMA: FMADD..FNMADD, FADD, FSUB, FMUL; divide/square root: FDIV, FSQRT;
misc: everything else).

Dispatch
  A slot of ``dis_valid_i`` whose ``uop.iq`` names a queue takes the next free entry of that
  queue. Slots going to one queue are numbered in program order by a prefix count; the integer
  and FP queues give the k-th one the k-th free entry, found by a chain of priority encoders on
  the registered free vector, and tell the age matrix the program order; the memory queue does
  the same with an age matrix of its own (it needs the second-oldest ready entry). Rename only
  dispatches when ``*_iq_free_o`` covers the group; the counts are registered and include the
  allocations and frees of the previous cycle. Slots killed by a same-cycle mispredict or by
  ``flush_i`` are not written; surviving slots have ``br_mask`` updated.

Port assignment (integer queue, at dispatch)
  FuBranch and FuCsr: ALU 0. FuMul and FuDiv: the last ALU (ALU 1 in Application, ALU 0 in
  Management). FuAlu: alternating between the ALUs, the k-th FuAlu of the cycle taking
  ``toggle ^ k[0]``; the toggle flips with the parity of the FuAlu count. Fixing the port at
  dispatch keeps the two selects independent (one age-matrix pass each) inside the wakeup loop.

at_head micro-ops
  An entry with ``uop.at_head`` requests only while ``commit_i.head_valid`` and
  ``commit_i.head_idx == uop.rob_idx``.

Squash
  An entry, a register-read stage slot or a dispatch slot with ``br_killed(br_mask,
  br_update_i)`` is dropped in the same cycle; on a correct resolution the mask bit is cleared
  everywhere. ``br_update_i`` comes from a register in ``elm_exec`` (the cycle after the
  branch's EX). ``flush_i`` empties every queue and the register-read stage and marks every
  register ready (after a flush only architectural mappings are live, and every one of them
  has been written).

Wakeup, select and register read
--------------------------------

Pipeline of one micro-op: DS (entry written) -> IS (select) -> RF (register read) -> EX.

Wakeup buses (tag broadcast), ``NumWake = 2 * num_alus + num_agus + 2``:

* one per ALU, driven at select for single-cycle micro-ops (FuAlu, FuBranch, FuCsr) with an
  integer destination: selected in cycle c, the result is written by ``elm_exec`` in EX (c + 2)
  and the dependent, selected in c + 1, reads it through the bypass in its RF (c + 2);
* ``int_wakeup_i`` from ``elm_exec`` (multiplier at its first stage, divider when it writes);
* ``ld_wakeup_i`` from the LSU in the load's AG cycle (result in DC2, two cycles later);
* ``fpu_wakeup_i`` from the FPU (integer or FP destination per ``fp``).

A source matches a bus when ``valid``, ``fp`` equals the source's register file and ``pdst``
equals its tag. The ready bits are registered, so a broadcast in cycle c makes the dependent
selectable in c + 1.

Timing inside the 2.5 ns cycle (IS; planned, no timing run yet): ready flops -> request (AND of
source ready bits, port and class enables) -> age-matrix select (one AND-OR over 24 bits) ->
branch-first choice on ALU 0 -> one-hot mux of ``pdst`` and dependence bits -> 7-bit tag
compare in every source of every entry and in the busy table -> ready flop. The payload mux
(one-hot AND-OR of ``uop_t``) runs in parallel into the RF-stage register. The memory queue and
the FP queue do not wake at select, so their select is outside this loop.

Register read (RF): the RF-stage register holds the selected micro-op and its entry index;
``elm_prf`` reads the array with the source tags and returns, per read port, the data of a
write port of the same cycle with the same tag instead of the array. This is the whole bypass
network: ``elm_exec`` drives its ALU results on ``int_wr_i`` combinationally in EX, loads
write in DC2, the multiplier in its last stage. The ``issue_t`` outputs are registered at the
end of RF. Critical path of RF: ALU adder in EX -> ``int_wr_i`` -> tag-matched bypass mux ->
``issue_t`` flop.

Busy tables
  One ``elm_busy_table`` per register file (``int_pregs`` and ``fp_pregs`` entries). A
  dispatched ``pdst`` becomes busy; a wakeup makes it ready; a cancel makes it busy again (see
  below). Dispatch reads the table's next state, i.e. the registered state combined with the
  wakeups and cancels of the same cycle, so no wakeup is lost between rename and the entry
  write. A source that names the ``pdst`` of an older slot of the same group is not ready.
  Integer physical register 0 is the constant zero: always ready, reads zero, writes to it are
  dropped; rename maps x0 to it and never allocates it. FP register 0 is an ordinary register.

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
selected in the fence's own select cycle or after it before it completes.

Stage budget at 2.5 ns (select cycle): ready (source bits, barrier AND-OR over the age row,
about 0.4 ns), first select (AND-OR over 24 bits, about 0.4 ns), second select (0.4 ns),
one-hot to payload mux (about 0.5 ns) into the RF-stage register: about 1.7 ns.

Register files
--------------

==================  ==========================  =========================================
                    Integer (``int_pregs``)     FP (``fp_pregs``)
==================  ==========================  =========================================
size                128 x 64 / 48 x 64          128 x 64 / 40 x 64
read ports          2 per ALU, 2 per address    3 for FP issue, 1 per address pipe (FSW,
                    pipe, 1 for FP issue        FSD data): App 5, Mgmt 4
                    (FMV.W.X, FCVT from int):
                    App 9, Mgmt 5
write ports         1 per ALU (``int_wr_i``),   1 per address pipe (``ld_res_i`` with
                    1 per address pipe          ``fp``), 2 FPU (``fpu_res_i`` with ``fp``
                    (``ld_res_i``), 2 FPU       and ``rd_valid``): App 4, Mgmt 3
                    (``fpu_res_i`` to int):
                    App 6, Mgmt 4
==================  ==========================  =========================================

Both files are packed flop arrays with a write enable per register (a many-ported file is not
a one- or two-port RAM). Reads are write-through: the same-cycle bypass.

Multiplier and divider write-port reservation
---------------------------------------------

Added ports between ``elm_issue`` and ``elm_exec``:

* ``div_busy``: the divider holds a divide or one is in EX; with a divide in its own RF stage,
  the integer queue then selects no FuDiv.
* ``div_wb_req``: the divider holds a finished result; the integer queue then selects no
  single-cycle micro-op and no multiply for the last ALU, so a write slot on that port comes
  free within four cycles.

A multiply selected in cycle s writes in s + 4, the EX cycle of a single-cycle micro-op
selected in s + 2; the issue unit keeps a two-bit shift register and selects no single-cycle
micro-op for the last ALU in s + 2.

Tests that must pass
--------------------

* dependent ALU chains issue back to back (one cycle between selects);
* oldest-ready-first per port; a ready branch wins ALU 0 over an older ALU micro-op;
* memory queue: the oldest ready entry issues past older waiting ones, two per cycle in
  Application; ``agu_ready`` low stops the pipe; an at_head micro-op waits for the head; a
  FENCE issues only as the oldest entry and alone in its select cycle, nothing in the cycle
  after it, and nothing younger passes an unissued FENCE or at_head micro-op;
* load wakeup then cancel: the dependent (and its dependent) is killed in RF or IS, is not
  lost and executes once after the replayed wakeup, with the correct data;
* mispredict squash of entries, RF stage and dispatch slots; mask bits clear on resolution;
  flush empties the queues; free counts match the occupancy;
* busy table: dispatch in the cycle of the producer's wakeup sees it ready; intra-group
  dependence not ready;
* bypass: an operand written in the same cycle is returned; integer register 0 reads zero.

What is built
-------------

Built: everything above, for both configurations. Run: Verilator ``--lint-only -Wall`` and
slang on both configurations, Yosys ``read_slang -DSYNTHESIS`` + ``proc`` + ``check -assert``
(no latch) on both, and a directed smoke test kept outside the repository (dependent chain
back to back, load wakeup with cancel and replay, mispredict squash, branch priority on ALU 0,
in-order memory issue, multiply and divide). The committed queue testbench, the coverage and
the timing of the select loop are not done yet.

Assumptions on neighbouring units (checked by assertions where possible): ``ld_cancel`` comes
exactly two cycles after ``ld_wakeup`` on the same pipe with the same ``pdst``; a load, FPU
or divider micro-op killed by a mispredict or flush wakes nothing afterwards; ``agu_ready`` and
``fpu_ready`` are sampled in the select cycle, two cycles before the micro-op reaches the unit.
Destinations of squashed micro-ops stay busy until rename allocates them again (dispatch then
marks them busy anyway).

Not built: payload RAMs. The queue payload is held in flops; in Application a queue's payload
(24 x ``uop_t``) is larger than 4,096 bits. A banked payload RAM needs one write port per
dispatch slot and one read port per issue port, which the RAM wrappers do not offer.
