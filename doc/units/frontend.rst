Front end (elm_frontend)
========================

Top module ``elm_frontend`` (``rtl/frontend``): next-PC selection, branch prediction (gshare,
BTB, return stack), RVC realignment, the resume buffer and the instruction fetch queue. The
I-cache is ``elm_icache`` (see its document); decompression is done in decode.

.. contents::
   :local:

Fetch window and bandwidth
--------------------------

A fetch reads one *window*: ``Cfg.fetch_bytes`` bytes (32 in Application, 16 in Management),
aligned to its size, made of 16-byte *halves*. The request carries the fetch address itself (the
first parcel F2 needs); the cache returns the aligned window that holds it. The I-cache keeps even and odd blocks in
separate data banks (the even/odd organisation of "Organization of the Motorola 88110
Superscalar RISC Microprocessor", section "Instruction cache"), so a window starting in any
block of a line reads two blocks in one access; a window whose first block is the last of its
line returns half 0 only (the next line has its own tag and may be in another page). A
sequential fetch continues at the end of what was returned.

The fetch queue holds instructions, not packets. F2 writes up to ``PushWidth``
(2 x ``Cfg.fetch_width``: 8 in Application, 4 in Management) instructions per cycle; decode
takes up to ``Cfg.fetch_width`` instructions per cycle from the queue head, whatever window
or taken branch they came from. The handshake to decode is unchanged: ``fetch_slot_t`` per slot,
valid slots contiguous from slot 0, ``fetch_valid_o``/``fetch_ready_i`` moving every offered
slot. A packet may therefore hold several predicted-taken branches, calls and returns, and
slots of several windows; every slot carries its own ``pred_taken``, ``pred_target`` and
``bp_meta``.

Structures
----------

======================  ==========================================================================
Structure               Organisation
======================  ==========================================================================
gshare                  ``Cfg.gshare_entries`` (4096) two-bit counters in two one-port banks
                        (elm_ram_1p, marked as RAM macros) of rows of one window's counters
                        (Application: 2 x 128 rows x 32 bits; Management: 2 x 256 x 16). Index
                        ``{row, col} = pc[12:1] ^ ghist[11:0]``; ``row[0]`` is the bank.
BTB                     ``Cfg.btb_entries`` (512) entries, 4 ways of 128 sets indexed by the
                        window address (``pc[11:5]`` Application, ``pc[10:4]`` Management);
                        each way is two one-port banks (elm_ram_1p, 64 x 63, marked as RAM
                        macros) of the even and the odd sets. Entry: valid, tag (15 bits above
                        the index), parcel offset in the window, kind (cf_kind_e), 16-bit flag,
                        target (39 bits, sign-extended). Up to four branches of one window are
                        kept.
BTB location table      One-port RAM (elm_ram_1p, 128 x 24, marked as a RAM macro) beside the
                        BTB banks: one row per set, per way written since reset, the parcel
                        offset and whether it holds a conditional. Chooses the training way
                        without reading the BTB banks; only training reads and writes it.
BTB training queue      2 updates (flops, elm_fifo) waiting for the location table.
BTB write buffer        2 entries (flops): training writes wait here and enter their bank in a
                        cycle in which the fetch lookup reads the other bank (or none); a
                        lookup sees a buffered entry in place of its way's RAM data
                        (forwarded at F0).
Return stack            Linked stack (``elm_fe_ras``, below): 2 x ``Cfg.ras_entries`` (32)
                        entries of flops, each a return address (bits 38:1), the number of
                        the entry below it and a flag that there was one; a written bit per
                        entry; registers ``tos``, ``tos_valid``, ``alloc`` and ``safe``.
Update buffer           ``Cfg.checkpoints`` (8 Application, 4 Management) resolved branches
                        (flops, ``elm_fe_upd_buf``) with their masks of older unresolved
                        branches, and one output register, between the branch unit's
                        ``bp_update`` register and the gshare and BTB training inputs.
Global history          12 bits, speculative, updated in F2 from the instructions it writes.
Block buffer            3 windows (cache response and the F1 prediction), flops, between the
                        cache response and F2; bypassed when empty.
Resume buffer           ``Cfg.resume_packets`` (4) windows (flops), each with its fall-through
                        address and the address of the window after it, both computed at
                        allocation.
Fetch queue             ``Cfg.fetch_queue_entries`` x ``Cfg.fetch_width`` instructions (32 in
                        Application, 16 in Management), a ring of flops (elm_fe_fetch_queue):
                        per instruction the ``fetch_slot_t`` fields.
======================  ==========================================================================

Pipeline
--------

Budgets at 2.5 ns from the planning figures (SRAM data 0.22 ns after the clock; a 16-bit
equality about 0.25 ns; a 4:1 mux of 64 bits about 0.2 ns; a 128:1 flop read about 0.5 ns).

======  ===================================================================================
Cycle   Work (2.5 ns each)
======  ===================================================================================
F0      next PC (``elm_frontend``): ``commit_redirect`` > ``br_redirect`` (or resume-buffer
        hit) > F2 retry of a miss > F3 correction > F1 predicted-taken target > sequential.
        Request to the I-cache (tags, way predictor, data banks of the predicted way, the
        instruction micro-TLB); BTB ways read at the window's set, with the write buffer's
        entry for that set and way registered in its place; gshare row read at
        ``pc ^ ghist_q`` (the registered history, or the repaired history in a redirect cycle).
        Path: F1 target (1.15 ns, below) -> 5:1 next-PC mux (0.2) -> set index -> way
        predictor flop read (0.5) -> data-bank enables and address setup (0.1): 1.95 ns.
F1      ``elm_fe_predict``: BTB tag compare per way (RAM data 0.22 + 0.25), the entry's
        offset not below the window's first parcel and not past its last returned parcel,
        direction from the gshare counter of that parcel (row data 0.22, 16:1 mux 0.3), the
        first taken entry by offset (pairwise offset compares in parallel with the tag
        compare; AND-OR select 0.2), target select (BTB target, or the return-stack top for a
        return; 0.2): predicted target at about 1.15 ns. The target drives F0 in the same
        cycle: a predicted-taken branch found by the BTB costs no fetch bubble. The return
        stack is pushed (call) or popped (return) for the predicted branch. A 32-bit
        branch in the window's last parcel is not redirected here (its second half is in
        the next window): it is carried to F2.
