Elmwood-CPU architecture
========================

Elmwood-CPU is an out-of-order RV64GC hart (M, S and U modes, Sv39) for the compute chiplet of a
multi-die automotive package. This document fixes the pipeline, the unit boundaries and the
protocols between units. Each unit's microarchitecture document (``doc/units/``) refines its part.

.. contents::
   :local:

Block diagram
-------------

::

             +-------------------------- elm_core ---------------------------------+
   boot_addr |  +-----------+  fetch   +--------+ uops +--------+ dispatch          |
   --------->|  | frontend  |--------->| decode |----->| rename |-----+------+      |
             |  | BTB gshare|  packets +--------+      +--------+     |      |      |
             |  | RAS resume|<---------------- redirect, training    |      |      |
             |  +-----------+                                    +---v--+ +-v----+ |
             |     |   ^                                         |issue | |commit| |
             |  +--v---+--+      +-------+     +--------------+  | IQs  | | ROB  | |
             |  | icache  |      | exec  |<----| int PRF      |<-| PRFs | | CSR  | |
             |  +---------+      | ALU x2|     +--------------+  +------+ | traps| |
             |     |             | mul   |   +-----+  +--------+   |  |    +------+ |
             |     |             | div   |   | FPU |  | LSU    |<--+  |             |
             |     |             +-------+   +-----+  | LQ SQ  |<-----+             |
             |     |                                  | dcache |<---- snoop -------+--- L2
             |  +--v----------------------------------+--------+--+                 |
             |  |             bus interface (ID allocation, timers) |-- AXI4 ------------> L2
             |  +---------------------------------------------------+                 |
             +------------------------------------------------------------------------+

Configurations
--------------

One configuration struct, ``elm_cfg_pkg::elm_cfg_t``, carries every size; two constants ship:

=========================  ===============  ===============
Field                      Application      Management
=========================  ===============  ===============
fetch/decode/retire width  4                2
ROB                        96               32
int / FP physical regs     128 / 128        48 / 40
checkpoints                8                4
IQ int / mem / FP          24 / 24 / 16     8 / 8 / 8
ALUs / address pipes       2 / 2            1 / 1
LQ / SQ                    32 / 24          8 / 8
gshare / BTB / RAS         4096 / 512 / 16  4096 / 512 / 16
fetch queue / resume buf.  8 / 4 packets    8 / 4 packets
I-cache                    32 KiB, 4-way    8 KiB, 2-way
D-cache                    32 KiB, 8-way    8 KiB, 2-way
MSHRs / write-back buffer  8 / 4            2 / 4
micro-TLB I / D            16 / 32          4 / 8
L2 TLB                     1024, 4-way      64, 4-way
walkers / walk cache       2 / 16           1 / 16
PMP regions                16               16
AXI IDs                    16               4
=========================  ===============  ===============

Shared structs (``elm_pkg``) are sized for the largest legal configuration; a smaller
configuration uses the low bits of each index field. ``elm_cfg_pkg::cfg_error`` lists the
elaboration rules (powers of two, D-cache way equal to the 4 KiB page, widths within bounds).

Pipeline
--------

Cycle budget: 2.5 ns at the ASAP7 slow corner. Planning figures: a 32-bit add about 1.1 ns, a
16x16 multiply about 1.5 ns, SRAM read data about 0.22 ns after the clock edge.

==========  =============================================================================
Stage       Work in the cycle
==========  =============================================================================
F0          next-PC select (redirects, prediction, sequential); I-cache, BTB, gshare SRAM
            addresses launched
F1          SRAM read; tag compare of the predicted way; BTB tag compare
F2          way select, predecode-driven instruction extraction and RVC realignment,
            direction and target choice; taken redirect to F0 (two-cycle taken bubble)
FQ          fetch queue (8 packets)
D           RVC expansion and decode into micro-ops, illegal-instruction detection
R           rename: map-table read, intra-group dependency check, free-list pop,
            checkpoint allocation for branches
DS          dispatch: ROB, issue-queue, LQ and SQ entries written; busy-table read with
            same-cycle wakeups
IS          wakeup and select (oldest ready first, the ALU chosen at select; branches
            first on ALU 0)
RF          register read; every value written in the same cycle is bypassed
EX          ALU / branch resolution / first multiplier stage; AG for loads and stores
            (address add, micro-TLB, D-cache SRAM address)
DC1         D-cache SRAM read, tag compare (loads)
DC2         way select, alignment, store-to-load forwarding merge, load result
==========  =============================================================================

Back-to-back dependent ALU instructions issue in consecutive cycles. Load-to-use is three
cycles: a load in EX (AG) in cycle t lets a dependent execute in t + 3.

