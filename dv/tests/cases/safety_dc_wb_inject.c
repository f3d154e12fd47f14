// The write-back path of the 16-cycle bound (doc/units/safety.rst, "The 16-cycle bound per
// path"): a double-bit error in a dirty D-cache word that no instruction reads, found only as
// the line is written back. The program makes a line dirty, arms a double-bit injection into
// the D-cache data array (msafeinj: array 3, bits 0 and 1) and stores to the line again (the
// store's write into the array fires the injection), then evicts the line with loads of 64
// lines of its set. The write-back buffer decodes the beat with the double-bit word as it sends
// it; elm_core gives the event to the safety unit as uncorrected with the trap flag: a precise
// hardware-error exception (cause 19) at the ROB head with mtval the word's physical address,
// an uncorrected record of source 3 with that address, and fault_uncorrected_o, whose rise
// within 16 cycles of the detection the testbench checks in every test (elm_tb_fault_latency).
// The handler returns to mepc (the head instruction has not executed). Memory then holds the
// corrupt word (AXI4 carries no poison): the program writes the whole doubleword again, so the
// final image holds good data. On Spike (no injection) no trap comes.
#include "elm_fault.h"

#define LINE (FAULT_AREA + 0x3040ull)
#define CAUSE_HW_ERROR 19
#define SRC_DC_DATA 3
#define SEV_UNCORRECTED 2
// msafeinj: [0] ARM, [1] DOUBLE, [2] FIRED, [11:8] array, [23:16] BIT0, [31:24] BIT1.
#define INJ_DC_DATA_DOUBLE (1ull | (1ull << 1) | (3ull << 8) | (0ull << 16) | (1ull << 24))

static volatile uint64_t hw_traps;
static volatile uint64_t hw_tval;
static volatile uint64_t other_traps;

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)regs;
  (void)epc;
  if (cause != CAUSE_HW_ERROR) {
    other_traps++;
    return 0;
  }
  hw_traps++;
  hw_tval = tval;
  return 1;  // back to mepc: the instruction at the head had not executed
}

int main(void)
{
  int spike = on_spike();
  fault_trap_setup(m_hook);
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  *(volatile uint64_t *)(uintptr_t)LINE = 1;
  __asm__ volatile("fence rw, rw" ::: "memory");
  // Arm, store, drain: the store's write into the data array takes the injection.
  __asm__ volatile(
      "  beqz %[spike], 1f\n"
      "  j 2f\n"
      "1:csrw " ELM_SAFETY_STR(ELM_CSR_MSAFEINJ) ", %[inj]\n"
      "2:sd %[two], 0(%[line])\n"
      "  fence rw, rw\n"
      :
      : [spike] "r"((uint64_t)spike), [inj] "r"(INJ_DC_DATA_DOUBLE), [two] "r"(2ull),
        [line] "r"(LINE)
      : "memory");
  if (!spike) {
    // FIRED set, ARM cleared, DOUBLE as written (a read/write field the fire leaves alone).
    elm_check((CSRR_X(ELM_CSR_MSAFEINJ) & 7) == 6, 3);
  }
  // No load of the line: it leaves the cache as a victim, and its write-back finds the error.
  evict_line(LINE);
  __asm__ volatile("fence rw, rw" ::: "memory");
  for (int k = 0; k < 2000 && !spike && hw_traps == 0; k++) {
    __asm__ volatile("nop");
  }
  elm_check(other_traps == 0, 4);
  if (!spike) {
    elm_check(hw_traps == 1, 5);
    elm_check(hw_tval == LINE, 6);
    // An uncorrected record of the D-cache data array with the word's address.
    int found = 0;
    for (uint64_t k = 0; k < 8; k++) {
      CSRW_X(ELM_CSR_MSAFESEL, k);
      uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
      if ((info & 1) && ((info >> 8) & 0x1f) == SRC_DC_DATA &&
          ((info >> 2) & 3) == SEV_UNCORRECTED && CSRR_X(ELM_CSR_MSAFEADDR) == LINE) {
        found = 1;
      }
    }
    elm_check(found, 7);
  }
  // Good data again in the whole doubleword (memory holds the corrupt word).
  *(volatile uint64_t *)(uintptr_t)LINE = 3;
  __asm__ volatile("fence rw, rw" ::: "memory");
  elm_check(*(volatile uint64_t *)(uintptr_t)LINE == 3, 8);
  return 0;
}