F2      ``elm_fe_extract``: instruction starts, per parcel and in parallel, from the
        predecode ``is32`` bits (a parcel starts an instruction when the one before it does
        not start a 32-bit one: a 16-step carry chain of one gate each, 0.6 ns), slot
        selection by prefix counts (each slot is the k-th start), per-slot fields, the
        prediction marked on the slot at the predicted parcel; fetch PMP per instruction
        from the cache's per-granule result (below; a gate per start and a 16-step prefix
        OR, 0.6 ns, in parallel with the prefix counts, then one AND on the slot select);
        up to ``PushWidth`` slots written into the fetch queue; history update registered.
        Nothing in F2 drives the F0 address except the registered miss flag (retry, 0.3 ns
        to the next-PC mux) and the cache's registered fault flag.
F3      correction (registered from F2, one cycle): the F1 prediction named a parcel that is
        not an instruction start of its kind (aliasing tag, modified code), or a 32-bit
        branch predicted across the window end. F0 is redirected to the right address, F1
        and F2 are dropped, the return stack is restored from the window's recorded state.
FQ      fetch queue; ``fetch_slots_o`` from the queue head (registered entries, 4:1 rotation).
======  ===================================================================================

The loop that closes in one cycle is F1 -> F0 (BTB and gshare RAM outputs to the I-cache, BTB
and gshare addresses). The F2 logic does not enter it: the history the gshare read uses is the
registered one, so the index is ``pc_sel ^ ghist_q`` (one XOR after the next-PC mux), and the
extraction's results reach F0 only through registers (F3). ``br_redirect_i`` and
``commit_redirect_i`` come from registers; the resume-buffer lookup compares the redirect
target with the stored fall-through addresses (64-bit equality, 0.5 ns) and selects the stored
next-window address, with no adder in the cycle.

