Commit: reorder buffer, retirement, traps and CSRs
==================================================

The commit unit (``rtl/commit``, top module ``elm_commit``) holds the reorder buffer (ROB),
retires micro-ops in program order, takes exceptions and interrupts at the ROB head, executes
the operations that only commit can perform (xRET, WFI, FENCE.I, SFENCE.VMA), owns the CSR
file and drives the retire trace. It refines the protocols of ``doc/architecture.rst``; the
CSRs themselves are listed in ``doc/registers.rst``.

.. contents::
   :local:

Modules
-------

==================  ==========================================================================
Module              Function
==================  ==========================================================================
elm_commit          top: retire selection, head sequencing, flush and redirect, trace, LSU
                    interface
elm_rob             entry state, pointers, dispatch, completion, mispredict recovery, the
                    oldest-exception record
elm_rob_bank        one payload bank: ``elm_ram_2p`` with write-to-read forwarding
elm_trap            interrupt selection and priority, delegation, trap vector
elm_csr             CSR file, privilege level, trap and xRET state updates, access checks
elm_csr_counters    ``mcycle``, ``minstret``, ``mcountinhibit``, ``time`` and the hardware
                    performance counters ``mhpmcounter3..10`` with ``mhpmevent3..10``
elm_commit_pkg      types local to the unit (payload, head view, trap event)
==================  ==========================================================================

ROB organisation
----------------

=====================================  ====================  ====================
Parameter                              Application           Management
=====================================  ====================  ====================
entries (``Cfg.rob_entries``)          96                    32
banks = dispatch width                 4                     2
rows per bank                          24                    16
allocated per cycle                    up to 4               up to 2
retired per cycle (``retire_width``)   up to 4               up to 2
completion ports                       2 ALU, 2 AGU, 2 FPU   1 ALU, 1 AGU, 2 FPU
=====================================  ====================  ====================

The ROB is a circular buffer with a head (oldest), a tail (next free entry) and an occupancy
count. Entry ``e`` lives in bank ``e mod DecodeWidth`` at row ``e / DecodeWidth``; the dispatch
width is a power of two, so bank and row are bit fields of the index. Any ``DecodeWidth``
consecutive entries lie in distinct banks, so dispatch writes at most one entry per bank and
retirement reads at most one entry per bank each cycle.

Index arithmetic is modulo the entry count (96 is not a power of two). It uses no divider: an
increment is an add followed by a compare with the size and a conditional subtract, and the
age of an entry is ``idx - head`` plus the size when ``idx < head``.

State per entry is split by who writes it:

* Payload, written once at dispatch (PC, instruction bits, destination mapping ``rd_type``,
  ``rd``, ``pdst``, ``stale_pdst``, ``sys_op``, memory class and size, the exception decode
  found, ``at_head``): one ``elm_rob_bank`` per bank (RAM, 135 bits per entry). The read is
  launched one cycle ahead with the next head, so the head entries are available at the start
  of the cycle; a write to the row being read in the same cycle is forwarded.
* Status, written by dispatch and by any completion port: flops per entry (done, exception
  from execution, refetch, device load, FP flags, completing port number).
* Trace data (result value, memory address, store data): one RAM per completion port and bank,
  written only by that port, read in the retire cycle and delivered with the registered trace
  one cycle later. Integer and FPU ports store the result (64 bits), address-pipe ports the
  result, address and store data (192 bits).
* Exception value: a single oldest-exception record (index, cause, tval). A completion with an
  exception is registered first (one register per completion port) and competes in the next
  cycle, from flops, with the record by age; the older one stays. A mispredict clears it when
  it is younger than the branch; it is cleared once its entry is no longer in the buffer (the
  entry retired: checked from the head and count registers, one cycle after the retirement,
  long before the index can be reused), and by a flush. It always describes the oldest
  excepting entry, which is the only one that can trap.

