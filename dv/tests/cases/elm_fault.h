// elm_fault.h: helpers of the lost-response programs (fault_*.c), machine mode.
//
// The testbench drops one AXI response (the read of a given address, or the B of a write to
// it); the core, with the bus response timeout msafebto programmed, must turn it into a fault
// within the timeout. Spike has no bus and no safety CSRs: on Spike (marchid 5, the simulator's
// registered architecture ID) a program checks that the same accesses complete with the right
// data, and the safety CSRs are not touched. On the core they are required: an access to them
// that traps ends the test with exit code 0x502 (illegal instruction in M mode).
// Addresses: the lines the testbench drops are fixed, in RAM above the image (memory there reads
// zero until written). The trace differs from Spike's by design (compare=off); the programs
// check the data and the trap themselves.
#ifndef ELM_FAULT_H
#define ELM_FAULT_H

#define VM_M_ONLY
#include "elm_vm.h"
#include "../../../sw/elm_safety_regs.h"

#define SPIKE_MARCHID 5
#define SRC_BUS_TIMEOUT 16
// Programmed response timeout in core cycles; the testbench's +fault_timeout must match it.
#define BUS_TIMEOUT 256
#define FAULT_AREA 0x80100000ull  // first fixed line; the image must end below it
#define WAY_BYTES 4096ull         // L1 way size in both configurations (set index bits 11:6)
#define EVICT_LINES 64            // conflicting lines read to evict a line

// CSR access by a macro name of its number.
#define CSRR_X(n) CSRR(n)
#define CSRW_X(n, v) CSRW(n, v)

VM_FN int on_spike(void)
{
  return CSRR(marchid) == SPIKE_MARCHID;
}

// Read EVICT_LINES lines that map to the same L1 set as addr (stride WAY_BYTES), so that the
// line of addr leaves the data cache (written back if dirty).
VM_FN void evict_line(uint64_t addr)
{
  uint64_t sum = 0;
  for (uint64_t k = 1; k <= EVICT_LINES; k++) {
    sum += *(volatile uint64_t *)(uintptr_t)(addr + k * WAY_BYTES);
  }
  __asm__ volatile("" ::"r"(sum));
}

// M-mode trap set-up of a fault program: trap stack, vector and the program's hook.
VM_FN void fault_trap_setup(int (*hook)(uint64_t *regs, uint64_t cause, uint64_t epc,
                                        uint64_t tval))
{
  CSRW(mscratch, (uint64_t)(uintptr_t)&vm_m_stack[512]);
  CSRW(mtvec, (uint64_t)(uintptr_t)vm_m_entry);
  vm_m_hook = hook;
}

// On the core (not on Spike), program the bus response timeout and read it back; a mismatch
// ends the test with exit code `code`.
VM_FN void fault_set_timeout(int spike, int code)
{
  if (!spike) {
    CSRW_X(ELM_CSR_MSAFEBTO, BUS_TIMEOUT);
    elm_check(CSRR_X(ELM_CSR_MSAFEBTO) == BUS_TIMEOUT, code);
  }
}

// A load access fault returns past the faulting load (the access's data reads zero).
VM_FN int fault_load_fixup(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  if (cause != CAUSE_LOAD_ACCESS) {
    return 0;
  }
  CSRW(mepc, vm_fixup(regs, cause, epc, tval));
  return 1;
}

// The imprecise bus-error interrupt (mip bit 16) is counted and cleared.
#define IRQ_BUS_ERROR 16
static volatile uint64_t fault_bus_irqs;

VM_FN int fault_bus_irq(uint64_t cause)
{
  if (cause != (CAUSE_INTERRUPT | IRQ_BUS_ERROR)) {
    return 0;
  }
  fault_bus_irqs++;
  CSRC(mip, 1ull << IRQ_BUS_ERROR);
  return 1;
}

#endif