Latency: a redirect reaches decode 3 cycles later on an I-cache hit (F0, F1, F2 writes the
queue, the queue offers it), 2 cycles later with a resume-buffer hit (F2 from the resume
window in the next cycle). A BTB-predicted taken branch costs no bubble; a 32-bit branch across
a window end and a correction cost two.

Extraction and realignment
--------------------------

F2 takes the window from the block buffer head (or the response itself when the buffer is
empty), starting at the fetch offset (or where the previous F2 cycle stopped in this window).
It writes consecutive instructions, in program order, up to ``PushWidth`` per cycle, up to the
predicted-taken slot, and up to the end of the returned window. A 32-bit instruction starting
in the window's last returned parcel leaves its low parcel, PC and F1 prediction pending; it
becomes slot 0 of the next window's instructions, whatever lies between (a line or a page
boundary, a miss and its retries). Its kind is recomputed from the assembled bits. A fault
response produces one slot with ``fault`` set (``fault_hi`` when the pending low parcel came
from the previous window) and stops fetch until a redirect.

Fetch faults per instruction
----------------------------

Each instruction takes the fault of its own parcels, as the privileged specification
describes a fetch fault: ``mepc`` is the instruction's address and ``mtval`` the address of the
faulting part (the instruction's address, or its address plus 2 when only the second parcel
faults; Spike reports the same). The checks:

- Page permission and translation (X, U/S, page faults, access faults of the walk): per window,
  by the instruction micro-TLB in the I-cache's F0/F1. A window lies in one page, so every
  instruction that starts and ends in the window has the window's result. The lookup is made
  for the parcel at the fetch address, the first one F2 needs.
- PMP: in the I-cache's F1 for every 4-byte granule of the window (PMP's granularity), from the
  micro-TLB's physical page (about 0.4 ns) through one ``elm_pmp`` per granule (about 1.4 ns),
  registered with the response (``rsp_pmp_fault_o``, 1.8 ns of 2.5). The micro-TLB's own PMP
  check covers the first needed parcel only, so it never faults a parcel before a region
  boundary.
- In F2, per instruction start *p*: it faults when parcel *p* lies in a failing granule, or
  when it is 32-bit and parcel *p* + 1 does (``fault_hi``); the pending low parcel of an
  instruction from the previous window faults (``fault_hi``) when parcel 0 does.

What a fault does: a whole-window fault of the cache (``fault = 1``: page fault, access fault
of the first needed parcel, bus error of the line, address outside memory) gives one fault slot
for the first instruction F2 needs (``fault_hi`` when that is the pending instruction's second
part). A PMP fault inside a hit window: the instructions before the faulting one are written
as usual; the faulting instruction is written as a fault slot (cause instruction access fault,
no instruction bits, no prediction) and ends the window: no slot after it, no pending parcel,
no resume-buffer entry, no F3 redirect. Either way fetch stops (``stop_q``, registered; the
requests still in flight are dropped from the next cycle on) until a redirect. A 32-bit
instruction across a window or page end takes its second part's fault from the next window
(the pending-parcel path), whatever lies between. PMP registers change only with a CSR write,
which comes with a ``commit_redirect``: the block buffer and the resume buffer, which keep the
per-granule result with their windows, are cleared by it.

Prediction and repair
---------------------

- Conditional: taken when the BTB has the branch at its parcel and the counter's upper bit is
  set. JAL, JALR, returns: taken when the BTB has them (BTB kind return: target from the
  return-stack top, when the top is usable). A BTB entry counts only if F2 finds an
  instruction start of the same kind at its parcel; otherwise the F3 correction.
