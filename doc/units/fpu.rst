Floating-point unit (elm_fpu)
=============================

``elm_fpu`` (``rtl/fpu``) executes the micro-ops of the FP issue queue: IEEE 754-2008 binary32
and binary64 arithmetic as the RISC-V F and D extensions define it. It has three pipes behind
two issue ports (port 0: FMA pipe; port 1: misc pipe and divide/square root) and two result
ports:

* the FMA pipe (four stages, one operation per cycle): FMADD, FMSUB, FNMSUB, FNMADD, FADD,
  FSUB, FMUL;
* the misc pipe (add/convert/compare, three stages, one operation per cycle): FSGNJ, FSGNJN,
  FSGNJX, FMIN, FMAX, FEQ, FLT, FLE, FCLASS, FCVT.S.D, FCVT.D.S, FCVT to and from W, WU, L,
  LU, FMV.X.W/D, FMV.W/D.X;
* the divide/square-root unit (iterative, radix 2, one operation at a time, non-blocking):
  FDIV, FSQRT.

.. contents::
   :local:

Modules
-------

==================  ==========================================================================
Module              Function
==================  ==========================================================================
elm_fpu             top: routing of ``issue_i``, kill, port-1 arbitration, wakeups, ready
elm_fpu_pkg         internal types and constants (unpacked operand, canonical NaNs, biases)
elm_fpu_unpack      operand unpack: NaN-box check, classify, subnormal normalization
                    (combinational)
elm_fpu_lzc         leading-zero count, binary tree (combinational)
elm_fpu_add         compound parallel-prefix (Kogge-Stone) adder: a + b and a + b + 1; every
                    wide add, increment, negation, subtraction and magnitude compare
                    (combinational)
elm_fpu_csa_tree    carry-save (3:2) reduction of N rows to two (combinational)
elm_fpu_round       rounding and packing to binary32/binary64: increment, overflow, underflow,
                    inexact, NaN boxing (combinational)
elm_fpu_fma         FMA pipe, stages F1 to F4
elm_fpu_misc        misc pipe, stages M1 to M3
elm_fpu_divsqrt     divide and square root: unpack, recurrence, denormalize, round, hold
==================  ==========================================================================

Ports
-----

=================  =====  ===============  ==================================================
Port               Dir    Type             Function
=================  =====  ===============  ==================================================
clk_i              in     logic            core clock
rst_ni             in     logic            asynchronous reset, active low
issue_i[0]         in     issue_t          FMA-pipe micro-op with operands and bypass bits
issue_i[1]         in     issue_t          misc or divide/square-root micro-op
ready_o            out    fpu_ready_t      pipes that may be selected in this cycle
res_o[0]           out    fpu_result_t     FMA pipe results
res_o[1]           out    fpu_result_t     misc pipe and divide/square-root results
wakeup_o[0]        out    wakeup_t         wakeup for res_o[0], two cycles ahead
wakeup_o[1]        out    wakeup_t         wakeup for res_o[1], two cycles ahead
fma_wakeup_o       out    wakeup_t         early wakeup of res_o[0], three cycles ahead, for
                                           FP-queue consumers only
br_update_i        in     br_update_t      branch resolution: clear or kill by mask
flush_i            in     logic            kill every micro-op in the FPU
=================  =====  ===============  ==================================================

Parameter: ``Cfg`` (``elm_cfg_pkg::elm_cfg_t``); the FPU uses only ``checkpoints`` (checked
against ``MaxCheckpoints`` at elaboration). The unit is the same in both configurations.

Operands: ``rs1_data``, ``rs2_data``, ``rs3_data`` are operands a, b, c. FADD/FSUB compute
a + b / a - b, FMUL a * b, FMADD a * b + c, FMSUB a * b - c, FNMSUB -(a * b) + c,
FNMADD -(a * b) - c, FDIV a / b, FSQRT sqrt(a), FMIN/FMAX/FEQ/FLT/FLE/FSGNJ* use a and b.
For FCVT from an integer and for FMV.W.X/FMV.D.X, a (``rs1_data``) is the integer register.
``uop.fp_fmt`` is the operation format; for FCVT.S.D/FCVT.D.S it is the destination format
(the source is the other one); for FCVT to or from an integer it is the FP format.
``uop.fp_int_fmt`` is the integer format of FCVT. ``rm`` is the resolved rounding mode.

