// Lost read response. The testbench drops the R response of the
// first read of the line at FAULT_AREA (+axi_drop_read=80100000), and answers it late_cycles
// later when +axi_late=N is given. With msafebto = BUS_TIMEOUT the load that missed becomes a
// precise load access fault (mcause 5, mtval = the address); the testbench measures the cycles
// from the dropped read's address handshake to the trap on the trace (+fault_timeout,
// +fault_cause); a bus-timeout record is logged. Reads of other lines after
// the fault reuse the bus IDs and must return their own data, not the late response (zero);
// the retried load completes. On Spike every load completes (see elm_fault.h).
#include "elm_fault.h"

#define LOST FAULT_AREA
#define NCHECK 16

static const uint64_t check_lines[NCHECK][8] __attribute__((aligned(64))) = {
    {0x1000}, {0x1001}, {0x1002}, {0x1003}, {0x1004}, {0x1005}, {0x1006}, {0x1007},
    {0x1008}, {0x1009}, {0x100a}, {0x100b}, {0x100c}, {0x100d}, {0x100e}, {0x100f}};

int main(void)
{
  int spike = on_spike();
  fault_trap_setup(fault_load_fixup);
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  fault_set_timeout(spike, 2);
  vm_clear_trap();
  uint64_t v = vm_ld(LOST);
  if (spike) {
    elm_check(vm_traps == 0 && v == 0, 3);
  } else {
    elm_check(vm_traps == 1 && vm_last_cause == CAUSE_LOAD_ACCESS, 4);
    elm_check(vm_last_tval == LOST && vm_last_epc == (uint64_t)(uintptr_t)vm_ld, 5);
  }
  uint64_t traps = vm_traps;
  for (int i = 0; i < NCHECK; i++) {
    elm_check(vm_ld((uint64_t)(uintptr_t)&check_lines[i][0]) == 0x1000 + (uint64_t)i, 16 + i);
  }
  elm_check(vm_ld(LOST) == 0 && vm_ld(LOST + 8) == 0 && vm_traps == traps, 8);
  if (!spike) {
    elm_check((CSRR_X(ELM_CSR_MSAFESTAT) & 0xff) == 1, 9);
    CSRW_X(ELM_CSR_MSAFESEL, 0);
    uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
    elm_check((info & 1) && ((info >> 8) & 0x1f) == SRC_BUS_TIMEOUT, 10);
  }
  return 0;
}