- Calls push the address after the call, returns pop, in F1 when they are predicted taken.
  The pop-then-push form (JALR with rd and rs1 both link registers, different) has its own
  predecode kind ``CfCallRet``: it pops (target = top) and pushes its link in one step. The
  stack and its repair are described under "Return stack" below.
- History: ``ghist`` shifts in one bit per conditional branch that F2 writes (1 for the
  predicted-taken one). ``bp_meta.ghist`` of a slot is the history its window's gshare row was
  read with (the training index uses it, so training hits the counter used);
  ``bp_meta.spec_ghist`` is the history just before the slot: the register at F2 shifted by the
  conditional branches written before the slot in the same cycle.
- Repair (``from_branch`` on ``br_redirect`` or ``commit_redirect``): history =
  ``{spec_ghist, taken}`` for a conditional, ``spec_ghist`` otherwise; the return stack's
  ``tos``, ``tos_valid`` and ``alloc`` restored from ``bp_meta``, then a call pushes ``link``,
  a return pops, a pop-then-push pops and pushes. A commit flush of a non-branch (replay,
  refetch, ordering violation, exception) repairs the same way: commit sends the flushed
  instruction's ``bp_meta`` with ``from_branch`` set and ``cf_kind = CfNone`` on every flush.
  A repair writes no return-stack entry and sets no written bit.
- Training: only from the update buffer's output (``upd_train``), that is from branches whose
  older branches have all resolved (under "Training on the correct path" below). A
  conditional enters the gshare's 4-entry update queue (dropped
  when full), read-modify-write in the bank fetch does not read. A mispredicted taken branch
  (any kind) reads its set's row of the BTB location table (TL, in the update's cycle when the
  training queue is empty and the table free, else from the 2-entry training queue; dropped
  when the queue is full), and in the next cycle (TW) chooses the way from that row: the way
  that holds the same parcel offset in that set, else a way not written, else a way holding a
  conditional (from the round-robin way on, so conditionals do not evict a jump, call or
  return), else the round-robin way. TW writes the row back and moves the entry into the BTB
  write buffer; it lasts while the buffer's younger slot is taken, and no table read is made
  during TW, so a later update of the same set always reads the row written for the earlier
  one. The branch's size (for the link of a call predicted in F1) is the update's ``rvc``
  bit.
- After reset the BTB ways and the location table are swept invalid and the gshare banks to weakly not-taken; lookups
  miss and training is dropped meanwhile.

Return stack
------------

A linked stack after "The effects of mispredicted-path execution on branch prediction
structures" (Jourdan, Hsing, Stark and Patt), whose entries are not rewritten by a pop: every
push takes a new entry, so a wrong path cannot damage the stack of the state it started from.
``elm_fe_ras`` holds ``NumEntries`` = 2 x ``Cfg.ras_entries`` entries (32 in both
configurations), each ``{link, prev, prev_valid}``, a written bit per entry, and the registers
``tos`` (top entry), ``tos_valid`` (the stack is not empty), ``alloc`` (the entry the next push
writes) and ``safe``.

- Push (F1 call, or the push of a repair): entry ``alloc`` gets the link, ``prev = tos`` and
  ``prev_valid`` = the top was usable; ``tos = alloc``, ``alloc`` + 1 (modulo ``NumEntries``).
  Pop: ``tos = prev[tos]``. Pop-then-push: the new entry's predecessor is the popped top's.
- The state recorded with every window, instruction (``bp_meta.ras_tos``, ``ras_tos_valid``,
  ``ras_alloc``: 11 bits instead of the 69 of a pointer and a copied top entry) and F3 record
  is ``{tos, tos_valid, alloc}``. A restore loads it, then applies the operation of the
  repaired branch.