Fan-out of the ROB head and of control registers. The ROB head pointer, the head permission
and the other control registers that reach every entry of a queue, or another unit's pipe,
are registered or replicated where they are on the path: commit sends them from flops (never
combinationally from the head slot's view), and a consumer that compares the head against
every entry holds a per-entry flag computed one cycle early from commit's next-cycle head, or
compares against a registered copy next to it. Each such flag or copy is checked by an
assertion to equal the signal or compare it replaces in every cycle, so no micro-op issues as
the head when it is not the head. Budgets at the slow corner, per stage that uses the head:

==========  ==============================  ===============================================
Stage       Head information used           Budget
==========  ==============================  ===============================================
commit      head slot view to the next      retire selection and next head 1.8 ns, next
            head and the clean request      head at the port by 1.9 ns; FENCE.I clean
                                            request into its flop 1.2 ns
IS          per-entry at-head flag (flop)   flag next state: next head, 7-bit compare over
                                            the entries, allocation choice, 0.6 ns after
                                            the port; in IS the flag is one request term
EX (AG)     head index and permission,      clock to output of commit's flops; the LSU's
            FENCE.I clean request           compares and the pipe hold have the whole cycle
==========  ==============================  ===============================================

Measured timing
~~~~~~~~~~~~~~~

``make sta SYN_CFG_ID=1`` times the netlist of ``make synth SYN_CFG_ID=1`` (slow corner, RVT cells
and the platform's macros, ideal clocks, no wires, reset ports and asynchronous set/reset pins
excluded, setup only): per unit, the worst path into the unit's register and macro data pins
over every path group (core clock, reference clock, the clock-crossing bound), and the worst path
to the core's outputs.

The table is from ``make sta SYN_CFG_ID=1`` on the Management netlist (``make synth
SYN_CFG_ID=1``, 674,173 cells) of revision 9bbb110: the branch kill after the issue queues'
select and the register read's hardware-error request that follows its reader, on top of
d1b3712. ``make sta`` passes: every unit meets 2.5 ns. Worst slack at 400 MHz per unit, in
picoseconds; "before" is revision d1b3712 (673,666 cells).

==============  ======  ======  ====================================================
Unit            Slack   Before  Worst path (start point to end point)
==============  ======  ======  ====================================================
front end       +413    +429    block-buffer count to the fetch queue's entries
I-cache         +477    +477    privilege register to the next-line probe address
decode          +1204   +1227   fetch-queue read pointer to the decoded micro-op
rename          +392    +507    ROB head to the FP free list
issue           +229    +54     D-cache DC2 register to the integer register file
                                (before: to the memory queue's RF payload)
execution       +977    +926    ALU issue register to the multiplier's partial
                                products
FPU             +381    +389    FMA leading-zero count register to the result register
LSU             +182    +222    privilege register to the LQ's store prediction
walker port     +1093   +971    D-cache DC2 register to the walker response
D-cache         +618    +721    DC2 register to the line-state dirty bits
commit          +49     +28     D-cache DC2 register to the ROB's FP flags
MMU             +613    +613    BTB F1 bank register to the I-TLB hit register
bus interface   +1118   +1132   R slice pointer to the ID table
safety          +611    +550    D-cache DC2 register to the register-file injection
                                state
outputs         +1121   +1124   ROB trace bank macro data to ``trace_o``
==============  ======  ======  ====================================================

On fea3651 the issue unit missed 2.5 ns by 28 ps: the D-cache's DC2 outcome of a load (hit or
not) reached the issue unit as the speculative wakeup's cancel and went on through the integer
busy table's next state, dispatch's read of it and the allocation multiplexers into the FP
queue's source-ready state. Dispatch now reads the busy tables' flops and the queues apply the
cycle's cancels and wakeups (``doc/units/issue.rst``, "Dispatch and the busy tables"), which
took the cancel out of the busy-table read. An earlier restructure that computed each operand
state once per value of the cancel (d971d0a, with the LQ's late-signal marks of 29e63c6;
``make synth SYN_CFG_ID=1`` and ``make sta SYN_CFG_ID=1``, 836,254 cells, the synthesized
revision not recorded) met 2.5 ns on the cancel paths but missed by 50.5 ps on the branch
update's path and grew the issue unit by 14,700 cells; it was taken out again (b923020). The
commit unit's margin (+49 ps on 9bbb110) is on the D-cache's DC2 outcome through the LSU's
completion into the ROB, the path that fails in the Application configuration (below).

``make sta SYN_CFG_ID=0`` on the Application netlist of revision 9bbb110 (``make synth
SYN_CFG_ID=0``, 1,760,251 cells, 3 h 5 min of synthesis on the shared machine) fails in four
units; worst slack at 400 MHz in picoseconds, "before" is revision fea3651 (2,187,951 cells;
since then: dispatch from the busy tables' registered state, the branch kill after the queues'
select, the LSU's registered ROB-head flags and store-set training request, every RAM-wrapper
array as a macro, the register read's request that follows its reader):

==============  ======  ======  ====================================================
Unit            Slack   Before  Worst path (start point to end point)
==============  ======  ======  ====================================================
front end       +66     +56     block-buffer count through the instruction extract to
                                the fetch queue's entries
I-cache         +166    +211    BTB F1 bank register to a data macro's address
decode          +1105   +1101   fetch-queue read pointer to the decoded micro-op
rename          +169    +209    ROB head index to the integer free list
issue           -188    -916    D-cache DC2 physical address register through the
                                LSU's DC2 (the load's cancel) to the integer queue's
                                free count (before: the branch update through the
                                integer queue and dispatch)
execution       +1056   +1097   ALU issue register to the multiplier's partial products
FPU             +306    +306    FMA leading-zero count register to the result register
LSU             -179    -212    D-cache DC2 physical address register to the LQ's
                                ordering-violation flags (before: to the store-set
                                table)
walker port     +922    +880    D-cache DC2 register to the walker response
D-cache         -76     +239    bus interface R slice pointer to a tag macro's write
                                data (the tags now in macros)
commit          -611    -674    D-cache DC2 register through the SECDED check, the
                                LSU's DC2 and its completion valid into the ROB's FP
                                flags
MMU             +345    +433    commit's flush register to the D-TLB hit register
bus interface   +442    +551    R slice pointer to the ID table's busy bits
safety          +363    +432    D-cache DC2 register to the register-file injection
                                state
outputs         +981    +996    ROB trace bank macro data to ``trace_o``
==============  ======  ======  ====================================================

The Application configuration is therefore not pipelined for 400 MHz yet. Left: the D-cache's
DC2 outcome with its SECDED check (about 1.0 ns) through the LSU's DC2 into the ROB's completion
write (commit), into the LQ's ordering flags (LSU) and, as the load's cancel, into the integer
queue's free count (issue); the refill data's path into the tag macros' write data (D-cache).

The figures are without wires. The layouts of ``make pnr`` time each unit alone with
``syn/elm_unit.sdc`` (``doc/known_issues.rst``).

Unit boundaries
---------------

================  ========================  ===============================================
Unit              Top module (folder)       Role
================  ========================  ===============================================
Front end         elm_frontend (frontend)   PC, gshare, BTB, RAS, resume buffer, RVC
                                            realignment, fetch queue
I-cache           elm_icache (icache)       32 KiB 4-way, way prediction, predecode, parity
Decode            elm_decode (decode)       RVC expansion, RV64GC decode to uop_t
Rename            elm_rename (rename)       map tables, free lists, checkpoints
Issue             elm_issue (issue)         three issue queues, busy tables, PRFs, bypass
Integer exec      elm_exec (exec)           ALUs, branch unit, multiplier, divider
FPU               elm_fpu (fpu)             FMA, add/convert/compare, divide/sqrt
LSU               elm_lsu (lsu)             address pipes, LQ, SQ, forwarding, ordering
D-cache           elm_dcache (dcache)       32 KiB 8-way VIPT, MSHRs, write-back buffer
Commit            elm_commit (commit)       ROB, retirement, traps, CSRs, trace
Bus interface     elm_biu (biu)             AXI4 master, ID allocation, timers
MMU               elm_mmu (mmu)             micro-TLBs, L2 TLB, walk cache, walkers, PMP
Safety            elm_safety (safety)       error records, injection, watchdog, safe state
================  ========================  ===============================================

The structs that cross these boundaries are defined in ``rtl/pkg/elm_pkg.sv`` and
``rtl/pkg/elm_bus_pkg.sv``; their use is fixed by the protocols below.

Fetch to decode
  ``fetch_valid``/``fetch_ready`` with ``fetch_slot_t [FetchWidth]``: one packet per handshake,
  valid slots contiguous from slot 0, in program order. A slot carries the raw instruction,
  the prediction made for it and the predictor state (``bp_meta_t``) needed to repair the
  predictor if it mispredicts. A fetch fault travels in the slot and becomes an exception at
  commit; it is never raised at fetch.

Decode to rename
  ``dec_valid[DecodeWidth]`` with ``uop_t`` per slot and one ``dec_ready``: rename takes the
  whole group or none of it.

Dispatch
  Rename drives ``dis_valid[DecodeWidth]``/``dis_uops``. The receivers (commit, issue, LSU)
  accept every valid slot unconditionally: rename only dispatches when the ROB
  (``rob_free``), the issue queues (``*_iq_free``) and the LQ/SQ (``lq_free``, ``sq_free``)
  have room for the whole group, counting only the slots that need each resource. The free
  counts are registered in their units and count entries freed up to the previous cycle.
  Rename assigns ``rob_idx = rob_tail + slot position`` (modulo the ROB size, no divider: a
  compare and subtract), and LQ/SQ indices in the same way from ``lq_tail``/``sq_tail``. Every
  micro-op carries ``lq_idx``/``sq_idx`` (for non-memory micro-ops, the tail at its dispatch),
  which lets the LSU restore its tails on a mispredict.

Wakeup and register read
  A broadcast ``wakeup_t`` in cycle c makes dependents selectable in cycle c + 1, and
  guarantees the value is on a register-file write port no later than cycle c + 2. The
  register-read stage returns every value written in the same cycle (the write bus is the
  bypass network), so execution units receive final operands in ``issue_t``. ALU results are
  woken by the issue unit at select; loads are woken by the LSU in their AG cycle
  (``ld_wakeup``); the multiplier, divider and FPU wake their own results. The FPU also
  broadcasts an early FMA wakeup three cycles before the FMA result, heard only by the FP
  queue, whose consumer takes the result through the FPU's own operand bypass, so an FMA
  reaches a dependent FMA four cycles after its issue.

Speculative load wakeup and replay
  A load's dependents are woken in its AG cycle assuming a hit. When the load cannot return
  its data in DC2 (miss, bank conflict, forwarding stall, TLB miss), the LSU raises
  ``ld_cancel`` with the load's ``pdst`` in the DC2 cycle. The issue unit then kills every
  micro-op in the RF stage that read the cancelled register or a register woken from it, and
  returns those micro-ops to the not-ready state in their queue (entries are kept until their
  operands are confirmed). The LSU re-executes the load from the LQ when the data can arrive,
  taking an address-pipe slot by lowering ``agu_ready`` for that pipe, and wakes its dependents
  again. Forward progress: a replayed load that finds its line refilled always hits, and a
  load that waits on a store waits for a wakeup from that store's data, not a retry loop.

Completion
  Every micro-op that executes sends a ``complete_t`` with its ROB index: ALUs, branch unit,
  multiplier and divider (``int_cpl``), address pipes (``mem_cpl``: loads with their data,
  stores once address and data are in the SQ), FPU (``fpu_res``). An exception found in
  execution travels in the completion and is taken when the micro-op reaches the ROB head.
  ``refetch`` asks commit to flush from this instruction and fetch it again (memory-ordering
  violation). A store sends its completion no earlier than the ordering-violation marks it
  causes on younger loads, so that no violating load can retire before its mark.

Branch resolution and mispredict recovery
  Branches (conditional, JAL, JALR) get a checkpoint at rename (``br_tag``); every micro-op
  carries ``br_mask`` with one bit per older unresolved branch. ALU 0 resolves one branch per
  cycle and broadcasts ``br_update_t``. On a correct prediction every unit clears bit
  ``br_tag`` in its masks. On a mispredict every unit kills, in the same cycle, the micro-ops
  whose mask has that bit; rename restores the map table and free list from the checkpoint
  in one cycle; the ROB moves its tail to ``rob_idx + 1``; the LSU restores its tails to the
  branch's ``lq_idx``/``sq_idx``; the front end takes ``br_redirect`` with the correct target
  and the branch's ``bp_meta`` to repair history and return stack. The resume buffer
  provides the fall-through packets of a predicted-taken branch that resolves not-taken.
  The branch unit also sends ``bp_update`` for every branch with its ``br_mask``; the front
  end takes the broadcast too and trains gshare and the BTB only once the mask is clear (no
  update of a killed branch, none in the cycle of a commit flush). Commit gives the front end
  the ROB head's ``bp_meta`` (``head_valid_o``, ``head_bp_meta_o``): the return stack keeps its
  pushes within 16 of the head's, which makes every repair exact
  (``doc/units/frontend.rst``, "Return stack").

Exceptions, interrupts and flushes
  Commit takes exceptions and interrupts only at the ROB head, between instructions. It then
  raises ``flush`` for one cycle: every unit drops every in-flight micro-op (all are younger
  than the head), rename copies the architectural map into the speculative map and rebuilds
  the free list, and the front end takes ``commit_redirect`` (trap vector, ``mepc`` on MRET,
  the next PC after FENCE.I or a CSR write). Instructions that must see all older ones done
  (CSR accesses, AMO/LR/SC, device loads, FENCE.I, SFENCE.VMA) issue only at the head
  (``uop.at_head``, ``commit_lsu.head_idx``). CSR accesses are made by ALU 0 through
  ``csr_req``/``csr_rsp`` in the EX cycle and every CSR write is followed by a flush and
  refetch of the next instruction, so younger instructions see the new state.

Coherence (snoop channel)
  The inclusive cluster L2 snoops the D-cache (``snoop_req_t``/``snoop_rsp_t``, one snoop at a
  time, one response per request, in order; ``doc/integration.rst``). A snoop is ordered at one
  cycle of the D-cache (its ordering point, ``doc/units/dcache.rst``): lookups before it see the
  old line, lookups after it miss. From its acceptance to its response the D-cache replays
  every write into the line and every allocation of it, except while a hold is active; it waits
  for a refill of the line and for the holds to end, answers a line in the write-back buffer
  after that write-back's B, and writes dirty data back before its response. Holds: the LSU's
  head sequencer asks for an AMO read-write window (``amo_window``, granted by the D-cache only
  with no snoop open) before the AMO's read, and the walker port takes its A/D-update lock only
  with the same grant; a snoop accepted afterwards waits until the hold ends (by design at most
  8 and 10 cycles when the hold's lookups hit; not measured), and the hold's own writes are not
  refused. While the head sequencer performs an LR, SC or AMO the walker port sends no lookup
  (the D-cache document "L1 data cache", ``doc/units/dcache.rst``, section "Line holds").
  At the ordering point of an invalidating snoop the D-cache drives ``snoop_inv_o``
  (``elm_mem_pkg::dc_snoop_inv_t``) for one cycle: it clears the LR reservation of that line,
  and the LSU searches its load queue for loads of the line that returned data while an older
  load of the same line has not (load-load ordering, ``doc/units/lsu.rst``).

Retirement
  Up to ``retire_width`` completed micro-ops retire per cycle, at most one store (or SC/AMO),
  stopping at the first incomplete or excepting entry. Commit sends ``retire_map`` to rename
  (the stale register returns to the free list), ``commit_lsu`` to the LSU (loads retired,
  the store that retires), and one ``trace_t`` per slot to the trace port.

Storage
-------

Every array sits behind the RAM wrappers (``elm_ram_1p``, ``elm_ram_2p``) or is a flop array in
its unit. On ASAP7 a wrapper tiles the platform's RAM macros (the best-area tiling of the
macro table, all one-port but ``fakeregfile_32x46``) for arrays over 4,096 bits and for any
array its caller marks ``ForceMacro``; other arrays are flops. A flop bit costs about three
cells here (the platform's flops have no enable: a write mux and a share of the read mux tree
per bit), so an array is a RAM macro (marked ``ForceMacro`` where it has 4,096 bits or fewer)
unless its ports or its timing need flops. Every ``elm_ram_1p`` and ``elm_ram_2p`` instance of
both configurations is a macro tiling.

Front end and I-cache (from the RTL; shapes are words x bits, per instance):

====================  ==================  ===================  =====  ============================
Array                 Application         Management           Ports  Implementation and why
====================  ==================  ===================  =====  ============================
gshare bank (2)       128 x 32            256 x 16             1      RAM macro (ForceMacro): read
                                                                      every fetch; training uses
                                                                      the other bank
BTB bank (8)          64 x 63             64 x 63              1      RAM macro (ForceMacro), 3 x
                                                                      fakeram7_64x21; write buffer
                                                                      drains into the idle bank
BTB location table    128 x 24            128 x 24             1      RAM macro (ForceMacro), 2 x
                                                                      fakeram7_64x25; training only
BTB write buffer      2 x 73              2 x 73               --     flops: forwarded to lookups
BTB training queue    2 x 70              2 x 70               --     flops (elm_fifo)
gshare update queue   4 entries           4 entries            --     flops (elm_fifo)
Return stack          32 x 44             32 x 44              --     flops: linked stack, read
                                                                      and repaired in one cycle
Update buffer         8 updates           4 updates            --     flops (bp_update_t and a
                                                                      mask each): training waits
                                                                      for older branches
Resume buffer         4 windows           4 windows            --     flops: compared on every
                                                                      redirect
Fetch queue           8 x 4 slots         8 x 2 slots          --     flops: ring read 4 slots a
                                                                      cycle
I-cache tag           128 x 46            64 x 46              1      RAM macro (ForceMacro);
(per way)                                                             Management 2 x fakeram_32x46
I-cache data bank     256 x 168           128 x 168            1      RAM macro (over 4,096 bits)
(2 per way)
I-cache valid bits    128 x 4             64 x 2               --     flops: flash invalidate
I-cache way           128 x 2             64 x 1               --     flops: read before the tag
predictor                                                             RAM address settles
====================  ==================  ===================  =====  ============================

The other units' wrapper arrays (shapes are instances x words x bits). Flops would be needed
for a read in the same cycle as its address, more ports than the macro has, or a read path
whose budget cannot take the macro's 0.218 ns clock to data, the wrapper's row and hold
multiplexers and the 0.05 ns address setup; none of these arrays has one.

=========  ===================  ==============  ==============  =================================
Unit       Array                Application     Management      Implementation and reason
=========  ===================  ==============  ==============  =================================
commit     ROB payload bank     4 x 24 x 135    2 x 16 x 135    RAM macro (ForceMacro), 3 x
                                                                fakeregfile_32x46 each: read
                                                                every cycle with the next head,
                                                                one write; the retire
                                                                selection's budget counts 0.22 ns
                                                                read data
commit     ROB predictor state  4 x 24 x 35     2 x 16 x 35     RAM macro (ForceMacro), 1 x
                                                                fakeregfile_32x46 each: as the
                                                                payload bank; only slot 0 reads
                                                                it, into the redirect register
commit     ROB result trace     16 x 24 x 64    6 x 16 x 64     RAM macro (ForceMacro), 2 x
           (ALU, FPU ports)                                     fakeregfile_32x46 each: one
                                                                writer, read at the head rows;
                                                                the data goes only to the trace
                                                                port multiplexer
commit     ROB address-pipe     8 x 24 x 192    2 x 16 x 192    RAM macro (ForceMacro; over
           trace                                                4,096 bits in Application), 5 x
                                                                fakeregfile_32x46 each
D-cache    tag copy             16 x 64 x 45    2 x 64 x 45     RAM macro (ForceMacro), 2 x
           (pipe x way)                                         fakeram_32x46 each: one port,
                                                                arbitrated in AG; the DC1
                                                                compare's budget counts 0.22 ns
                                                                read data
D-cache    data bank            64 x 64 x 72    16 x 64 x 72    RAM macro (over 4,096 bits), 3 x
           (bank x way)                                         fakeram7_64x25 each
MMU        L2 TLB way           4 x 256 x 102   4 x 16 x 102    RAM macro (ForceMacro in
                                                                Management; over 4,096 bits in
                                                                Application): 3 x fakeram7_256x34
                                                                / 3 x fakeram_32x46 each; one
                                                                read or one write a cycle, the
                                                                compare in the next cycle
=========  ===================  ==============  ==============  =================================

Macro read paths, out-of-context (each unit's netlist from the flow's synthesis step, below,
timed by OpenROAD at the slow corner with ``syn/elm_unit.sdc``: the libraries of
``syn/sta.tcl``, reset ports excluded, ideal clocks, no wires, setup only; an input arrives
1,250 ps after the edge and an output has 1,250 ps left, a pass-through 250 ps). Slack in
picoseconds, Management, revision 96ef0b8:

=========  ======  =========================  ==========================  ===================
Unit       Macros  Macro data to a register   Macro data to an output     Into a macro input
=========  ======  =========================  ==========================  ===================
commit     30      +1,013 (payload bank       +113 (payload bank through  +388 (``csr_req_i``
                   through the next head to   the retire selection to     through the next
                   a forwarding register)     ``lsu_o``); trace banks to  head to the payload
                                              ``trace_o`` +303            bank's address);
                                                                          from its own data
                                                                          through the retire
                                                                          selection +1,319
D-cache    52      +1,172 (tag copy to the    +207 (tag copy to           +168 (refill beat to
                   valid bits)                ``snoop_inv_o``)            a data bank's
                                                                          address); tags +354
MMU        12      +1,252 (L2 TLB way to its  none                        +224 (``sfence_i`` to
                   valid bits)                                            an L2 TLB address)
=========  ======  =========================  ==========================  ===================

Every macro read path meets 2.5 ns, so no array went back to flops. The worst path of each of
the three units, before and after, is a pass-through that fails its 250 ps: commit
``csr_req_i`` to ``csr_rsp_o`` (-618 ps before, -573 ps after), D-cache ``refill_axi_rsp_i``
to ``inj_tag_fire_o`` (-479 ps before) and ``ptw_lock_valid_i`` to ``snoop_inv_o`` (-404 ps
after), MMU ``ctrl_i`` to ``if_rsp_o`` (-1,059 ps before, -997 ps after). The worst paths into
registers and macro inputs start at input ports: commit +64 ps before, +82 ps after; D-cache
+244 / +168; MMU +51 / +94. The Application configuration takes the same ``ForceMacro``
settings (its ROB payload and predictor-state banks, its result trace banks and its D-cache tag
copies were flops before). Out of context, revision 96ef0b8, the same timing: commit 78,143
cells, 5,567 flops, 88 macros; its payload bank's data to a register +982 ps, to ``lsu_o``
+64 ps, to its own read address +1,047 ps; trace banks to ``trace_o`` +165 ps; worst path the
same ``csr_req_i`` pass-through (-603 ps). D-cache 138,096 cells, 12,005 flops, 224 macros; the
tag copies' data to a register +958 ps, to ``snoop_inv_o`` +161 ps; into a tag copy -24 ps: the
refill's tag write data from the R channel input (1,250 ps in), whose parity bit drives the
write data of all 32 tag macros from one gate (555 ps, unbuffered before placement); into a
data bank's address -79 ps from the same input; worst path the ``refill_axi_rsp_i`` to
``inj_tag_fire_o`` pass-through (-690 ps). The Application D-cache of revision 4fc7271 (tags in
flops), the same way: 302,290 cells, 58,053 flops, 192 macros; -175 ps from the same input into
a tag copy's read register, -49 ps into a data bank's address, the pass-through -727 ps. The
Application commit unit was not synthesized out of context before its macros.

The largest flop structures that are not behind a wrapper, Management (cells of the instance in
``make synth SYN_CFG_ID=1``, revision fea3651, the RTL of this revision before the macros
above), and why each stays in flops. None was moved behind a wrapper in this revision.

==============  ===========================  =======  ======================================
Unit            Structure                    Cells    Why flops, or what a RAM would need
==============  ===========================  =======  ======================================
front end       fetch queue (16 instr.)      25,952   up to PushWidth writes at any tail and
                                                      PopWidth reads at any head, offered the
                                                      cycle after the write: more ports than
                                                      a macro, read with its address
front end       resume buffer (4 windows)    14,698   every entry compared with the redirect
                                                      target, the window returned in the same
                                                      cycle
front end       return stack (32 x 44)       8,548    read and repaired in one cycle
D-cache         write-back buffer codes      14,272   a candidate: one write (a whole line,
                (4 lines x 8 x 72)                    8 code words, at the fill) and one read
                                                      (two words per W beat); a RAM needs four
                                                      beat banks written together and each
                                                      beat read one cycle before its W
                                                      handshake, with W's data held while
                                                      ``w_ready`` is low. Not built
MMU             walk cache (16 x 80)         12,829   fully associative: every entry compared
                                                      and checked in every cycle
MMU             data micro-TLB (8 entries)   6,381    fully associative lookup in the cycle of
                                                      the address
MMU, I-cache    PMP checkers (8 copies, 4    51,132   logic, not storage: 16 pmpaddr compares
                in the MMU)                           (52 bits) per access port, about 6,400
                                                      cells a copy; the copies read the one
                                                      register set of the CSR file
safety          error records (8)            9,517    every record compared with the event on
                                                      (source, address) in the update cycle
commit          ROB status per entry (in     19,757   written by every completion port and by
                ``elm_rob``'s own cells,              dispatch in one cycle: more write ports
                with its pointers and the             than a macro
                predictor-state banks of
                fea3651)
issue           integer / FP register file   55,697   several read and write ports with
                (48 / 40 x 65)               50,824   write-through reads (not changed here)
issue           integer issue queue          17,615   wakeup compares on every entry (not
                                                      changed here)
rename          integer / FP map table       14,180   read by every rename slot and restored
                                             14,128   from a checkpoint in one cycle (not
                                                      changed here)
LSU             store queue / load queue     13,672   searched by every load and store (not
                                             10,395   changed here)
==============  ===========================  =======  ======================================

Cell budget
~~~~~~~~~~~

Targets chosen for the requirements' layout rule (past 40,000 cells the core is laid out per
unit): every Management unit at most 50,000 cells, the Management core at most 300,000, the
Application core at most 1,200,000. Cells include macros; flops are the DFF cells of the
synthesis report. Each figure names the command that measured it and the revision of the RTL
it measured, where that revision is recorded.

================  ==========  =========  ======================  ==================================
Unit              Config      Target     Measured (cells/flops)  Command, revision
================  ==========  =========  ======================  ==================================
front end         Management  50,000     297,758 / 55,388        ``make synth SYN_CFG_ID=1`` (whole
                                         (before the predictor   core), a revision before 3e4055a,
                                         tables were macros)     not recorded
front end         Management  50,000     68,454 / 10,643         out-of-context synth (below),
                                                                 revision 3e4055a
front end         Management  50,000     about 81,000            ``make synth SYN_CFG_ID=1`` (whole
                                                                 core), after 3e4055a, revision
                                                                 not recorded
I-cache           Management  50,000     43,908 / 7,764 (before  out-of-context synth (below), the
                                         the tags were macros)   RTL before 3e4055a
I-cache           Management  50,000     19,385 / 1,880          out-of-context synth (below),
                                                                 revision 3e4055a
rename            Management  50,000     36,030                  the synthesis of ``make
                                                                 pnr-elm_rename``, RTL of 08f5c53
issue             Management  50,000     170,885                 ``make synth SYN_CFG_ID=1``,
                                                                 ``make sta SYN_CFG_ID=1``,
                                                                 revision 3e3f5e9
commit            Management  50,000     133,716 / 22,850        ``make sta SYN_CFG_ID=1`` (whole
                                                                 core), revision fea3651
commit            Management  50,000     127,214 / 22,849, no    out-of-context synth (below),
                                         macros                  revision 4fc7271
commit            Management  50,000     34,011 / 4,013, 30      out-of-context synth (below),
                                         macros (ROB banks)      revision 96ef0b8
D-cache           Management  50,000     73,184 / 11,177         ``make sta SYN_CFG_ID=1`` (whole
                                                                 core), revision fea3651
D-cache           Management  50,000     70,629 / 11,174, 48     out-of-context synth (below),
                                         macros                  revision 4fc7271
D-cache           Management  50,000     44,476 / 5,418, 52      out-of-context synth (below),
                                         macros (tags too)       revision 96ef0b8
MMU               Management  50,000     90,849 / 10,595         ``make sta SYN_CFG_ID=1`` (whole
                                                                 core), revision fea3651
MMU               Management  50,000     77,472 / 10,593, no     out-of-context synth (below),
                                         macros                  revision 4fc7271
MMU               Management  50,000     51,472 / 4,069, 12      out-of-context synth (below),
                                         macros (L2 TLB)         revision 96ef0b8
safety, decode,   Management  50,000     15,995, 5,158, 3,016,   ``make pnr-<unit>`` (after
walker port, bus                         14,649                  layout), revisions b5089f8,
interface                                                        007443b, 27ab45c, 9fa8f76
front end, I-     Management  50,000     81,567, 39,178, 3,208,  ``make sta SYN_CFG_ID=1`` (whole
cache, decode,                           37,406, 171,417,        core), revision fea3651
rename, issue,                           46,458, 65,464,
execution, FPU,                          48,158, 2,043, 13,168,
LSU, walker                              14,383
port, bus
interface,
safety
every unit        Management  50,000     issue 174,250, front    ``make synth SYN_CFG_ID=1``,
                                         end 81,501, FPU         revision d1b3712 (whole core, with
                                         65,464, MMU 58,891,     every array in macros)
                                         LSU 50,013, execution
                                         46,458, D-cache
                                         44,642, commit 40,594,
                                         I-cache 39,178, rename
                                         37,423, safety 14,345,
                                         bus interface 13,308,
                                         decode 2,446, walker
                                         port 2,043
Management core   Management  300,000    673,666                 ``make synth SYN_CFG_ID=1``,
                                                                 revision d1b3712 (822,435 on
                                                                 fea3651, 824,215 on 3e3f5e9)
Application core  App         1,200,000  2,187,951               ``make synth SYN_CFG_ID=0``,
                                                                 revision fea3651 (2,181,069 on
                                                                 08f5c53)
================  ==========  =========  ======================  ==================================

Out-of-context synthesis of one unit, the stock flow's synth step with the layout settings
(``<files.f>`` lists ``rtl/common/tech/asap7/tech.f`` and ``rtl/elm_core.f``)::

  make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr.mk ELM_ROOT=$PWD ELM_CFG_ID=1 \
    ELM_UNIT=elm_icache ELM_FILES_F=<files.f> WORK_HOME=<work> NUM_CORES=2 synth

The report is ``<work>/reports/asap7/elm_icache_cfg1/base/synth_stat.txt`` (cells, the DFF
cells and the macros of its one section). Revision 4fc7271 has the RTL of fea3651; 96ef0b8 is
4fc7271 with the ROB banks, the D-cache tag copies and the L2 TLB ways in macros. The front end,
the issue unit, the FPU, the MMU (by 1,472 cells with its L2 TLB in macros: its four PMP
checkers, 6,410 cells each in the whole core, and its walk cache are the largest parts left) and
both cores miss their targets; commit and the D-cache with their arrays in macros, the I-cache
with its tags in macros, rename, the execution unit, the LSU and the four laid-out units are
inside theirs.

Memory map
----------

=====================  ===========================  ===============================================
Region                 Addresses                    Attributes
=====================  ===========================  ===============================================
Main memory            ``Cfg.mem_base`` for         cacheable, write-back, speculative access
                       ``Cfg.mem_size`` bytes       allowed; instruction fetch allowed
                       (both configurations:
                       0x8000_0000, 2 GiB)
Device space           every other address          non-cacheable, strongly ordered, accessed only
                                                    at the ROB head, one access at a time; no
                                                    instruction fetch (access fault)
=====================  ===========================  ===============================================

The reset PC is ``boot_addr_i``.

Reset, clocks and crossings
---------------------------

Two clocks: ``clk_i`` (core, 400 MHz) and ``clk_ref_i`` (safety reference, 100 MHz, unrelated).
Each has an active-low reset, asserted asynchronously and released through ``elm_rst_sync`` in
its own domain. Control state is reset; datapath registers load under enables and are not
reset. The only signals that cross between the domains belong to the safety unit's commit
watchdog and go through ``elm_pulse_sync`` / ``elm_handshake_sync``.

What is built
-------------

The frame: packages, the top level with its final ports, the common cells and the build. The
units are being built in the order the requirements give; ``doc/known_issues.rst`` lists
what is missing at each point.