Dispatch
  Valid dispatch slots are contiguous from slot 0 and slot ``k`` gets entry ``tail + k``
  (rename assigns the same index; an assertion compares). Micro-ops with ``iq == IqNone`` or a
  decode exception are marked done at dispatch. The tail advances by the number of valid slots.
  Dispatch is ignored in the cycle of a mispredict broadcast (the slots belong to the killed
  path) and in the flush cycle.

Completion
  Every valid ``int_cpl``, ``mem_cpl`` and ``fpu_res`` without an exception sets done for its
  entry and records refetch, device load, FP flags and the completing port at once. A
  completion with an exception (``fpu_res.illegal`` is an illegal-instruction exception) is
  registered and sets done, the exception bit and the other status in the next cycle, together
  with the exception record, unless its entry was killed in between (mispredict: its age is
  then beyond the count; flush). So the head never sees an excepting entry done before the
  record holds it, and the record's select starts from flops. An excepting entry therefore
  reaches the head one cycle later than a plain one; it traps, which costs a flush anyway.

Mispredict
  ``br_update.valid && mispredict`` sets the tail to ``br_update.rob_idx + 1``; the count
  becomes the branch's age plus one minus the entries retiring in the same cycle (the branch
  itself cannot retire in its resolution cycle: its completion lands at the same edge).

``rob_free_o`` is a register holding the number of free entries after the last edge; rename
dispatches against it without seeing the same-cycle retirement.

Retire rules
------------

Slot ``k`` looks at entry ``head + k``. A slot retires when it and every older slot in the
group are valid, done, raise no exception, need no refetch, have ``sys_op == SysNone`` and are
not CSR accesses, and the group holds at most one store (store, SC or AMO). A CSR access and
every ``sys_op`` are handled only in slot 0 and end the group. When a slot retires:

* ``retire_o[k]`` gives its destination mapping to rename (``stale_pdst`` is freed);
* loads (``FuLoad`` and LR) are counted in ``lsu_o.ld_count``, a store/SC/AMO raises
  ``lsu_o.st_valid``;
* its FP flags are ORed into ``fflags``; an FP destination or nonzero flags set
  ``mstatus.FS = Dirty``;
* ``minstret`` (and ``instret``) count it, unless the CSR instruction itself wrote
  ``minstret``.

``lsu_o.head_valid``/``head_idx`` come from registers: at-head operations (CSR, AMO/LR/SC,
device loads) issue only when their index equals ``head_idx``. ``head_valid`` is the head
permission (the ROB is not empty and ``head_hold`` is clear) in a register of its own, loaded
with its next value; ``lsu_o.head_valid_next``/``head_idx_next`` are the values these two
registers take at the end of the cycle (the ROB's next head and next emptiness, and the next
``head_hold``), so a consumer can register its own at-head check one cycle early (the issue
queues do, ``doc/units/issue.rst``). The next emptiness is computed without the branch kill:
a mispredicted branch is in the ROB and does not retire in its resolution cycle, so the ROB
stays non-empty after a kill whatever the dispatch; an assertion checks it against the next
count.

Head sequencing
---------------

Each cycle slot 0 is classified in this order:

0. WFI, done and legal: it retires as soon as an interrupt is pending in ``mip & mie``; an
   enabled interrupt is then taken before the next instruction (``epc`` = the PC after WFI).
1. Interrupt: an enabled interrupt is pending (see below) and the head is interruptible: trap
   before the head instruction, ``epc`` = its PC, ``tval`` = 0.
2. Not done: wait.
3. Exception: trap with the decode cause, else the recorded cause. ECALL's cause follows the
   privilege level (8, 9, 11). ``tval``: instruction bits for illegal instructions, PC for
   EBREAK, PC (plus 2 for a fault on the second parcel) for fetch faults, 0 for ECALL, the
   address from the completion otherwise.