- A state with allocation pointer *a* reaches only entries of its own last ``Cfg.ras_entries``
  pushes: entry *e* is usable when it is written and its age ``a - 1 - e`` (modulo
  ``NumEntries``) is below ``Cfg.ras_entries``; a popped predecessor is usable only when it is
  older than the entry it was popped from (an entry written again since is younger). This is
  the return stack of ``Cfg.ras_entries`` (16) entries of the specification, counted in pushes:
  a frame whose entry was pushed more than 16 pushes before its return mispredicts (a depth-
  indexed stack keeps it until 16 frames lie above it).
- Bound: ``safe`` is the ``ras_alloc`` recorded by the ROB head (``rob_head_valid_i``,
  ``rob_head_bp_meta_i``, from commit, registered; held while the ROB is empty). Every state
  that can still be restored belongs to the head or a younger instruction, so its ``alloc`` is
  at or after ``safe``. A push is made only while ``alloc - safe`` is below ``Cfg.ras_entries``
  (``push_ok``): all pushes made after a live state S was recorded, on any path, write entries
  ``alloc_S`` to ``alloc_S + 15``, which are outside the 16 entries S reaches. Every restore is
  therefore exact, for any wrong path: a return that the correct path would predict from the
  stack is predicted after any repair.
- A predicted call in F1 that finds ``push_ok`` low waits: the F1 window is dropped
  (``ic_kill_o``) and fetched again from its own address in the next cycle, until the ROB head
  moves on (16 calls in flight past the head). The push of a repair that finds no room is
  dropped (the later return mispredicts; it needs 16 pushes in flight and a mispredicted call).
