// Lost read with the bus response timers off. The testbench drops the R response of the first
// read of the line at FAULT_AREA for good (+axi_drop_read=80100000). msafebto stays 0 (its reset
// value: no response timer), so the load that missed waits and retirement stops; the commit
// watchdog (msafewdt = WDT_TIMEOUT reference cycles) raises the fatal fault, which requests the
// safe state (msafectl.FATAL_SAFE, set at reset); the bus interface abandons the lost read at its
// drain bound and the core grants the safe state. The testbench ends the test at the grant
// (+safe_state_end) and checks the fatal and the uncorrected fault (the abandoned read's
// bus-timeout record), the grant's bound after the fatal fault, and that no AXI transaction but
// the dropped one is open while the safe state is granted. The program never passes the load on
// the core; on Spike the load completes and the program exits.
#include "elm_fault.h"

#define WDT_TIMEOUT 256  // reference cycles without a retirement

int main(void)
{
  int spike = on_spike();
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  if (!spike) {
    elm_check(CSRR_X(ELM_CSR_MSAFEBTO) == 0, 2);
    CSRW_X(ELM_CSR_MSAFEWDT, WDT_TIMEOUT);
    elm_check(CSRR_X(ELM_CSR_MSAFEWDT) == WDT_TIMEOUT, 3);
  }
  uint64_t v = *(volatile uint64_t *)(uintptr_t)FAULT_AREA;
  elm_check(spike && v == 0, 4);
  return 0;
}
