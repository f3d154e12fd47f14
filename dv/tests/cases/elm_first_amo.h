// elm_first_amo.h: body of the first_* tests (built with sw=bare): the program's first memory
// access is the atomic operation FIRST_OP (an LR.D, AMOOR.W.AQ or AMOADD.D) to a line the core
// does not hold; then the other two on lines of their own, each result checked, and the exit
// through tohost (exit code = the failed check).
#ifndef ELM_FIRST_AMO_H
#define ELM_FIRST_AMO_H

  .macro DO_LR
  la a0, line_lr
  lr.d t0, (a0)
  li t1, 0x1122334455667788
  bne t0, t1, fail_1
  addi t2, t0, 1
  sc.d t3, t2, (a0)
  ld t4, 0(a0)
  // An SC may fail (no forward progress rule for one try): the word is then unchanged.
  beqz t3, 1f
  bne t4, t0, fail_2
  j 2f
1:
  bne t4, t2, fail_2
2:
  .endm

  .macro DO_AMOOR
  la a0, line_or
  li t1, 0xf0
  amoor.w.aq t0, t1, (a0)
  li t2, 0x0000000f
  bne t0, t2, fail_3
  lw t4, 0(a0)
  li t2, 0xff
  bne t4, t2, fail_4
  .endm

  .macro DO_AMOADD
  la a0, line_add
  li t1, 5
  amoadd.d t0, t1, (a0)
  li t2, 1000
  bne t0, t2, fail_5
  ld t4, 0(a0)
  li t2, 1005
  bne t4, t2, fail_6
  .endm

  .text
  .align 2
  .globl _start
_start:
  FIRST_OP
  OTHER_OPS
  li a0, 0
  j do_exit
fail_1:
  li a0, 1
  j do_exit
fail_2:
  li a0, 2
  j do_exit
fail_3:
  li a0, 3
  j do_exit
fail_4:
  li a0, 4
  j do_exit
fail_5:
  li a0, 5
  j do_exit
fail_6:
  li a0, 6
do_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
3:
  j 3b

  .data
  .align 6
line_lr:
  .dword 0x1122334455667788
  .align 6
line_or:
  .word 0x0000000f, 0
  .align 6
line_add:
  .dword 1000

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

#endif