Protocol
--------

Cycle t is the cycle ``issue_i.valid`` is high (the first execution cycle).

* ``ready_o`` is sampled by the FP issue queue in its select cycle s; the micro-op arrives in
  ``issue_i`` in s + 2. ``ready_o.fma`` is always 1. ``ready_o.misc`` is 0 while a
  divide/square-root result waits for result port 1 (so that it gets the port within three
  cycles). ``ready_o.divsqrt`` is 1 only when the divide/square-root unit is idle, no
  divide/square root arrives in this cycle and ``ready_o.divsqrt`` was 0 in the previous cycle:
  a micro-op selected in the previous cycle is not yet visible to the FPU, so the ready bit is
  never 1 in two consecutive cycles. At most one divide/square root is in flight and none is
  ever refused. An operation that arrives on a pipe that is not ready is a protocol error
  (assertion).
* Every result port carries at most one result per cycle (registered outputs). ``res_o[p]``
  fields: ``valid``; ``fp`` = 1 for FP destinations, 0 for FEQ/FLT/FLE, FCLASS, FMV.X.W/D and
  FCVT.W/WU/L/LU; ``rd_valid`` = ``uop.rd_type != RegNone``; ``pdst``, ``rob_idx`` from the
  micro-op; ``data`` (single-precision FP results NaN-boxed, integer results of 32-bit
  operations sign-extended to 64 bits); ``fflags`` {NV, DZ, OF, UF, NX} of this operation only;
  ``illegal``.
* ``wakeup_o[p]`` in cycle c with ``pdst`` and ``fp`` guarantees the result on ``res_o[p]`` in
  cycle c + 2 exactly (unless killed). It is driven only when ``rd_valid``.
* ``illegal``: FMA-pipe operations, FDIV, FSQRT and every FCVT use ``rm``; with ``rm`` 101,
  110 or 111 they complete on their normal port and cycle with ``illegal`` = 1, ``fflags`` = 0
  and ``data`` = 0. The other operations ignore ``rm``.

Latency (``issue_i`` in t)
--------------------------

====================================  =============  ===============  ====================
Operations                            Result port    ``res_o`` cycle  ``wakeup_o`` cycle
====================================  =============  ===============  ====================
FMA pipe (FMADD..FNMADD, FADD, FSUB,  0              t + 4            t + 2
FMUL), single and double
misc pipe (all other but FDIV,        1              t + 3            t + 1
FSQRT)
FDIV.S, FSQRT.S                       1              t + 30 or later  result cycle - 2
FDIV.D, FSQRT.D                       1              t + 59 or later  result cycle - 2
FDIV/FSQRT with a NaN, infinite or    1              t + 4 or later   result cycle - 2
zero operand, or divide by zero
====================================  =============  ===============  ====================

FMA and misc pipe latencies are fixed. The FMA result reaches a dependent FP micro-op four
cycles after its own issue: ``fma_wakeup_o`` in t + 1 (F2) lets the FP queue select the
dependent in t + 2; its RF stage (t + 3) sets the operand's bypass bit, and in its first cycle
t + 4 the FPU takes that operand from the port-0 result register instead of ``rs*_data``
(one 2:1 mux per operand in front of the unpack, both issue ports). A consumer outside the FP
queue (store data, integer moves) is woken by ``wakeup_o[0]`` in t + 2 and reads the register
file. ``res_o[0]`` never has ``fp`` = 0 (no FMA-pipe operation writes an integer register), so
the issue unit has no integer write port for it. The divide/square-root result is ready in its hold
register at t + 28 (single) or t + 57 (double), or t + 2 for the special operands; it then
takes port 1 in the first cycle g in which the misc pipe's stage M2 is empty (its wakeup is in
g, its result in g + 2). A dependent FP micro-op of an FMA result issues at t + 4 (early
wakeup and bypass), of a misc result at t + 4.

