// Branch-misprediction microbenchmark. Four loops of 256 iterations between report marks:
//   marks 0-1: an indirect jump (JALR through t3, not a return) whose target alternates
//              between two blocks, so a predictor that keeps the last target mispredicts
//              every iteration;
//   marks 2-3: the same loop with a constant target (predicted);
//   marks 4-5: a conditional branch on pseudo-random bits (xorshift), about half mispredicted
//              by any predictor;
//   marks 6-7: the same loop with the bit forced to 0 (predicted).
// The difference of the cycle counts of a pair, divided by the number of mispredictions,
// is the misprediction penalty in cycles (branch resolution to the first correct-path
// instruction renamed, plus the front end). The misprediction count is read from the core
// through a hierarchical reference once it exists; until then the first pair gives it by
// construction.
#include "elm_test.h"
  TEST_BEGIN
  mv s7, ra
  la s0, blk_a
  la s1, blk_b
  // Indirect jump, alternating targets.
  li a0, 0
  call elm_mark
  li s2, 256
  mv t3, s0
1:
  jalr zero, 0(t3)
join1:
  addi s2, s2, -1
  bnez s2, 1b
  li a0, 1
  call elm_mark
  // Indirect jump, constant target.
  li a0, 2
  call elm_mark
  li s2, 256
  la s0, blk_c
  mv t3, s0
  mv s1, s0
2:
  jalr zero, 0(t3)
join2:
  addi s2, s2, -1
  bnez s2, 2b
  li a0, 3
  call elm_mark
  // Conditional branch on random bits.
  li s5, 0x2545f4914f6cdd1d
  li s6, -1
  li a0, 4
  call elm_mark
  li s2, 256
  li s4, 0
3:
  slli t4, s5, 13
  xor s5, s5, t4
  srli t4, s5, 7
  xor s5, s5, t4
  slli t4, s5, 17
  xor s5, s5, t4
  and t5, s5, s6
  andi t5, t5, 1
  beqz t5, 4f
  addi s4, s4, 1
4:
  addi s2, s2, -1
  bnez s2, 3b
  li a0, 5
  call elm_mark
  // Same loop, branch always taken.
  li s6, 0
  li a0, 6
  call elm_mark
  li s2, 256
5:
  slli t4, s5, 13
  xor s5, s5, t4
  srli t4, s5, 7
  xor s5, s5, t4
  slli t4, s5, 17
  xor s5, s5, t4
  and t5, s5, s6
  andi t5, t5, 1
  beqz t5, 6f
  addi s4, s4, 1
6:
  addi s2, s2, -1
  bnez s2, 5b
  li a0, 7
  call elm_mark
  mv ra, s7
  TEST_PASS

  // Alternating blocks: each swaps the next target and jumps back.
blk_a:
  mv t3, s1
  j join1
blk_b:
  mv t3, s0
  j join1
blk_c:
  j join2
