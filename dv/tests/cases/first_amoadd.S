// The first LR or AMO after power-up (requirements: control state is reset, nothing relies on
// initial values; use case 3: never hang): the program's first memory access is amoadd.d to a
// line the core does not hold (dv/tests/cases/elm_first_amo.h). Run with +powerup_runs: the
// core is reset after each exit and the program runs again, the payload registers of the LSU's
// pipe stages starting from random values each time (tb_elm_core, "Repeated power-up"); a
// start that hangs fails on the retire watchdog, and +lsu_case=stale_amo fails a run in which
// no LR or AMO passed DC2 beside an invalid stage holding a PipeAmo payload.
  .macro FIRST_OP
  DO_AMOADD
  .endm
  .macro OTHER_OPS
  DO_LR
  DO_AMOOR
  .endm
#include "elm_first_amo.h"
