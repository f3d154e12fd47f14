// Safe-state grant after lost responses with the bus response timers on. The testbench drops
// the R response of the first read of the line at FAULT_AREA (+axi_drop_read=80100000) and the
// B response of the first write to the line at FAULT_AREA + 0x1000 (+axi_drop_write=80101000),
// for good. With msafebto = BUS_TIMEOUT the read becomes a precise load access fault and the
// write-back the imprecise bus-error interrupt; both transactions stay open on the AXI master
// with their IDs quarantined. The program then marks slot 0 and keeps retiring; the testbench's
// safety manager requests the safe state at that mark (+safe_state_at_mark=0) and the test ends
// at the grant (+safe_state_end), where the IDs open at the ports must be exactly the two
// dropped transactions' (elm_tb_safe_check). On Spike (no bus) the accesses complete and the
// program exits.
#include "elm_fault.h"

#define LOST_RD FAULT_AREA
#define LOST_WB (FAULT_AREA + 0x1000ull)
#define WAIT_LOOPS 100000

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  return fault_bus_irq(cause) || fault_load_fixup(regs, cause, epc, tval);
}

int main(void)
{
  int spike = on_spike();
  fault_trap_setup(m_hook);
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  if (!spike) {
    CSRW_X(ELM_CSR_MSAFEBTO, BUS_TIMEOUT);
    elm_check(CSRR_X(ELM_CSR_MSAFEBTO) == BUS_TIMEOUT, 2);
    CSRS(mie, 1ull << IRQ_BUS_ERROR);
    CSRS(mstatus, MSTATUS_MIE);
  }
  vm_clear_trap();
  uint64_t v = vm_ld(LOST_RD);
  elm_check(spike ? (vm_traps == 0 && v == 0) : (vm_traps == 1 && vm_last_tval == LOST_RD), 3);
  *(volatile uint64_t *)(uintptr_t)LOST_WB = 0x5afe;
  evict_line(LOST_WB);
  if (spike) {
    elm_check(*(volatile uint64_t *)(uintptr_t)LOST_WB == 0x5afe, 4);
    return 0;
  }
  for (int i = 0; i < WAIT_LOOPS && fault_bus_irqs == 0; i++) {
    __asm__ volatile("nop");
  }
  elm_check(fault_bus_irqs == 1, 5);
  // Both timeouts are recorded (source 16, one record per address).
  int found = 0;
  for (uint64_t k = 0; k < 8; k++) {
    CSRW_X(ELM_CSR_MSAFESEL, k);
    uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
    if ((info & 1) && ((info >> 8) & 0x1f) == SRC_BUS_TIMEOUT) {
      found++;
    }
  }
  elm_check(found == 2, 6);
  // The safety manager requests the safe state at this mark; the core halts here.
  elm_mark(0);
  for (;;) {
    __asm__ volatile("nop");
  }
  return 0;
}
