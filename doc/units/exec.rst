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
done         1 or more: waits for the write port of the last ALU
===========  ============================================================================

The divider is non-blocking: younger independent micro-ops issue and complete while it
iterates; only a second divide waits (``div_busy_o``). A held divide is killed by a
mispredict with its mask bit or by ``flush_i``.

Write-back arbitration
----------------------

Each ALU has one write port (``int_wr_o``), one wakeup port (``int_wakeup_o``) and one
completion port (``int_cpl_o``, registered, the cycle after the write). On the last ALU
three sources share them:

* single-cycle micro-ops write in EX;
* a multiply writes in M3; the issue unit selects no single-cycle micro-op for this ALU two
  cycles after it selected a multiply;
* the divider writes and wakes in a cycle with no single-cycle micro-op in EX, no multiply
  in M3 and no multiply wakeup in M1. While it waits it raises ``div_wb_req_o``, and the issue
  unit stops selecting single-cycle micro-ops and multiplies for this ALU, so the slot comes
  within four cycles. The divider's wakeup is in its write cycle (dependents read the array).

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
  once.

What is built
-------------

Built: everything above, for both configurations. Run: Verilator ``--lint-only -Wall`` and
slang on both configurations, Yosys ``read_slang -DSYNTHESIS`` + ``proc`` + ``check -assert``
on both, and a directed smoke test kept outside the repository (ALU chain, a mispredicted and
a correctly predicted branch, the five multiplies and eight divides on four operand pairs
including divide by zero and most negative / -1, against a reference written in the test).
The committed reference checks, random operands and a timing run are not done yet.
Not built: early termination of the divider for small dividends.

``br_update_o`` is registered: units see a resolution in the cycle after the branch's EX and
kill in that cycle.