4. Refetch: flush, redirect to the entry's own PC, nothing retires.
5. ``sys_op``:

   ==========  =====================================================================
   ECALL       trap, cause by privilege
   EBREAK      trap, cause 3, tval = PC
   MRET        illegal below M; else retire, privilege from MPP, MIE from MPIE,
               MPIE = 1, MPP = U, MPRV cleared when MPP is not M; redirect to mepc
   SRET        illegal in U, or in S with TSR; else retire, privilege from SPP, SIE
               from SPIE, SPIE = 1, SPP = U, MPRV cleared; redirect to sepc
   WFI         illegal in U, or below M with TW; else wait until ``mip & mie`` is
               nonzero (global enables ignored), then retire like a NOP (step 0)
   FENCE.I     raise the clean request ``dc_clean_o`` (a register: from the cycle
               after the FENCE.I is ready at the head until the cycle after the head
               changes), wait for it and ``sq_drained_i`` together, retire, pulse
               ``ic_invalidate_o``, flush, redirect to PC + 4 (PC + 2 compressed)
   SFENCE.VMA  illegal in U, or in S with TVM; else wait for ``sq_drained_i``, retire,
               flush, redirect to the next PC; ``sfence_o`` (below) tells the MMU
               which translations to drop
   ==========  =====================================================================

6. CSR access: retires alone; if it wrote a CSR (recorded when ``csr_req`` was accepted),
   flush and redirect to the next PC.
7. Otherwise the group retires as above.

An illegal MRET/SRET/WFI/SFENCE.VMA is an illegal-instruction trap with ``tval`` = the
instruction bits.

Traps
  The trap goes to S mode when the current privilege is below M and the cause is delegated
  (``medeleg`` for exceptions, ``mideleg`` for interrupts), else to M. M trap: ``mepc``,
  ``mcause``, ``mtval``, MPIE = MIE, MIE = 0, MPP = privilege. S trap: ``sepc``, ``scause``,
  ``stval``, SPIE = SIE, SIE = 0, SPP = privilege. Target: ``xtvec`` base, plus
  4 x cause for interrupts in vectored mode. Nothing retires in a trap cycle; the trace reports
  the trap in slot 0 (``trap = 1``, ``interrupt``, ``cause``, ``tval``, PC and instruction of
  the head).

