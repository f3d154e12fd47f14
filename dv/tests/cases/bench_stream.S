// Streaming-load benchmark against a fixed-latency memory (run with +axi_latency=30): a sum
// reduction (LD and ADD into four accumulators, two 64-byte lines per loop iteration) over a
// 96 KiB array, three times the Application D-cache. The first 32 KiB pass warms the code
// and the predictors; between report marks 0 and 1 the loop reads the other 64 KiB, every
// line a miss, so 65536 bytes divided by the cycles between the marks are the bytes per cycle
// of streaming loads. The program checks the sum of the whole array against its closed form
// (element i is i * 0x0000000100000001 + 0x0123456789abcdef).
#include "elm_test.h"

// Sum the doublewords of [a0, a1) into s2..s5 (a0 and a1 128-byte aligned).
  .macro STREAM
  .align 4
50:
  .irp k, 0, 1, 2, 3
  ld t0, (32 * \k + 0)(a0)
  ld t1, (32 * \k + 8)(a0)
  ld t2, (32 * \k + 16)(a0)
  ld t3, (32 * \k + 24)(a0)
  add s2, s2, t0
  add s3, s3, t1
  add s4, s4, t2
  add s5, s5, t3
  .endr
  addi a0, a0, 128
  bne a0, a1, 50b
  .endm

  TEST_BEGIN
  mv s7, ra
  li s2, 0
  li s3, 0
  li s4, 0
  li s5, 0
  la a0, stream
  li t4, 32768
  add a1, a0, t4
  STREAM
  li a0, 0
  call elm_mark
  la a0, stream
  li t4, 32768
  add a0, a0, t4
  li t4, 65536
  add a1, a0, t4
  STREAM
  li a0, 1
  call elm_mark
  add s2, s2, s3
  add s4, s4, s5
  add s2, s2, s4
  // Sum over i < 12288 of i * 0x100000001 + 0x0123456789abcdef (mod 2^64).
  li t0, 12288 * 12287 / 2
  li t1, 0x100000001
  mul t0, t0, t1
  li t1, 0x0123456789abcdef
  li t2, 12288
  mul t1, t1, t2
  add t0, t0, t1
  bne s2, t0, 90f
  mv ra, s7
  TEST_PASS
90:
  TEST_FAIL 1

  .data
  .align 12
stream:
  .set k, 0
  .rept 12288
  .dword k * 0x100000001 + 0x0123456789abcdef
  .set k, k + 1
  .endr
