Integer execution (elm_exec)
============================

``elm_exec`` (``rtl/exec``) executes the micro-ops of the integer queue: ``num_alus`` ALUs,
the branch unit and the CSR access on ALU 0, and the multiplier and divider on the last ALU
(ALU 1 in Application, ALU 0 in Management). It receives ``issue_t`` with final operands at
the start of EX and writes every result on ``int_wr_o`` in the cycle the data is final.

.. contents::
   :local:

Modules
-------

================  ===========================================================================
Module            Function
================  ===========================================================================
elm_exec          top: ports, EX-stage kill, write-port sharing, completions, branch outputs
elm_alu           add, sub, shifts, compares, logic, W forms, LUI/AUIPC (combinational)
elm_branch_unit   condition, target, link and mispredict of a FuBranch (combinational)
elm_mul           three-stage pipelined 64 x 64 multiplier
elm_div           radix-4 divider, one divide at a time, non-blocking
================  ===========================================================================

ALU
---

Operand 1 by ``op1_sel``: rs1, PC or zero; operand 2 by ``op2_sel``: rs2, the sign-extended
immediate, or 4 (2 for a compressed instruction). One 64-bit adder serves ADD, SUB, SLT and
SLTU; shifts use ``op2[5:0]`` (``op2[4:0]`` for W forms, on the low 32 bits); W forms
sign-extend bit 31 of the result. ``AluLui`` returns operand 2 (LUI: ``op2_sel = Op2Imm``);
AUIPC is ``AluAdd`` with ``op1_sel = Op1Pc``.

Branch resolution (ALU 0)
-------------------------

For every FuBranch micro-op: taken = condition of ``br_op`` on rs1/rs2 (always for JAL/JALR);
target = PC + imm, or (rs1 + imm) with bit 0 cleared for JALR; next = taken ? target : PC + 4
(PC + 2 compressed); predicted next = ``pred_taken ? pred_target : PC + 4``; mispredict =
next differs from predicted next. The link PC + 4 / PC + 2 is written to rd.
Outputs are registered (the cycle after EX): ``br_update_o`` for every FuBranch (``valid``,
``mispredict``, ``br_tag``, ``rob_idx``, ``lq_idx``, ``sq_idx``), ``br_redirect_o`` on a
mispredict (``target`` = next, ``from_branch`` = 1, ``bp_meta``, ``taken``, ``cf_kind``,
``link``), and ``bp_update_o`` for training (``pc``, ``cf_kind``, ``taken``, target = the
computed target, ``ghist``, ``mispredict``). A branch killed by an older mispredict or a
flush in its EX cycle produces none of them.

CSR access (ALU 0)
------------------

In EX a FuCsr micro-op drives ``csr_req_o``: ``op``, ``addr = insn[31:20]``, ``wdata`` = rs1
or the zero-extended 5-bit immediate (``csr_imm``), ``read`` = not (CSRRW with rd = x0),
``write`` = CSRRW or rs1/immediate field nonzero. ``csr_rsp_i`` answers in the same cycle; rd
is written with ``rdata``; ``illegal`` gives a completion with ``ExcIllegalInsn`` and
``tval`` = the instruction bits. The CSR file's read path is in series with the bypass into
the register-read stage; CSR micro-ops issue only at the ROB head.

Multiplier (last ALU)
---------------------

MUL, MULH, MULHSU, MULHU, MULW; latency 3, one new multiply per cycle.

======  ===================================================================================
Stage   Work
======  ===================================================================================
M1      (the EX cycle) sixteen 16 x 16 unsigned partial products; sign correction
        ``corr = (a signed and a < 0 ? b : 0) + (b signed and b < 0 ? a : 0)``