Interrupts
  ``mip`` bits: MEIP, MTIP and MSIP follow the machine lines (read-only); SEIP, STIP and SSIP
  read as the OR of the supervisor line and a software-written bit (only the software bit takes
  part in a CSR read-modify-write); bit 16 (``IrqBusErr``) is set by ``bus_err_irq_i`` and
  cleared by software. The six lines are registered once at the input, and the interrupt
  choice (cause, target mode, vector) is registered again, so a line change reaches the head
  two cycles later. Every change of the CSR state that the choice depends on (trap, xRET, CSR
  write) is followed by a cycle without an interrupt (the flush cycle, or the CSR instruction
  still at the head), so a registered choice is never stale; an assertion checks this. An
  interrupt is enabled for M when it is pending in ``mip & mie``, not delegated, and the
  privilege is below M or ``mstatus.MIE`` is set; for S when delegated, privilege below S, or S
  with ``mstatus.SIE``.
  M-level interrupts win over S-level ones; within a level the order is MEI, MSI, MTI, SEI, SSI,
  STI, then 16.

  The head is interruptible when the ROB is not empty and either the head has never had the
  head permission (below), or it is not an at-head micro-op (AMO, LR, SC, SFENCE.VMA: it may
  already have executed; a CSR access only once it has written), not an incomplete store (it
  may be a device store under way), and not a completed device load (its side effect
  happened; it must retire).

  Head permission. ``lsu_o.head_valid`` (with ``head_idx``) is the permission for the head:
  the issue queues send an at-head micro-op (AMO, LR, SC, CSR access, SFENCE.VMA) only in a
  cycle in which it is high for its entry, and the LSU starts a device load, a device store or
  an access crossing a doubleword only then. In the cycle *t* in which an interrupt (or the
  safety unit's hardware-error request) is pending, commit sets ``head_hold`` for *t* + 1
  (``lsu_o.head_valid`` low) when the head changes at the end of *t* (a retirement), when the
  ROB is empty, when the head is a load that has not completed, or when the head has not had
  the permission since it became the head (``head_granted``, set by every cycle with
  ``lsu_o.head_valid`` high, cleared when the head changes). A head in *t* + 1 with
  ``head_hold`` set and ``head_granted`` clear has never had the permission: nothing of it can
  have started, whatever it is, and the interrupt is taken before it. The hold is not kept for
  a head that it cannot make interruptible (an at-head micro-op or a store that had the
  permission, a device load already sent), so that head gets the permission back in the next
  cycle and completes.

  A load at the head that has not completed, a cacheable load waiting for its miss or a device
  load not yet sent, does not hold the interrupt back even after it had the permission: in *t*
  + 1 it is interruptible unless a device access was accepted since the head last changed
  (``dev_start_i``, the device port handshake in ``elm_core``; device accesses start only for
  the head, one at a time; the flag clears with a retirement or a flush). The trap flushes the
  load; it executes again after the handler returns, like any instruction after the
  interrupted one. Only a device load already sent keeps the interrupt waiting: it completes
  and retires first (its device read has happened).

  An interrupt therefore never waits on a stream of younger instructions: a loop of AMOs,
  LR/SC pairs, device stores or crossing accesses lets through at most the one operation that
  holds the permission when the interrupt becomes pending; the instruction after it becomes
  the head under the hold and is interrupted.

  Bound (cycles from the line change at the port to the trap decision at the head): 2 (input
  register and the registered choice) + 1 (``head_hold``) when the head is a waiting load, a
  plain instruction, a CSR access that has not written, or a head that has not had the
  permission. When the head had the permission and is an at-head micro-op, an incomplete
  store or a device load already sent: 2 + its own completion + 1 (the next head, under the
  hold). Its completion is bounded: a device load or store under way waits for its response
  (bounded by the bus response timeout when one is set, ``msafebto``); an incomplete store
  that is not a device store issues within the issue-queue latency (its operands are ready
  once it is the head) and completes at address generation; a crossing store, an AMO, LR or SC
  waits for its cache accesses, at worst a miss each (bounded by the bus response timeout
  likewise). With an empty ROB the interrupt is taken before the next instruction that reaches
  the head, one cycle after it arrives.

CSR execution
-------------

ALU 0 sends ``csr_req`` in the EX cycle of a CSR instruction, which is then the ROB head (it
issues only at the head); ``csr_rsp`` is combinational: old value and ``illegal`` (no such CSR,
privilege below ``addr[9:8]``, write to a read-only address ``addr[11:10] == 2'b11``, FP CSR
with ``FS = Off``, counter not enabled by ``mcounteren``/``scounteren``, ``satp`` in S with
``TVM``). A legal write takes effect at the end of that cycle; ALU 0 completes the instruction
(with an illegal-instruction exception when ``illegal``). The unit records that the head CSR has
written, and whether the written CSR is one that flushes; interrupts stay blocked while the
head is a CSR access that has written.

Flush rule: a retiring CSR write flushes the pipeline and refetches the next instruction only
when younger instructions, already fetched, decoded or issued, may have used the old value
(``elm_commit_pkg::csr_write_flushes``):

===============================================  ===============================================
CSR                                              Why younger instructions depend on it
===============================================  ===============================================
``mstatus``, ``sstatus``                         MPRV, MPP, SUM, MXR (translation of younger
                                                 accesses), FS (decode of FP instructions), MIE
                                                 and SIE (interrupt enables), TVM, TW, TSR
``satp``, ``menvcfg``                            translation of younger fetches and accesses
``pmpcfg0..3``, ``pmpaddr0..63`` (0x3A0-0x3EF)   protection of younger fetches and accesses
``frm``, ``fcsr``                                FP instructions read ``frm`` at issue
``mie``, ``mip``, ``mideleg``, ``sie``, ``sip``  interrupt enables, pending bits and delegation
===============================================  ===============================================

Every other CSR write retires without a flush: ``mscratch``, ``sscratch``, ``mepc``, ``sepc``,
``mcause``, ``scause``, ``mtval``, ``stval``, ``mtvec``, ``stvec``, ``medeleg``, ``mcounteren``,
``scounteren``, ``mcountinhibit``, the counters and events, ``fflags`` and the custom safety
registers. They are read only by instructions at the ROB head (CSR accesses, xRET, the trap
logic), which execute after the write; ``fflags`` is accumulated at retirement, in order; the
registered interrupt choice is never taken in the cycle after a CSR write (the CSR instruction
is still the head then). Such a CSR instruction costs its issue at the head and one retire
cycle instead of the flush and refetch (about 8 cycles more).

Flush protocol
--------------

The event is decided in cycle t from registered state; CSR and privilege updates, the ROB
reset (head = tail = 0, empty) and the redirect target are written at the end of t.
``flush_o`` is high for exactly cycle t + 1, with ``redirect_o`` (``valid``, ``target``,
``from_branch = 1``, ``bp_meta`` of the head instruction, ``cf_kind = CfNone``, ``taken = 0``)
and, for FENCE.I, ``ic_invalidate_o``. In t + 1 the ROB ignores dispatch,
completions and branch updates; from t + 2 no micro-op of the old path may complete. Events
that flush: every trap, MRET, SRET, FENCE.I, SFENCE.VMA, a retiring CSR write, and refetch.
The retirements of cycle t (an xRET, FENCE.I, SFENCE.VMA or CSR) are on ``retire_o`` in t, so
the architectural map rename copies in t + 1 includes them.

Predictor repair: every flush carries the ``bp_meta`` that the front end recorded for the head
instruction (history just before it, return stack pointer, top entry and its written bit), so
the front end discards the history and return-stack updates of the squashed younger path
(``doc/units/frontend.rst``, "Prediction and repair"). ``cf_kind = CfNone`` restores that
state without a push, pop or history bit: right for a trap or refetch before the head, and for
a flush after a retiring xRET, fence or CSR write, none of which is a branch. ``bp_meta`` is
kept in a bank of its own per ROB bank (35 bits per entry, ``bp_meta_t``, written at dispatch with the
payload, read one cycle ahead like it); only slot 0's is used, registered with the redirect
target.

Timing inside 2.5 ns
--------------------

* Retire selection: status flops and payload RAM data (about 0.22 ns after the clock) ->
  per-slot ready -> prefix AND over the slots -> retire count -> next head (add, compare,
  subtract on 7 bits) -> payload RAM read address. Estimated 1.8 ns at the slow corner.
* Oldest-exception record: from flops only (the registered excepting completions, the record,
  head and count): per-candidate age (7-bit subtract, about 0.4 ns), the in-buffer compare
  (7-bit), a pairwise age matrix over the record and the completion ports (7 candidates in
  Application: one 7-bit compare level), AND-OR select of cause and tval into the record:
  about 1.5 ns. The completion ports themselves only load the per-port registers.
* Head hold for interrupts: the registered interrupt choice, the head slot's status flops and
  payload RAM data (0.22 ns) -> a few gates -> ``head_hold`` flop; ``lsu_o.head_valid`` is the
  AND of two flops. The interruptible term adds two flop inputs to the event select.
* Performance counters: event pulses in flops -> 16:1 event select by ``mhpmevent`` (flops)
  -> 64-bit incrementer (a carry chain no longer than the 64-bit ``mcycle`` one, about 1.4 ns)
  -> counter flop. The CSR read multiplexer grows by 16 registers (counters and events),
  decoded by ``addr[2:0]`` and the group.
* Head permission: ``head_hold`` and ``head_granted`` are flops; their next state is the
  registered interrupt choice, the head's status and payload bits and the retire count
  (already on the retire-selection path) through a few gates. ``head_fresh`` is the AND of
  two flops and the slot-0 valid bit.
* Trap target: the interrupt vector (``xtvec`` base + 4 x cause) is computed from registers
  into its own register one cycle ahead; the exception vector is the base alone. The redirect
  register takes a multiplexer of registered values and the head PC + 2/4.
* ``csr_rsp`` is an address decode and an AND-OR read mux of registers, combinational into
  ALU 0's EX stage. The safety unit's CSRs (0x7C0-0x7CA) are on that multiplexer as registered
  words of the unit's ``safe_csr_view_i``; no read waits on logic inside the safety unit.
* ``mcycle`` and ``minstret`` are 64-bit incrementers (constant or 0..4 addend). The retire
  count is registered before the ``minstret`` add, so a retirement reaches ``minstret`` one
  cycle later; a CSR instruction executes at the earliest two cycles after the last older
  instruction retired (an assertion checks), so every read sees the exact count.
* Outputs ``retire_o`` and ``lsu_o.ld_count/st_valid`` are combinational from the retire
  selection; ``flush_o``, ``redirect_o``, ``ic_invalidate_o``, ``rob_tail_o``, ``rob_free_o``,
  ``lsu_o.head_valid``/``head_idx``, ``dc_clean_o`` and the trace slot fields are registers.
  ``lsu_o.head_valid_next``/``head_idx_next`` are combinational from the retire count, the
  dispatch valid bit, the flush and the next ``head_hold``. The trace data fields come from
  the trace RAMs through a port mux.

Fan-out of the head and of head-derived control. The ROB head pointer, the head permission
and every signal that commit derives from the head entry fan out into other units (the LSU's
queues and pipes, the walker port, every issue-queue entry). The rule: none of them reaches a
consumer combinationally from the head slot's view (the payload bank multiplexer selected by
the head pointer, the status bits, the exception decode); commit sends registers, and a
consumer that compares the head against many entries either registers the compare one cycle
early from ``lsu_o.head_*_next`` (one flag per entry, loaded for the entries present and for
the allocations) or compares against a registered copy next to it. Each such register or
flag carries an assertion that it equals the signal or compare it replaces in every cycle, so
function is exact: no micro-op issues as the head, and no clean request or permission stands,
in a cycle in which the combinational form would not. Budgets at the slow corner:

