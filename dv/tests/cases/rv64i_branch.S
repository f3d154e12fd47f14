// RV64I control transfer: BEQ, BNE, BLT, BGE, BLTU, BGEU taken and not taken on signed and
// unsigned boundary operands, forward and backward targets; JAL and JALR link values; JALR
// clears bit 0 of the target (ISA specification, control transfer instructions). With the C
// extension every target is 2-byte aligned, so no instruction-address-misaligned exception can
// arise; a branch to a 2-byte aligned target is taken without a trap.
#include "elm_test.h"

  // Branch taken: falls into the fail code otherwise.
  .macro BR_TAKEN insn, a, b, code
  li s2, \a
  li s3, \b
  \insn s2, s3, .Lt\@
  TEST_FAIL \code
.Lt\@:
  .endm

  // Branch not taken.
  .macro BR_NOT insn, a, b, code
  li s2, \a
  li s3, \b
  \insn s2, s3, .Lf\@
  j .Ln\@
.Lf\@:
  TEST_FAIL \code
.Ln\@:
  .endm

  TEST_BEGIN
  BR_TAKEN beq, 5, 5, 1
  BR_NOT beq, 5, 6, 2
  BR_TAKEN bne, 0, -1, 3
  BR_NOT bne, -1, -1, 4
  BR_TAKEN blt, -1, 0, 5
  BR_NOT blt, 0, -1, 6
  BR_NOT blt, 7, 7, 7
  BR_TAKEN blt, 0x8000000000000000, 0x7fffffffffffffff, 8
  BR_TAKEN bge, 0, -1, 9
  BR_TAKEN bge, 7, 7, 10
  BR_NOT bge, -2, -1, 11
  BR_TAKEN bltu, 0, -1, 12
  BR_NOT bltu, -1, 0, 13
  BR_NOT bltu, 3, 3, 14
  BR_TAKEN bgeu, -1, 0, 15
  BR_TAKEN bgeu, 3, 3, 16
  BR_NOT bgeu, 0x7fffffffffffffff, 0x8000000000000000, 17
  // Backward branch: a loop of 10 iterations.
  li s2, 10
  li s3, 0
1:
  addi s3, s3, 3
  addi s2, s2, -1
  bnez s2, 1b
  CHECK s3, 30, 20
  // JAL: link is the address of the next instruction.
  jal s4, 2f
3:
  TEST_FAIL 21
2:
  la s5, 3b
  bne s4, s5, 90f
  // JALR with an offset and bit 0 of the sum set: bit 0 is cleared.
  la s6, 4f
  addi s6, s6, -7
  jalr s4, 8(s6)
5:
  TEST_FAIL 22
  .align 2
4:
  la s5, 5b
  bne s4, s5, 90f
  // JALR with rd = rs1: the target uses the old rs1.
  la s6, 6f
  jalr s6, 0(s6)
7:
  TEST_FAIL 23
6:
  la s5, 7b
  bne s6, s5, 90f
  // A taken branch to a 2-byte aligned compressed target.
  li s2, 1
  bnez s2, 8f
  TEST_FAIL 24
  .option push
  .option rvc
  .align 2
  c.nop
8:
  c.li s2, 9
  .option pop
  CHECK s2, 9, 25
  // Call and return through ra (return-address stack).
  li s3, 0
  call 10f
  call 10f
  call 10f
  CHECK s3, 3, 26
  TEST_PASS
10:
  addi s3, s3, 1
  ret
90:
  TEST_FAIL 99