- Timing (2.5 ns): ``top`` is a 32:1 mux of 38-bit flops from the registered ``tos`` (0.5 ns)
  and its usable flag a 5-bit subtract and compare beside it, ready before the BTB RAM data
  (0.22 + 0.25 ns) meets them in F1's target select. ``push_ok`` is a compare of two registers.
  The next state (restore select, ``prev[tos]`` read, age compare, push/pop select) ends about
  0.4 ns after F1's push/pop decision (1.15 ns), at about 1.6 ns. The F1 wait adds one term to
  the next-PC mux (the F1 window's own address, a register) and to ``ic_kill_o``. Not timed
  after synthesis.
- Return addresses above the 39-bit virtual range (bare-mode PCs at or above 2\ :sup:`38`) are
  kept sign-extended from bit 38, as BTB targets are: such a return mispredicts.

Training on the correct path
----------------------------

The branch unit sends ``bp_update`` for every branch it resolves, with ``br_mask`` (the older
branches still unresolved after this cycle's broadcast) and ``rvc``. ``elm_fe_upd_buf`` holds
every update that can change a table (a conditional, or a mispredicted taken branch) until its
mask is clear:

- it takes the update in its cycle, with the mask updated by that cycle's broadcast
  (``br_update_i``): a correct resolution clears its bit in every entry, a mispredict drops
  every entry (and the entering update) whose mask has its bit; a commit flush
  (``commit_redirect_i.valid``) drops every entry and the entering update;
- each cycle the lowest entry whose registered mask is clear moves into the output register;
  the output is gated by the commit flush of its cycle, so that a branch squashed by the flush
  in the cycle its update is offered does not train;
- an update that finds the buffer full is dropped (a lost hint, as with the gshare and BTB
  queues).

A branch is trained only after every older branch has resolved correctly: a branch on the path
of an unresolved mispredicted one never trains. What remains: a branch younger than an
instruction that later traps or is replayed at commit, whose older branches all resolved, trains
before the flush (``doc/known_issues.rst``). Timing: the buffer's release select is a priority
encoder over 8 registered mask-clear flags (0.3 ns) into the output register; the output
reaches the gshare queue and the BTB's training queue through one AND with the commit flush
(a register), so the training inputs leave registers as before. Latency: an update whose older
branches are resolved trains two cycles after the branch unit's register (entry, output
register), one more than before.

Storage ports: fetch reads first
--------------------------------

Every predictor table is a one-port RAM macro (ASAP7: the BTB banks tile three fakeram7_64x21
each, the location table two fakeram7_64x25, a gshare bank one fakeram7_128x64 in Application
and four fakeram_64x20 in Management; the choice is the RAM wrapper's best-area tiling). The
rule that keeps training from costing prediction:

- The fetch read of a table is never delayed, replaced or dropped for training. Each table
  that fetch reads (gshare, BTB) is split in two banks by the lowest bit of its row or set; a
  training access (gshare read and write, BTB write) enters a bank only in a cycle in which
  the fetch read uses the other bank or there is none, and otherwise waits in its queue or
  buffer. The assertions ``a_no_bank_clash`` (gshare) and ``a_drain_idle`` (BTB) check it.
- A lookup never sees stale data for a write that has been accepted: a BTB lookup whose set
  and way match a write-buffer entry takes that entry (registered at F0). A gshare counter
  update that is still queued is not forwarded: the counter moves one step later, as a
  slower training would (a two-bit counter is a hint).
- The location table is read and written by training only, so it has no fetch port to share;
  its read and its write-back are never in the same cycle (TL waits for the end of TW).
- What training may lose: an update that arrives with its queue full (gshare 4 entries, BTB
  2 plus the 2-entry write buffer) is dropped. A BTB training write reaches lookups one
  cycle later than with the flop location table (TL, TW, then the write buffer). Measured by
  the measure test, Application, seeds 1 to 16, against the flop location table: delivered
  rates and bubbles per jump equal on every seed (3.02 to 3.56 and 3.23 to 3.80 instructions
  per cycle), 68,432 mispredicts against 68,406 (0.04% more); Management seed 1 unchanged at
  2.00 instructions per cycle.
- Timing: macro read data arrives about 0.22 ns after the clock (fakeram7_256x32 Liberty), the
  figure the F1 budget above already uses; the wrapper adds a hold mux and, for the bank
  select, one 2:1 mux. The F0 side drives the macros' address and chip enable from the
  next-PC mux through the bank select (1.95 ns of the 2.5 ns cycle, above; the macros ask
  0.05 ns of setup). The location
  table's enable and address come from training registers only (TW does not wait for a drain
  of the same cycle), so they do not depend on the fetch address.

Resume buffer
-------------

After "Organization of the Motorola 88110 Superscalar RISC Microprocessor", section "Control
hazards" (its target instruction cache supplies the first instructions of a path while the
cache fetches the rest). When F2 writes a conditional branch predicted taken with parcels after
it in its window, the window is written into the next entry (round robin) with the fall-through
address and the address of the window after it (both computed at allocation, in F2). A
``br_redirect`` whose target equals an entry's fall-through address loads that window into the
block buffer in the same cycle and requests the stored next window, so the first fall-through
instructions are in F2 one cycle after the redirect. The resumed window carries the second
taken branch F1 found in the window after the resolved one (not a call or return) and a
taken branch across its end; since fetch did not follow that prediction yet, F2 redirects to
its target through F3 when it accepts it. An entry is kept until used,
overwritten, or cleared by ``commit_redirect`` (FENCE.I always comes with one).

Hazards
-------

- Cache responses after a redirect: ``ic_kill_o`` drops the F1 request; the response arriving
  in the redirect cycle is not used. An F1 predicted-taken target kills nothing (the F0 request
  of that cycle is the target).
- Block buffer credit: a request is issued only when buffered windows plus requests in F1 and
  F2 are below 3, so a stalled F2 never loses a response.
- Fetch-queue room: F2 writes only when ``PushWidth`` entries are free (registered count).
- A miss or way mispredict (``hit = 0``) redirects F0 to the same address; the pending low
  parcel is kept; the return stack is restored to the state recorded before the window's F1.