======================================  ====================================================
Path                                    Budget
======================================  ====================================================
head slot view to ``dc_clean_o``        status flops and payload RAM data (0.22 ns), the
                                        bank multiplexer (0.2 ns), exception decode and the
                                        head-change term (0.6 ns), into the flop: 1.2 ns
retire count to ``head_*_next``         the retire selection and the head add (1.8 ns,
                                        the estimate above; the emptiness compare and
                                        ``head_hold`` run in parallel), at the port by
                                        1.9 ns, leaving 0.6 ns to the consumer's flags (a
                                        7-bit compare, its fan-out and a 2:1 choice for
                                        the allocations, 0.5 ns in the issue queues)
``lsu_o.head_valid``/``head_idx``       clock to output of a flop: the whole cycle is the
                                        consumer's
======================================  ====================================================

The registered clean request delays a FENCE.I by one cycle; the registered permission changes
no cycle of the head sequencing (the flop is loaded with the AND that fed the port before).

These are design estimates. The registered permission, clean request and next-cycle head pass
``make lint``, ``make elab`` and the top-level tests of ``make test``. Out-of-context synthesis of
``elm_commit`` (Management, the stock flow with ``syn/pnr.mk``, port delays of ``syn/elm_unit.sdc``)
timed with OpenROAD at the slow corner (ideal clocks, no wires, reset excluded): worst register
endpoint +992.4 ps (from the CSR request port to a counter event select), worst output +710.5 ps
(``lsu_o.head_idx_next``, arriving 1,289.5 ps after the clock from a CSR request port with its 500
ps input delay); the worst path through ``dc_clean_o``'s flop ends at ``lsu_o.head_idx_next`` with
+1,260.9 ps.

