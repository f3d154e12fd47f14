// Interrupts at random in supervisor mode under Sv39: the supervisor interrupts (SSI, STI, SEI)
// are delegated and taken in S mode (sstatus.SIE on), the machine interrupts are taken in M
// mode from S mode, while the S-mode program runs integer, memory, AMO and FP work that checks
// itself and the testbench's interrupt model raises the six lines at random (+irq_random). S
// mode also sets its own SSIP through sip. A cause taken more than BUDGET times has its enable
// cleared (Spike's own timer would otherwise interrupt the reference run without end). Every
// interrupt is checked by the co-simulation at the instruction where the core took it.
#include "elm_vm.h"

#define N 48
#define ROUNDS 3
#define BUDGET 2000
#define IRQ_MASK 0xaaaull
#define SIRQ_MASK 0x222ull

static int64_t a[N];
static volatile uint64_t s_count[12];
static volatile uint64_t m_count[12];
static volatile uint64_t amo_word;
static volatile uint64_t ssip_sets;

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  uint64_t code = cause & 0x3f;
  (void)regs;
  (void)epc;
  (void)tval;
  if (!(cause & CAUSE_INTERRUPT)) return 0;
  if (code >= 12) elm_exit(0x4f0);
  m_count[code]++;
  if (m_count[code] > BUDGET) CSRC(mie, 1ull << code);
  return 1;
}

static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  uint64_t code = cause & 0x3f;
  (void)regs;
  (void)epc;
  (void)tval;
  if (!(cause & CAUSE_INTERRUPT) || code >= 12) vm_s_exit(0x600 + (cause & 0xff));
  s_count[code]++;
  if (code == IRQ_SSI) CSRC(sip, MIP_SSIP);
  if (s_count[code] > BUDGET) CSRC(sie, 1ull << code);
}

static uint64_t lcg(uint64_t *s)
{
  *s = *s * 6364136223846793005ull + 1442695040888963407ull;
  return *s >> 17;
}

static void s_main(void)
{
  uint64_t seed = 99;
  double f = 0.0;
  uint64_t *root = vm_alloc();
  vm_map_kernel(root);
  CSRW(satp, VM_SATP(1, root));
  vm_sfence_all();
  CSRS(sie, SIRQ_MASK);
  CSRS(sstatus, MSTATUS_SIE);
  for (int r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < N; i++) a[i] = (int64_t)lcg(&seed);
    for (int i = 1; i < N; i++) {
      int64_t x = a[i];
      int j = i - 1;
      while (j >= 0 && a[j] > x) {
        a[j + 1] = a[j];
        j--;
      }
      a[j + 1] = x;
    }
    for (int i = 1; i < N; i++) vm_check(a[i - 1] <= a[i], 1);
    for (int i = 1; i <= 40; i++) f += 1.0 / (double)i;
    for (int i = 0; i < 32; i++) __atomic_fetch_add(&amo_word, (uint64_t)i, __ATOMIC_SEQ_CST);
    CSRS(sip, MIP_SSIP);
    ssip_sets++;
  }
  CSRC(sstatus, MSTATUS_SIE);
  vm_check(amo_word == (uint64_t)ROUNDS * 496, 2);
  vm_check(f > 5.0, 3);
  vm_check(s_count[IRQ_SSI] >= ssip_sets, 4);
  vm_s_exit(0);
}

int main(void)
{
  vm_m_hook = m_hook;
  CSRW(mie, IRQ_MASK);
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, SIRQ_MASK);
}