Port 1 arbitration: the misc pipe has fixed slots and priority. A misc micro-op in stage M2 in
cycle c owns port 1 in c + 2; the divide/square-root unit takes port 1 in c + 2 only if M2 is
empty in c, and then broadcasts its wakeup in c. No result is lost: the hold register keeps
the divide/square-root result until the grant, and ``ready_o.misc`` is 0 while it waits.

Kill and flush
--------------

Every stage register (F2..F4 and the result register of port 0, M2, M3 and the result
register of port 1, the divide/square-root state and hold register) keeps ``br_mask`` and
applies ``br_update_i`` every cycle: on a correct prediction the resolved bit is cleared; on
a mispredict a micro-op whose mask has the bit is dropped in the same cycle, and ``flush_i``
drops every micro-op. The incoming ``issue_i`` is checked in its own cycle too. A dropped
micro-op produces no result, no wakeup after the cycle of the kill, and no flags; the
``res_o`` and ``wakeup_o`` valid bits are also gated by the kill of the current cycle. A
divide/square root that is killed frees the unit in the next cycle.

Arithmetic
----------

* Rounding: RNE, RTZ, RDN, RUP, RMM; one rounding per operation (FMA is fused).
* Subnormal inputs and outputs are handled in hardware in every operation; there is no
  flush-to-zero mode.
* Tininess is detected after rounding (as RISC-V specifies): UF is set when the result is
  tiny and inexact; an exact subnormal result sets no flag.
* Overflow: OF and NX; the result is infinity (RNE, RMM, RUP for positive, RDN for
  negative) or the largest finite number (RTZ, RDN for positive, RUP for negative).
* NaN: every NaN result is the canonical NaN (0x7fc00000, NaN-boxed, or 0x7ff8000000000000).
  NV for any signalling NaN operand of an arithmetic operation and FCVT, for inf * 0 in FMA and
  FMUL (also when c is a quiet NaN), for inf - inf in FMA/FADD/FSUB, 0 / 0, inf / inf and the
  square root of a negative number (not of -0). DZ for a finite nonzero number divided by zero.
* NaN boxing: single-precision results have bits 63:32 all ones. A single-precision operand
  whose bits 63:32 are not all ones is read as the canonical NaN (a quiet NaN) by every
  operation except FMV.X.W, which moves bits 31:0 sign-extended. FMV.W.X boxes bits 31:0.