- FENCE.I: as before: the I-cache's ``invalidate_i`` comes with the ``commit_redirect``; the block
  buffer, a partly written window, the pending parcel and the fetch queue are dropped on every
  redirect, the resume buffer on every ``commit_redirect``.

What the unit tests must show
-----------------------------

Program order over straight-line 32-bit, RVC and mixed code, crossings of windows, lines and
pages; taken branches predicted from the BTB; return through the return stack; both redirect
kinds in one cycle; repair of history and return stack; resume-buffer replay; fetch faults
with ``fault_hi``; FENCE.I with modified code; back-pressure without loss; both
configurations. Exact return-stack repair (test ``ras``): wrong paths that pop, pop and push
before their branch resolves, then every correct-path return after the warm-up predicted.
Training on the correct path (every ``random`` test): the bench sends, as the branch unit
does, updates of wrong-path branches (masked by the older mispredicted branch, sent before it
resolves) and updates in the cycle of a commit flush that squashes them; the count of
training inputs matched to those updates must be zero, and every training input must match
an update that was sent. Figures, with thresholds that fail (Application; the measure test,
every seed 1 to 16):

- delivered instructions per cycle with a taken jump every six instructions, 32-bit code and
  mixed code: at least 3.0;
- calls resolved in the call/return loop (about 900 in its 3,000 cycles): at least 500;
- taken-branch bubble (I-cache requests beyond the windows the correct path occupies, per
  taken jump of the loop): at most 1;
- redirect to first instruction leaving the queue: at most 3 cycles (I-cache hit) and at
  most 2 (resume-buffer hit) in at least 95% of the redirects (not counted: a target whose
  first instruction is 32-bit in a window's last parcel, which needs two windows, and
  redirects with a refill in flight).

Return stack and training, measured by the runner (``run_tests.py --unit-only --filter fe_``):
``fe_app_ras_1``, ``_2`` and ``fe_mgmt_ras_1`` made 615, 601 and 441 wrong paths that fetched
return, return, call (all predicted) before their branch resolved; of 3,498, 3,564 and 2,532
correct-path returns none mispredicted after the warm-up (the same test fails on the stack
indexed by depth that this one replaces: the return after the repair goes to the link of the
wrong path's call). The eight ``random`` tests sent 1,359 to 7,094 wrong-path updates and 223 to
459 updates in the cycle of a commit flush each; none trained (the front end without the
update buffer trained 3,155 of them in ``fe_app_rand_1``). The call/return loop of the
measure test makes 899 to 909 calls with no F1 wait; ``fe_app_rand_5`` waits 162 cycles.

Measured by the measure test, Application, seeds 1 to 16: taken jump every six instructions
3.02 to 3.56 instructions per cycle (32-bit code) and 3.23 to 3.80 (mixed code), 0.03 to 0.47
extra I-cache requests per taken jump (32-bit branches across a window end and F3
corrections); at least 99.8% of the I-cache-hit redirects within 3 cycles and of the
resume-buffer redirects within 2. Management (seed 1): 2.00 instructions per cycle in both
taken-jump loops. Not timed after synthesis.

Built and not built
-------------------

Built: all of the above, with commit-flush repair (commit sends the head's ``bp_meta`` on every
flush), the linked return stack with its bound from the ROB head's state, training through the
update buffer, and fetch faults per instruction. Not built (each listed in
``doc/known_issues.rst``):
windows starting at an odd 16-byte block, a registered I-TLB request, invalidation of a BTB
entry that F2 rejects. The unit bench runs in machine mode without PMP regions, so it does
not exercise per-granule PMP faults; no test in the suite does yet (``doc/known_issues.rst``).
The resume figures count only redirects whose fall-through the bench's model expects to be
held (F2 runs ahead of decode on the wrong path and may overwrite entries the model does not
see): at least 80% of them must hit.