Tests that must pass
--------------------

* ``make lint`` (Verilator ``-Wall``, slang) and ``make elab`` (Yosys ``read_slang``, ``proc``,
  ``check -assert``) on both configurations.
* The top-level programs compared with Spike in lock step (the co-simulation of
  ``doc/testplan.rst``, "Structure"): every retired instruction in order, traps and interrupts with
  cause and tval, ECALL/EBREAK/MRET/SRET, delegation to S, CSR read/write, FP flags and ``FS``,
  FENCE.I after self-modifying code, retire width and the one-store limit under random completion
  order.
* Mispredict recovery with exceptions recorded on the wrong path, WFI wake-up.
* ``irq_dev_load`` (co-simulation with Spike): an interrupt while a device load is outstanding
  at the head; device stores and loads in a loop under random software and external lines, each
  load returns the value just stored, and at least one interrupt is taken right after a device
  load retired.
* ``irq_random``, ``irq_random_fast``, ``irq_random_safe``, ``irq_smode`` (co-simulation): no
  enabled interrupt stays pending 1000 cycles, also in the loops of AMOs.
* ``csr_flush`` (compared with Spike): a dynamic-rounding FDIV right behind FSRM/FSCSR rounds
  with the new mode, an FP instruction behind ``mstatus.FS = Off`` is illegal, an interrupt
  enabled by ``mie`` is taken before the next instruction, an ECALL behind a ``mtvec`` write and
  an MRET behind a ``mepc`` write use the new values, scratch registers read back.
