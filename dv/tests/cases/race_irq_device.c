// Race of the requirements: an interrupt while a device load is outstanding. Machine mode with
// the machine external and software interrupts enabled (the testbench's interrupt model raises
// those lines at random, +irq_random with +irq_mask=808) runs loops of device loads from words
// in the HTIF page (device space: uncached, strongly ordered, performed at the ROB head), mixed
// with device stores that change the words and with cacheable work. A device load whose read
// has been sent must complete before an interrupt is taken (the device was read; performing it
// twice would repeat a side effect), so the value each load returns is the one the program
// last stored, and the co-simulation checks every interrupt at the instruction where the core
// took it. The testbench counts the cycles in which an enabled interrupt was pending while a
// device load was outstanding (+race=irq_dev fails the test when none occurred, and when a
// commit flush dropped a device load whose read had been sent).
#include "elm_lib.h"

#define ROUNDS 400
#define WORDS 8

// Device words beside the HTIF words (their page is device space); initial values from the ELF.
static volatile uint64_t dev_word[WORDS] __attribute__((section(".tohost"), aligned(64))) = {
    0x1111111111111111ull, 0x2222222222222222ull, 0x3333333333333333ull, 0x4444444444444444ull,
    0x5555555555555555ull, 0x6666666666666666ull, 0x7777777777777777ull, 0x8888888888888888ull};
static uint64_t shadow[WORDS];
static volatile uint64_t irq_count[12];
static int64_t work[64];

void race_trap_entry(void);

__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl race_trap_entry\n"
    "race_trap_entry:\n"
    "  addi sp, sp, -144\n"
    "  sd ra, 0(sp)\n sd t0, 8(sp)\n sd t1, 16(sp)\n sd t2, 24(sp)\n sd t3, 32(sp)\n"
    "  sd t4, 40(sp)\n sd t5, 48(sp)\n sd t6, 56(sp)\n sd a0, 64(sp)\n sd a1, 72(sp)\n"
    "  sd a2, 80(sp)\n sd a3, 88(sp)\n sd a4, 96(sp)\n sd a5, 104(sp)\n sd a6, 112(sp)\n"
    "  sd a7, 120(sp)\n"
    "  csrr a0, mcause\n"
    "  call race_irq_handle\n"
    "  ld ra, 0(sp)\n ld t0, 8(sp)\n ld t1, 16(sp)\n ld t2, 24(sp)\n ld t3, 32(sp)\n"
    "  ld t4, 40(sp)\n ld t5, 48(sp)\n ld t6, 56(sp)\n ld a0, 64(sp)\n ld a1, 72(sp)\n"
    "  ld a2, 80(sp)\n ld a3, 88(sp)\n ld a4, 96(sp)\n ld a5, 104(sp)\n ld a6, 112(sp)\n"
    "  ld a7, 120(sp)\n"
    "  addi sp, sp, 144\n"
    "  mret\n");

void race_irq_handle(uint64_t cause);
void race_irq_handle(uint64_t cause)
{
  uint64_t code = cause & 0x3f;
  if ((int64_t)cause >= 0 || code >= 12) elm_exit(0x400 + (int)code);
  irq_count[code]++;
}

static uint64_t lcg(uint64_t *s)
{
  *s = *s * 6364136223846793005ull + 1442695040888963407ull;
  return *s >> 11;
}

int main(void)
{
  uint64_t seed = 99;
  uint64_t sum = 0;
  for (int i = 0; i < WORDS; i++) shadow[i] = dev_word[i];
  for (int i = 0; i < 64; i++) work[i] = (int64_t)i * 3;
  __asm__ volatile("csrw mtvec, %0" ::"r"((uint64_t)race_trap_entry));
  __asm__ volatile("csrw mie, %0" ::"r"(0x808ull));
  __asm__ volatile("csrs mstatus, %0" ::"r"(8ull));
  for (int r = 0; r < ROUNDS; r++) {
    uint64_t x = lcg(&seed);
    // Back-to-back device loads: each waits at the ROB head for its response.
    for (int k = 0; k < 6; k++) {
      unsigned w = (unsigned)((x >> (3 * k)) % WORDS);
      uint64_t v = dev_word[w];
      elm_check(v == shadow[w], 1);
      sum += v;
      work[(r + k) & 63] += (int64_t)(v >> 60);
    }
    // A device store now and then, so that a repeated or stale read would be seen.
    if ((x & 3) == 0) {
      unsigned w = (unsigned)((x >> 20) % WORDS);
      shadow[w] = x ^ sum;
      dev_word[w] = shadow[w];
    }
  }
  __asm__ volatile("csrc mstatus, %0" ::"r"(8ull));
  elm_puts("interrupts taken:");
  elm_putchar(' ');
  elm_puthex(irq_count[3]);
  elm_putchar(' ');
  elm_puthex(irq_count[11]);
  elm_putchar('\n');
  return (sum == 0) ? 3 : 0;
}
