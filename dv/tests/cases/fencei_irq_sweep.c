// FENCE.I clean sweep ended by an interrupt (doc/units/dcache.rst, "Clean sweep": every dirty
// line is written back; doc/integration.rst, "Snoop channel": a sweep may be ended early by an
// interrupt or a flush). Machine mode, the machine external interrupt enabled. Each round
// stores to 32 distinct lines (a value of its own in each), then executes FENCE.I; the
// testbench's interrupt model raises the machine external line 4 to 70 cycles after the
// sweep's first write-back AW (+irq_clean_aw=4:70, a fixed-seed draw per round), so the
// interrupt is often taken at the FENCE.I while its sweep runs. The handler waits until the
// line has fallen (the controller's acknowledge follows the take) and returns; an interrupted
// FENCE.I runs again. Checks: every round's FENCE.I retires (the testbench's watchdog), the
// stored values read back, one interrupt per round, at least MIN_AT_FENCE of them taken at the
// FENCE.I (else the race did not happen), and the testbench's final memory image after its own
// clean sweep equals Spike's (every dirty line written back). The co-simulation checks every
// interrupt at the instruction where the core took it. Exit codes: 1 a stored value read back
// wrong, 2 another trap than the machine external interrupt, 3 not one interrupt per round,
// 4 fewer than MIN_AT_FENCE interrupts at the FENCE.I. Spike's own reference run has no
// interrupt lines: there (marchid 5, the simulator's registered architecture ID; the
// co-simulation gives Spike the core's marchid) the interrupt counts are not required.
#include "elm_lib.h"

#define ROUNDS 40
#define LINES 32
#define AREA_LINES 64
#define MIN_AT_FENCE (ROUNDS / 4)
#define MEI_CAUSE 11
#define MIP_MEIP (1ull << 11)
#define SPIKE_MARCHID 5

static volatile uint64_t area[AREA_LINES * 8] __attribute__((aligned(64)));
static volatile uint64_t irq_total;
static volatile uint64_t irq_at_fence;
static volatile uint64_t irq_other;

void sweep_trap_entry(void);
void sweep_fence_i(void);
extern char sweep_fence_insn[];

// FENCE.I at a label of its own, so that the handler can tell an interrupt taken there.
__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl sweep_fence_i\n"
    "  .globl sweep_fence_insn\n"
    "sweep_fence_i:\n"
    "sweep_fence_insn:\n"
    "  fence.i\n"
    "  ret\n");

__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl sweep_trap_entry\n"
    "sweep_trap_entry:\n"
    "  addi sp, sp, -144\n"
    "  sd ra, 0(sp)\n sd t0, 8(sp)\n sd t1, 16(sp)\n sd t2, 24(sp)\n sd t3, 32(sp)\n"
    "  sd t4, 40(sp)\n sd t5, 48(sp)\n sd t6, 56(sp)\n sd a0, 64(sp)\n sd a1, 72(sp)\n"
    "  sd a2, 80(sp)\n sd a3, 88(sp)\n sd a4, 96(sp)\n sd a5, 104(sp)\n sd a6, 112(sp)\n"
    "  sd a7, 120(sp)\n"
    "  csrr a0, mcause\n"
    "  csrr a1, mepc\n"
    "  call sweep_irq_handle\n"
    "  ld ra, 0(sp)\n ld t0, 8(sp)\n ld t1, 16(sp)\n ld t2, 24(sp)\n ld t3, 32(sp)\n"
    "  ld t4, 40(sp)\n ld t5, 48(sp)\n ld t6, 56(sp)\n ld a0, 64(sp)\n ld a1, 72(sp)\n"
    "  ld a2, 80(sp)\n ld a3, 88(sp)\n ld a4, 96(sp)\n ld a5, 104(sp)\n ld a6, 112(sp)\n"
    "  ld a7, 120(sp)\n"
    "  addi sp, sp, 144\n"
    "  mret\n");

void sweep_irq_handle(uint64_t cause, uint64_t epc);
void sweep_irq_handle(uint64_t cause, uint64_t epc)
{
  uint64_t mip;
  if (cause != ((1ull << 63) | MEI_CAUSE)) elm_exit(2);
  irq_total++;
  if (epc == (uint64_t)(uintptr_t)sweep_fence_insn) irq_at_fence++;
  else irq_other++;
  // The line falls once the controller has seen the take: wait for it before returning.
  do {
    __asm__ volatile("csrr %0, mip" : "=r"(mip));
  } while (mip & MIP_MEIP);
}

int main(void)
{
  uint64_t marchid;
  __asm__ volatile("csrr %0, marchid" : "=r"(marchid));
  __asm__ volatile("csrw mtvec, %0" ::"r"((uint64_t)(uintptr_t)sweep_trap_entry));
  __asm__ volatile("csrw mie, %0" ::"r"(MIP_MEIP));
  __asm__ volatile("csrs mstatus, %0" ::"r"(8ull));
  for (int r = 0; r < ROUNDS; r++) {
    // 32 distinct lines: every other line of the area, shifted by one each round
    for (int i = 0; i < LINES; i++) {
      int line = (2 * i + (r & 1) + 4 * (r >> 1)) % AREA_LINES;
      area[8 * line + (i & 7)] = ((uint64_t)r << 32) | (uint64_t)(i * 8 + 1);
    }
    sweep_fence_i();
    for (int i = 0; i < LINES; i++) {
      int line = (2 * i + (r & 1) + 4 * (r >> 1)) % AREA_LINES;
      if (area[8 * line + (i & 7)] != (((uint64_t)r << 32) | (uint64_t)(i * 8 + 1))) elm_exit(1);
    }
  }
  __asm__ volatile("csrc mstatus, %0" ::"r"(8ull));
  elm_puts("interrupts: ");
  elm_puthex(irq_total);
  elm_puts(" at the FENCE.I ");
  elm_puthex(irq_at_fence);
  elm_puts(" elsewhere ");
  elm_puthex(irq_other);
  elm_putchar('\n');
  if (marchid == SPIKE_MARCHID) return 0;
  if (irq_total != ROUNDS) return 3;
  if (irq_at_fence < MIN_AT_FENCE) return 4;
  return 0;
}