* ``hpm_counters`` (self-checking from ``doc/registers.rst`` and this document): the flush
  counter (event 11) counts one flush per write of each flushing CSR and none for the others,
  inhibit, WARL events, read-back, D-cache refills and conditional mispredicts counted, and the
  counter enables from S and U.
* ``counter_enable`` (compared with Spike): reads of cycle, time, instret and hpmcounter3 from S
  and U under nine ``mcounteren``/``scounteren`` patterns trap exactly where the enables are
  clear.

What is built and what is not
-----------------------------

Built: the ROB for both configurations, retirement, precise exceptions and interrupts, M and S
modes with delegation, U mode, the CSRs of ``doc/registers.rst``, counters ``mcycle``,
``minstret``, ``time``, ``mcountinhibit``, eight hardware performance counters with eleven
events, the flush protocol with the CSR flush rule above, interrupts that do not wait for a
head load's miss, excepting completions registered before the exception record, FENCE.I, the
trace.

Built with the MMU: ``satp``, the privilege level, ``MPRV``/``MPP``/``SUM``/``MXR`` and the PMP CSRs
(``elm_csr_pmp``) go to the MMU. SFENCE.VMA is an at-head micro-op of the integer queue (``FuCsr``,
``doc/units/decode_rename.rst``): ALU 0 executes it once it has the head permission and hands its
rs1 value (virtual address) and rs2[15:0] (ASID) to commit on ``sfence_ops_i``, next to the CSR
path; commit keeps them and, in the cycle after the SFENCE.VMA retires, drives ``sfence_o`` from
registers with the flush: ``valid``, ``rs1_nz`` and ``rs2_nz`` from the instruction's register
fields (x0 or not), ``vaddr`` and ``asid`` (``doc/units/mmu.rst``, "Control and SFENCE.VMA"). Once
it has had the head permission it is not interrupted (Interrupts, above), so the values kept are
those of the instruction that retires. With the safety unit: the custom CSR window 0x7C0-0x7FF and
the hardware-error exception. Not built: ``mhpmcounter11..31`` and ``mhpmevent11..31`` (read zero);
``senvcfg``; debug mode.

Performance events: ``hpm_event_i`` (``NumHpmExtEvents`` pulses from ``elm_core``, one per
event and cycle, at most one count each) and commit's own flush event form the event vector of
``elm_csr_counters``; the events are listed in ``doc/registers.rst``. The pulses are registered
once before the event select (a 16:1 multiplexer by ``mhpmevent``) and the 64-bit increment.

