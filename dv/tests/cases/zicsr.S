// Zicsr: CSRRW, CSRRS, CSRRC and their immediate forms on mscratch, with rd = x0 and rs1 = x0
// cases; counter reads used only through relations
// that hold on any implementation (mcycle does not decrease; two adjacent minstret reads
// differ by one).
#include "elm_test.h"
  TEST_BEGIN
  li s2, 0x5555aaaa5555aaaa
  csrw mscratch, s2
  csrr s4, mscratch
  CHECK s4, 0x5555aaaa5555aaaa, 1
  li s2, 0x0f
  csrrw s4, mscratch, s2
  CHECK s4, 0x5555aaaa5555aaaa, 2
  li s2, 0xf0
  csrrs s4, mscratch, s2
  CHECK s4, 0x0f, 3
  li s2, 0x3c
  csrrc s4, mscratch, s2
  CHECK s4, 0xff, 4
  csrr s4, mscratch
  CHECK s4, 0xc3, 5
  csrrwi s4, mscratch, 0x1f
  CHECK s4, 0xc3, 6
  csrrsi s4, mscratch, 0x0
  CHECK s4, 0x1f, 7
  csrrci s4, mscratch, 0x5
  CHECK s4, 0x1f, 8
  csrrsi s4, mscratch, 0x10
  CHECK s4, 0x1a, 9
  csrrw zero, mscratch, zero
  csrr s4, mscratch
  CHECK s4, 0, 10
  // mhartid is 0 for hart 0.
  csrr s4, mhartid
  CHECK s4, 0, 15
  // Counters: only relations between two reads are checked.
  csrr s4, mcycle
  csrr s5, mcycle
  bltu s5, s4, 90f
  csrr s4, minstret
  csrr s5, minstret
  sub s6, s5, s4
  CHECK s6, 1, 16
  TEST_PASS
90:
  TEST_FAIL 99