M2      the partial products packed into eight 128-bit rows (products of one operand chunk
        with even and with odd chunks of the other do not overlap), plus the row
        ``~corr << 64`` and a 1 at bit 64 (two's complement of ``corr << 64``); a 3:2
        carry-save tree 9 -> 6 -> 4 -> 3 -> 2 rows; then the low 64-bit carry-propagate add
M3      high 64-bit add with the carry of M2; result select (low, sign-extended low word, or
        high); write on ``int_wr_o`` of the last ALU
======  ===================================================================================

The signed high product equals the unsigned one minus ``corr << 64`` (mod 2^128). The
multiplier wakes ``pdst`` on ``int_wakeup_o[last]`` in M1, two cycles before its write.

Divider (last ALU)
------------------

DIV, DIVU, REM, REMU and the W forms. Algorithm: radix-4 restoring division of magnitudes,
two quotient bits per cycle. The partial remainder shifted by two with the next two dividend
bits is compared with d, 2d and 3d by three parallel 66-bit subtractions; the largest
non-negative difference is kept and its index is the quotient digit.

===========  ============================================================================
State        Cycles
===========  ============================================================================
capture      EX cycle: operands sign- or zero-extended (W: from bit 31), magnitudes
setup        1: 3d = d + 2d; W forms start with the dividend shifted up by 32
iterate      32 (16 for W forms)
fix          1: quotient negated when the operand signs differ, remainder takes the sign
             of the dividend; W results sign-extended from bit 31; divide by zero gives
             quotient all ones and remainder = dividend (W: sign-extended low word);
             overflow (most negative / -1) falls out of the magnitude arithmetic
             (quotient = most negative, remainder 0)
done         1 or more: waits for a slot on the multiplier/divider write port (wakeup in
             the slot cycle, write two cycles later)
===========  ============================================================================

The divider is non-blocking: younger independent micro-ops issue and complete while it
iterates; only a second divide waits (``div_busy_o``). A held divide is killed by a
mispredict with its mask bit or by ``flush_i``.

Write-back arbitration
----------------------

Each ALU has one write port (``int_wr_o``) and one completion port (``int_cpl_o``,
registered, the cycle after the write) for its single-cycle micro-ops (the issue unit wakes
their dependents at select), which write in EX and
are never delayed. The multiplier and the divider share a port of their own:

* ``muldiv_wr_o``: a multiply writes in M3; the divider writes in the cycle g + 2 of a slot
  taken in g, a cycle with no multiply in M1 (so no multiply writes in g + 2).
* ``muldiv_wakeup_o``: a multiply wakes in M1, the divider in g: both two cycles before the
  write, as every other unit does. While the divider waits for a slot it raises
  ``div_wb_req_o`` and the issue unit selects no multiply, so a slot comes within three
  cycles.
* Completions: the ROB has one integer completion port per ALU, so a multiply or divide
  completion enters a four-entry completion buffer and leaves on the completion port of an ALU
  that has no single-cycle completion in that cycle (the last ALU first, then ALU 0). The
  buffer keeps the branch mask of each entry and drops killed ones. ``muldiv_stall_o`` is
  raised when the registered occupancy leaves room for fewer than the multiplies and divides
  that may still arrive (selected up to four cycles earlier); the issue unit then selects no
  multiply and no divide. A completion reaches the ROB one or more cycles after the write;
  dependents are not affected, since they read the register file or the bypass.

Stage timing (2.5 ns; planning figures: 32-bit add about 1.1 ns, 16 x 16 multiply about
1.5 ns; not measured):

=============  ==============================================================================
Stage          Path and estimate
=============  ==============================================================================
EX (ALU)       issue flop -> operand select (0.15) -> 64-bit add, shift or logic (1.4) ->
               result mux (0.15) -> register-read bypass legs and the write register of the
               register file (0.45): 2.15 ns
EX (branch)    issue flop -> 64-bit compare and target add (1.4) -> next-PC compare with the
               prediction (0.4) -> ``br_update`` / ``br_redirect`` flops: 1.95 ns
EX (CSR)       issue flop -> request fields (0.1) -> CSR file read and legality (commit,
               about 1.0) -> result mux -> bypass legs: about 1.9 ns
M1 / M2 / M3   16 x 16 products (1.5) / 9 -> 2 carry-save rows and low 64-bit add (2.2) /
               high 64-bit add and select (1.6), into the write port of its own
divider        one radix-4 step: three 66-bit subtractions in parallel and a 4:1 select
               (1.9 ns)
=============  ==============================================================================

Kill
----

Every stage keeps ``br_mask`` and applies ``br_update_o`` each cycle: a micro-op whose mask
has a mispredicting branch's bit, or any micro-op while ``flush_i`` is high, writes,
wakes and completes nothing.

Tests that must pass
--------------------

* ALU: every ``alu_op`` and W form against a reference model on random operands;
* branches: every ``br_op`` taken and not taken, correct and wrong predictions, JALR bit 0,
  compressed link; ``br_update``, ``br_redirect`` and ``bp_update`` fields;
* CSR: request fields, rd = ``rdata``, illegal completion with ``tval``;
* multiplier: the five operations on random and corner operands (0, 1, -1, most negative)
  against a 128-bit reference product; one per cycle back to back;
* divider: the eight operations on random operands and corner cases (divide by zero,
  most negative / -1, dividend smaller than divisor), with younger ALU micro-ops completing
  during the divide, and a divide killed by a mispredict and by a flush;
* write-back: no two writes on one port in a cycle (assertion), and every micro-op completes
  once; a single-cycle micro-op on the last ALU in the write cycle of a multiply and of a
  divide;
* the unit bench checks every ALU, branch and CSR-path operation against a reference model
  written from the RISC-V unprivileged specification (RV64I and Zicsr chapters), not from this
  design.

What is built
-------------

Built: everything above, for both configurations, including the multiplier/divider write port
and the completion buffer (``elm_exec_cpl_buf``). Run: Verilator ``--lint-only -Wall`` and
slang on both configurations, ``make elab``, the multiplier/divider bench
(``dv/unit/exec/tb_elm_muldiv``: M-extension reference, write port, wakeups two cycles ahead,
completions in write order on free slots, single-cycle micro-ops on the last ALU in the write
cycle of a multiply and of a divide) and the ALU/branch/CSR bench
(``dv/unit/exec/tb_elm_exec_ops`` against ``ex_tb_isa``, written from the RISC-V unprivileged
specification). Not built: early termination of the divider for small dividends. The stage
timing above is estimated, not measured.

``br_update_o`` is registered: units see a resolution in the cycle after the branch's EX and
kill in that cycle.
