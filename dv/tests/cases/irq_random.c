// Interrupts at random: machine mode with all six interrupt enables set and mstatus.MIE on,
// running integer, memory, AMO and FP work that checks itself, while the testbench's
// interrupt model raises the six lines at random (+irq_random). The handler counts each cause,
// reads time (when the time CSR exists: Spike's reference run without Zicntr traps the probe)
// and mip, sets and clears the software-written SSIP, and returns with MRET; a
// cause taken more than Budget times has its enable cleared (Spike's own timer, which the core
// does not have, would otherwise interrupt the reference run without end). Every interrupt is
// checked by the co-simulation at the instruction where the core took it.
#include "elm_lib.h"

#define N 64
#define ROUNDS 3
#define BUDGET 2000

static int64_t a[N];
static int64_t b[N];
static volatile uint64_t irq_count[12];
static volatile uint64_t last_time;
static volatile uint64_t amo_word;
static volatile uint64_t ssip_sets;
static volatile int time_probe;  // 1 while the time CSR is probed
static volatile int time_ok = 1;  // the time CSR exists

void irq_trap_entry(void);

__asm__(
    "  .text\n"
    "  .align 2\n"
    "  .globl irq_trap_entry\n"
    "irq_trap_entry:\n"
    "  addi sp, sp, -144\n"
    "  sd ra, 0(sp)\n"
    "  sd t0, 8(sp)\n"
    "  sd t1, 16(sp)\n"
    "  sd t2, 24(sp)\n"
    "  sd t3, 32(sp)\n"
    "  sd t4, 40(sp)\n"
    "  sd t5, 48(sp)\n"
    "  sd t6, 56(sp)\n"
    "  sd a0, 64(sp)\n"
    "  sd a1, 72(sp)\n"
    "  sd a2, 80(sp)\n"
    "  sd a3, 88(sp)\n"
    "  sd a4, 96(sp)\n"
    "  sd a5, 104(sp)\n"
    "  sd a6, 112(sp)\n"
    "  sd a7, 120(sp)\n"
    "  csrr a0, mcause\n"
    "  call irq_handle\n"
    "  ld ra, 0(sp)\n"
    "  ld t0, 8(sp)\n"
    "  ld t1, 16(sp)\n"
    "  ld t2, 24(sp)\n"
    "  ld t3, 32(sp)\n"
    "  ld t4, 40(sp)\n"
    "  ld t5, 48(sp)\n"
    "  ld t6, 56(sp)\n"
    "  ld a0, 64(sp)\n"
    "  ld a1, 72(sp)\n"
    "  ld a2, 80(sp)\n"
    "  ld a3, 88(sp)\n"
    "  ld a4, 96(sp)\n"
    "  ld a5, 104(sp)\n"
    "  ld a6, 112(sp)\n"
    "  ld a7, 120(sp)\n"
    "  addi sp, sp, 144\n"
    "  mret\n");

void irq_handle(uint64_t cause)
{
  uint64_t code = cause & 0x3f;
  uint64_t t;
  uint64_t ip;
  if ((int64_t)cause >= 0 && code == 2 && time_probe) {
    uint64_t epc;
    __asm__ volatile("csrr %0, mepc" : "=r"(epc));
    __asm__ volatile("csrw mepc, %0" ::"r"(epc + 4));
    time_ok = 0;
    return;
  }
  if ((int64_t)cause >= 0 || code >= 12) elm_exit(0x400 + (int)code);
  irq_count[code]++;
  if (time_ok) {
    __asm__ volatile("csrr %0, time" : "=r"(t));
    if (t < last_time) elm_exit(0x300);
    last_time = t;
  }
  __asm__ volatile("csrr %0, mip" : "=r"(ip));
  if (code == 1) __asm__ volatile("csrc mip, %0" ::"r"(2ull));
  if (irq_count[code] > BUDGET) __asm__ volatile("csrc mie, %0" ::"r"(1ull << code));
  (void)ip;
}

static uint64_t lcg(uint64_t *s)
{
  *s = *s * 6364136223846793005ull + 1442695040888963407ull;
  return *s >> 17;
}

static void insertion_sort(int64_t *v, int n)
{
  for (int i = 1; i < n; i++) {
    int64_t x = v[i];
    int j = i - 1;
    while (j >= 0 && v[j] > x) {
      v[j + 1] = v[j];
      j--;
    }
    v[j + 1] = x;
  }
}

static uint64_t crc64(const int64_t *v, int n)
{
  uint64_t c = ~0ull;
  for (int i = 0; i < n; i++) {
    c ^= (uint64_t)v[i];
    for (int k = 0; k < 8; k++) c = (c >> 1) ^ (0xc96c5795d7870f42ull & -(c & 1));
  }
  return c;
}

static double fp_work(int n)
{
  double s = 0.0;
  for (int i = 1; i <= n; i++) s += 1.0 / (double)i + (double)(i % 7) * 0.25;
  return s;
}

static int __attribute__((noinline)) run(void)
{
  uint64_t seed = 12345;
  uint64_t sum = 0;
  double fsum = 0.0;
  __asm__ volatile("csrw mtvec, %0" ::"r"((uint64_t)irq_trap_entry));
  time_probe = 1;
  __asm__ volatile(".option push\n.option norvc\ncsrr %0, time\n.option pop" : "=r"(last_time));
  time_probe = 0;
  __asm__ volatile("csrw mie, %0" ::"r"(0xaaaull));
  __asm__ volatile("csrs mstatus, %0" ::"r"(8ull));
  for (int r = 0; r < ROUNDS; r++) {
    // mstatus.FS Clean, then an FP result makes it Dirty again (privileged specification,
    // the FS field), with interrupts arriving in between.
    uint64_t st;
    __asm__ volatile("csrc mstatus, %0" ::"r"(0x2000ull));
    fsum += (double)r;
    __asm__ volatile("csrr %0, mstatus" : "=r"(st));
    elm_check(((st >> 13) & 3) == 3, 6);
    for (int i = 0; i < N; i++) {
      a[i] = (int64_t)lcg(&seed) - (1ll << 45);
      b[i] = a[i];
    }
    insertion_sort(a, N);
    for (int i = 1; i < N; i++) elm_check(a[i - 1] <= a[i], 1);
    sum += crc64(a, N) ^ crc64(b, N);
    fsum += fp_work(40 + r);
    for (int i = 0; i < 64; i++) __atomic_fetch_add(&amo_word, (uint64_t)i, __ATOMIC_SEQ_CST);
    // A software interrupt of the program's own: SSIP set, taken at once, cleared by the
    // handler.
    __asm__ volatile("csrs mip, %0" ::"r"(2ull));
    ssip_sets++;
  }
  __asm__ volatile("csrc mstatus, %0" ::"r"(8ull));
  elm_check(amo_word == (uint64_t)ROUNDS * 2016, 2);
  elm_check(fsum > 50.0, 3);
  elm_check(irq_count[1] >= ssip_sets, 4);
  elm_puts("irq counts:");
  for (int i = 1; i < 12; i += 2) {
    elm_putchar(' ');
    elm_puthex(irq_count[i]);
  }
  elm_putchar('\n');
  return (sum == 0) ? 5 : 0;
}

// The FPU is enabled before any function that may keep FP registers runs.
int main(void)
{
  elm_fp_enable();
  return run();
}
