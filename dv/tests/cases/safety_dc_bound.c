// The 16-cycle bound from detection to fault_uncorrected_o for a double-bit error in a dirty
// D-cache line, with the bus timers off and the ROB head not interruptible. The program makes a
// line dirty, arms a double-bit injection into the D-cache data array (msafeinj: array 3,
// bits 0 and 1), and stores to the line again: the store's write into the array fires the
// injection. It then loads a device word (the HTIF page; the testbench answers every access
// +axi_latency cycles late, so the device load waits at the ROB head) and, right behind it, the
// corrupted word: that load executes while the head waits, its double-bit error is detected
// and the testbench measures the cycles from the detection to the rise of the uncorrected
// output (elm_tb_fault_latency, +fault_latency_blocked: with the head blocked). The load's
// hardware-error exception (cause 19) is taken once the device load has retired; the handler
// skips the load. The program checks FIRED, the trap and an uncorrected record of source 3
// with the word's address. On Spike (no injection) both loads complete.
#include "elm_fault.h"

#define LINE (FAULT_AREA + 0x2000ull)
#define DEV_WORD 0x40000100ull
#define CAUSE_HW_ERROR 19
#define SRC_DC_DATA 3
#define SEV_UNCORRECTED 2
// msafeinj: [0] ARM, [1] DOUBLE, [2] FIRED, [11:8] array, [23:16] BIT0, [31:24] BIT1.
#define INJ_DC_DATA_DOUBLE (1ull | (1ull << 1) | (3ull << 8) | (0ull << 16) | (1ull << 24))

static volatile uint64_t hw_traps;
static volatile uint64_t hw_tval;

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)regs;
  if (cause != CAUSE_HW_ERROR) {
    return 0;
  }
  hw_traps++;
  hw_tval = tval;
  CSRW(mepc, epc + 4);  // the load below is a 4-byte instruction
  return 1;
}

int main(void)
{
  int spike = on_spike();
  uint64_t dev;
  uint64_t val;
  fault_trap_setup(m_hook);
  elm_check((uint64_t)(uintptr_t)_stack_top <= FAULT_AREA, 1);
  elm_check(spike || CSRR_X(ELM_CSR_MSAFEBTO) == 0, 2);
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
  // The slow device load at the head, the corrupted load right behind it (x6 and x28: no
  // compressed form, so the handler's 4-byte skip is right). The corrupted load's address
  // starts from a CSR read just before the device load (a CSR instruction issues only at the
  // ROB head, so the chain starts when the device load is about to become the head, in either
  // configuration, however far ahead the front end runs) and goes through three dependent
  // divisions by 1 (about 35 cycles each), so that the load executes after the device load has
  // left for the bus (only at the ROB head) and before its answer (200 cycles).
  __asm__ volatile(
      "  li t4, 1\n"
      "  li t1, 0\n"
      "  csrr t2, mhartid\n"
      "  andi t2, t2, 0\n"
      "  add t2, t2, %[line]\n"
      "  ld %[dev], 0(%[devp])\n"
      "  divu t3, t2, t4\n"
      "  divu t3, t3, t4\n"
      "  divu t3, t3, t4\n"
      "  ld t1, 0(t3)\n"
      "  mv %[val], t1\n"
      : [dev] "=&r"(dev), [val] "=&r"(val)
      : [devp] "r"(DEV_WORD), [line] "r"(LINE)
      : "t1", "t2", "t3", "t4", "memory");
  elm_check(dev == 0, 4);
  if (spike) {
    elm_check(val == 2, 5);
    return 0;
  }
  elm_check(hw_traps == 1 && hw_tval == LINE, 6);
  // An uncorrected record of the D-cache data array with the word's address.
  int found = 0;
  for (uint64_t k = 0; k < 8; k++) {
    CSRW_X(ELM_CSR_MSAFESEL, k);
    uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
    if ((info & 1) && ((info >> 8) & 0x1f) == SRC_DC_DATA && ((info >> 2) & 3) == SEV_UNCORRECTED &&
        CSRR_X(ELM_CSR_MSAFEADDR) == LINE) {
      found = 1;
    }
  }
  elm_check(found, 7);
  return 0;
}