Run for the interrupt, CSR-flush, counter and exception-record changes, in both configurations
(testbench built with the runner's Verilator options and C++ at ``-O0``, run with the runner's
arguments): ``csr_flush``, ``hpm_counters``, ``irq_load_miss`` (1,832 interrupts in 30,107 retired
instructions in Management, 1,857 in 30,307 in Application, the sum exact), ``zicsr``, every
``trap_*``, ``safety_*``, ``fault_lost_wb``, ``smode_kernel``, ``smode_delegation``, ``c_sort``,
``rand_traps``, ``rand_alu_mem_a``, ``rv64i_alu`` (Management), ``fp_arith`` and ``sv39_sfence``
pass; ``fault_lost_read``, ``fault_late_read`` and ``fault_lost_walk`` failed for the reasons then
listed as known failures (exit codes 7, 7 and 4 in Management, 7 in Application); all three pass in
the last whole ``make test`` (``doc/testplan.rst``, "Results"). ``counter_enable`` passes on Spike
with ``--isa=rv64gc_zicntr_zihpm`` and failed on the runner's default of that time, ``--isa=rv64gc``
(code 2); its ``dv/tests/top.list`` line now gives ``isa=rv64gc_zicntr_zihpm``. Planted faults, each
on a copy of the RTL: ``frm`` and ``fcsr`` taken out of the flush rule make ``csr_flush`` diverge
from Spike at the FDIV.D behind FSRM (``0x3FD5555555555555`` for ``0x3FD5555555555556``);
``mscratch`` added to it makes ``hpm_counters`` fail its check 2; a waiting head load made
interruptible without the head hold (``ld_head_quiet = ld_head_wait``) makes ``irq_load_miss`` stop
on the assertion ``a_irq_load_quiet``.

Run for the head permission, the flush's predictor repair and ``irq_dev_load``, in both
configurations (the runner, ``dv/scripts/run_tests.py --top-only``, as ``make test`` calls it),
Application: ``rv64i_alu``, ``rv64i_branch``, ``rv64i_load_store``, ``zicsr``, ``csr_flush``,
``rv64dc_fcsr``, ``safety_csr``, every ``trap_*``, ``c_sort``, ``sb_selftest_sort``,
``sb_selftest_traps``, ``rand_traps``, ``rand_fp_traps``, ``fault_lost_wb_irq``,
``irq_load_miss``, ``irq_random`` (5,024 interrupts), ``irq_random_fast``, ``irq_random_safe``
(118 safe-state requests; 4 of 5,041 time reads older than the plain window, each across a
halt), ``irq_smode``, ``irq_dev_load`` (1,779 interrupts), ``bench_branch`` and
``bench_sort_hash`` pass; Management: the same list without ``bench_sort_hash`` and the
self-tests of the scoreboards (Application only). Figures before and after the predictor
repair, Application: ``bench_branch`` 8.000 cycles (largest branch-resolution-to-rename
latency of marks 0-1 and 4-5; 511 redirects, mean 4.96 cycles, 10,201 cycles in both) and
``bench_sort_hash`` 2.340 IPC (111,679 cycles in both): unchanged, neither program flushes
in its measured marks. Management after: ``bench_branch`` 5.000 cycles. The front-end unit
tests (``unit:fe_*``, 25) pass. Planted faults, each on a copy of the RTL (Management):
``AddrTime: rdata_o = time_i;`` in ``elm_csr_counters`` made ``time_i - 64'd6`` makes
``irq_random`` fail the bench's time check (returned 51229071476, time input 51229071483,
oldest allowed 51229071479); the LQ's device-load offer without ``head_valid_i`` makes
``irq_load_miss`` stop on ``a_irq_load_quiet``; ``head_fresh`` without ``!head_granted_q``,
with the hold also kept for every at-head head, makes ``irq_random`` and ``irq_smode`` stop on
``a_irq_started_head``. ``make lint`` and ``make elab`` pass on both configurations.

Checks run on the unit alone (both configurations), before these changes: Verilator
``--lint-only -Wall``, slang, Yosys ``read_slang -DSYNTHESIS``, ``proc``, ``check -assert`` with
no latch, and a simulation smoke test (dispatch, out-of-order completion, mispredict, traps,
delegation, CSR access, interrupts, WFI, FENCE.I, random dispatch and completion with
mispredicts). That smoke test is not part of the committed suite; the committed unit bench is
``dv/unit/commit`` (``doc/testplan.rst``, "Commit unit bench"), and the unit runs in every
top-level test of ``make test``, co-simulated with Spike.
