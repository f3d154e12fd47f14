// Lost write response. The program writes a line at FAULT_AREA and
// evicts it from the data cache; the testbench drops the B response of the write to it
// (+axi_drop_write=80100000). With msafebto = BUS_TIMEOUT the write-back times out, the core
// raises the imprecise bus-error interrupt (mip bit 16, interrupt cause 16, taken in M mode)
// and logs a bus-timeout record; the handler clears mip bit 16. The program waits at most
// WAIT_LOOPS iterations for it. On Spike (no bus) the data is read back after the eviction.
#include "elm_fault.h"

#define LINE FAULT_AREA
#define WAIT_LOOPS 100000

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)regs;
  (void)epc;
  (void)tval;
  return fault_bus_irq(cause);
}

int main(void)
{
  int spike = on_spike();
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  fault_trap_setup(m_hook);
  if (!spike) {
    CSRW_X(ELM_CSR_MSAFEBTO, BUS_TIMEOUT);
    elm_check(CSRR_X(ELM_CSR_MSAFEBTO) == BUS_TIMEOUT, 2);
    CSRS(mie, 1ull << IRQ_BUS_ERROR);
    CSRS(mstatus, MSTATUS_MIE);
  }
  *(volatile uint64_t *)(uintptr_t)LINE = 0xabcdef;
  *(volatile uint64_t *)(uintptr_t)(LINE + 56) = 0x123456;
  evict_line(LINE);
  if (spike) {
    elm_check(*(volatile uint64_t *)(uintptr_t)LINE == 0xabcdef, 3);
    elm_check(*(volatile uint64_t *)(uintptr_t)(LINE + 56) == 0x123456, 4);
    return 0;
  }
  for (int i = 0; i < WAIT_LOOPS && fault_bus_irqs == 0; i++) {
    __asm__ volatile("nop");
  }
  CSRC(mstatus, MSTATUS_MIE);
  elm_check(fault_bus_irqs == 1, 5);
  elm_check(!(CSRR(mip) & (1ull << IRQ_BUS_ERROR)), 6);
  // Some record names the bus timeout.
  int found = 0;
  elm_check(CSRR_X(ELM_CSR_MSAFESTAT) & 0xff, 7);
  for (uint64_t k = 0; k < 8; k++) {
    CSRW_X(ELM_CSR_MSAFESEL, k);
    uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
    if ((info & 1) && ((info >> 8) & 0x1f) == SRC_BUS_TIMEOUT) {
      found = 1;
    }
  }
  elm_check(found, 8);
  return 0;
}