* FSGNJ/FSGNJN/FSGNJX: the sign of b (inverted, or XOR with a's sign) joined to a; no flags.
* FMIN/FMAX: -0 is smaller than +0; one NaN operand returns the other operand; two NaN
  operands return the canonical NaN; NV if either is a signalling NaN.
* FEQ is quiet (NV only for a signalling NaN), FLT/FLE are signalling (NV for any NaN); a NaN
  operand gives 0.
* FCLASS: the 10-bit mask of the RISC-V specification, zero-extended.
* FCVT to an integer: rounded by ``rm``; out of range after rounding, infinity or NaN give NV
  and the saturated value: NaN and positive overflow the largest value (W 0x7fffffff,
  WU 0xffffffff, L 2^63 - 1, LU 2^64 - 1), negative overflow the smallest (W -2^31, WU 0,
  L -2^63, LU 0); a negative value that rounds to zero converts to 0 without NV for WU/LU. NX
  for an inexact in-range conversion (never together with NV). W and WU results are
  sign-extended from bit 31.
* FCVT from an integer: exact or rounded by ``rm`` (NX); never overflows.
* FCVT.D.S is exact; FCVT.S.D rounds with overflow and underflow; NaN inputs give the canonical
  NaN, with NV for a signalling NaN.

Datapath and stage timing
-------------------------

Budget 2.5 ns per stage at the ASAP7 slow corner; planning figures: 32-bit add about 1.1 ns,
16 x 16 multiply about 1.5 ns. The figures below are estimates from those planning figures,
not measured: no synthesis of the FPU has been run.

Single-precision operations use the double-precision datapath with the binary32 rounding
position, exponent range and NaN. The unpacked operand has a 53-bit significand with the
integer bit at bit 52 (binary32: 24 bits at 52:29) and a 14-bit signed unbiased exponent;
subnormal inputs are normalized by a leading-zero count and shift.

FMA pipe (FADD/FSUB use b = 1.0, FMUL uses an absent addend):

* F1: operand bypass from the port-0 result register (2:1 mux, 0.1 ns), unpack a, b, c
  (NaN-box check, classify, leading-zero count and shift of subnormal
  significands); product exponent plus offset ``ea + eb + 58``; special results (NaN,
  infinity, zero product) and NV.
* F2: 53 x 53 partial products (AND array) reduced by a 3:2 carry-save tree of nine levels to
  two 106-bit rows. In parallel: one 14-bit subtraction gives the window exponent
  ``max(ea + eb + 58, ec)`` and the addend shift (clamped to 216); the addend (53 bits) is
  shifted right over a 216-bit field into the 163-bit window (shifted-out bits give a sticky
  bit) and inverted for an effective subtraction.
* F3: one 3:2 level adds the addend row; the compound prefix adder gives A0 = S + C and
  A1 = S + C + 1 (164 bits); the magnitude is A1, or ~A0 when A1 is negative; 163-bit
  leading-zero count. In parallel: the exponent terms of the normalization.
* F4: normalization shift amount (leading zeros limited by the exponent range for subnormal
  results, or a right shift when the window lies below the smallest exponent), shift of the
  163-bit magnitude, rounding (compound increment selected by the round-up decision),
  packing, overflow/underflow/inexact flags, special-result select, into the port-0 result
  register.

Misc pipe:

* M1: unpack, classify, compare (63-bit prefix subtraction), FMIN/FMAX, FSGNJ*,
  FCLASS, FMV (final here); FCVT from an integer: operand select and 64-bit prefix negate;
  FCVT to an
  integer: shift amount; FCVT between formats: target exponent.
* M2: FCVT from an integer: 64-bit leading-zero count and left shift; FCVT to an integer:
  117-bit left shift giving the integer part, guard and sticky, and the range compares of
  the unrounded integer; FCVT.S.D: denormalizing right shift.
* M3: rounding (elm_fpu_round, or for FCVT to an integer one compound 64-bit add of the
  integer or its complement: -(x + inc) = ~x + !inc), saturation, result select, into the
  port-1 result register (shared with the divide/square-root hold register).

Divide/square root (radix-2 restoring digit recurrence, one quotient or root bit per cycle;
the critical path is one 56-bit prefix subtraction and a select):

* t: unpack (normalized significands), exponent, special cases, into the unit's registers.
* t + 1 .. t + N: N = 25 (single) or 54 (double) iterations: p + 1 result bits, then
  sticky = remainder not zero.
* next cycle: exponent of the result; right shift with sticky for a tiny quotient.
* next cycle: rounding and packing (elm_fpu_round) into the hold register.
* hold until port 1 is granted; operands with a special result skip the iterations.

What is built
-------------

Everything in this document, including the two issue ports, the early FMA wakeup and the
operand bypass from the port-0 result register. Not built: a faster (radix-4 or SRT) divider, leading-zero
anticipation in the FMA, early wakeup of the divide/square-root result before its hold
register.

Checks run on this version
--------------------------

``verilator --lint-only -Wall`` and ``slang`` on ``elm_fpu`` in both configurations, and Yosys
``read_slang -DSYNTHESIS`` with ``proc`` and ``check -assert``, all clean. The unit bench
(``dv/unit/fpu``) drives both issue ports, takes random FP operands through the bypass from
the FMA result four cycles after its producer's issue, and checks the early FMA wakeup. A random smoke test
against Berkeley SoftFloat (RISC-V specialization) outside the repository: every operation,
both formats, all rounding modes, kills, flushes and resets under traffic. The unit testbench
of the project (``dv/unit/fpu``) is written separately from this specification. No synthesis
or timing of the FPU is part of a make target yet, so the stage timing above is not measured.
