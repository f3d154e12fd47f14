// Trap delegation to S mode and the supervisor trap CSRs.
// medeleg and mideleg keep the delegated bits; traps taken in M mode stay in M mode whatever
// medeleg says; delegated exceptions from S and U mode reach the S handler with scause, sepc,
// stval and sstatus.SPP/SPIE/SIE as the privileged specification defines them, and SRET
// restores SIE from SPIE, sets SPIE and leaves SPP = U; an exception that is not delegated (a
// load access fault from U mode) goes to M mode. stvec in vectored mode sends interrupts to
// base + 4 * cause and exceptions to base, in direct mode everything to base. S-level
// interrupts: taken in S mode only with sstatus.SIE = 1 and the sie bit set, always in U mode
// when the sie bit is set. sstatus and sie are views of mstatus and mie; sepc bit 0 reads 0.
// mstatus.TSR makes SRET and mstatus.TVM makes satp accesses and SFENCE.VMA illegal in S mode
// (delegated illegal instruction, so the S handler takes them).
#include "elm_vm.h"

#define VA_UCODE 0x100000000ull  // U code snippets
#define VA_UDATA 0x100001000ull  // U data
#define VA_UFAULT 0x100002000ull // U page of a frame where no memory answers
#define PA_NONE 0x30000000ull    // no memory or device there
#define ASID 7
#define SBI_SET_MSTATUS 0x10
#define SBI_CLEAR_MSTATUS 0x11
#define MSTATUS_TVM (1ull << 20)
#define MSTATUS_TSR (1ull << 22)
#define VEC_DIRECT 16

// Vector table: 16 entries that record their index in vm_vec_hit and continue at vm_s_entry
// with every register intact; vec_direct records VEC_DIRECT.
#define VEC_STUB(i)                 \
  "vec_stub_" #i ":\n"              \
  "  csrrw sp, sscratch, sp\n"      \
  "  sd t0, -8(sp)\n"               \
  "  sd t1, -16(sp)\n"              \
  "  la t0, vm_vec_hit\n"           \
  "  li t1, " #i "\n"               \
  "  sd t1, 0(t0)\n"                \
  "  ld t0, -8(sp)\n"               \
  "  ld t1, -16(sp)\n"              \
  "  csrrw sp, sscratch, sp\n"      \
  "  j vm_s_entry\n"

__asm__(
    ".pushsection .text\n"
    ".option push\n"
    ".option norvc\n"
    ".align 8\n"
    "vec_table:\n"
    ".irp i, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15\n"
    "  j vec_stub_\\i\n"
    ".endr\n"
    ".align 2\n"
    "vec_direct:\n" VEC_STUB(16) VEC_STUB(0) VEC_STUB(1) VEC_STUB(2) VEC_STUB(3) VEC_STUB(4)
        VEC_STUB(5) VEC_STUB(6) VEC_STUB(7) VEC_STUB(8) VEC_STUB(9) VEC_STUB(10) VEC_STUB(11)
            VEC_STUB(12) VEC_STUB(13) VEC_STUB(14) VEC_STUB(15)
    "s_ebreak:\n"
    "  ebreak\n"
    "  ret\n"
    "s_illegal:\n"
    "  .word 0\n"
    "  ret\n"
    "s_sret:\n"
    "  sret\n"
    "  ret\n"
    "s_satp_read:\n"
    "  csrr a0, satp\n"
    "  ret\n"
    "s_sfence:\n"
    "  sfence.vma\n"
    "  ret\n"
    "s_enable_sie:\n"
    "  csrsi sstatus, 2\n"
    "s_enable_sie_next:\n"
    "  csrci sstatus, 2\n"
    "  ret\n"
    "m_ebreak:\n"
    "  ebreak\n"
    "  ret\n"
    "m_illegal:\n"
    "  .word 0\n"
    "  ret\n"
    ".option pop\n"
    ".popsection\n"
    ".pushsection .bss\n"
    ".align 3\n"
    "vm_vec_hit:\n"
    "  .dword 0\n"
    ".popsection\n");

extern uint8_t vec_table[];
extern uint8_t vec_direct[];
extern uint64_t vm_vec_hit;
extern void s_ebreak(void);
extern void s_illegal(void);
extern void s_sret(void);
extern uint64_t s_satp_read(void);
extern void s_sfence(void);
extern void s_enable_sie(void);
extern uint8_t s_enable_sie_next[];
extern void m_ebreak(void);
extern void m_illegal(void);

// Record of the last S-mode trap.
static volatile uint64_t t_cause;
static volatile uint64_t t_epc;
static volatile uint64_t t_tval;
static volatile uint64_t t_status;
static volatile uint64_t t_vec;
static volatile uint64_t t_count;

static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  t_cause = cause;
  t_epc = epc;
  t_tval = tval;
  t_status = CSRR(sstatus);
  t_vec = vm_vec_hit;
  vm_vec_hit = ~0ull;
  t_count++;
  if (cause == (CAUSE_INTERRUPT | IRQ_SSI)) {
    CSRC(sip, MIP_SSIP);
  } else if (cause == (CAUSE_INTERRUPT | IRQ_STI)) {
    vm_sbi(SBI_CLEAR_STIP, 0);
  } else if (cause & CAUSE_INTERRUPT) {
    vm_s_exit(0x4fd);
  }
  if (cause == CAUSE_ILLEGAL && epc == (uint64_t)(uintptr_t)s_sret) {
    vm_sbi(SBI_CLEAR_MSTATUS, MSTATUS_TSR);  // the handler's own SRET needs TSR = 0
  }
  if (!(t_status & MSTATUS_SPP)) {
    vm_user_done(regs, regs[REG_A0]);
  } else if (!(cause & CAUSE_INTERRUPT)) {
    CSRW(sepc, epc + 4);
  }
}

static volatile uint64_t m_cause;
static volatile uint64_t m_epc;
static volatile uint64_t m_count;

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)tval;
  if (cause == CAUSE_ECALL_S && regs[REG_A7] == SBI_SET_MSTATUS) {
    CSRS(mstatus, regs[REG_A0]);
  } else if (cause == CAUSE_ECALL_S && regs[REG_A7] == SBI_CLEAR_MSTATUS) {
    CSRC(mstatus, regs[REG_A0]);
  } else if (cause == CAUSE_BREAKPOINT || cause == CAUSE_ILLEGAL) {
    // Only M-mode code traps here with these causes (they are delegated).
    m_cause = cause;
    m_epc = epc;
    m_count++;
  } else {
    return 0;
  }
  CSRW(mepc, epc + 4);
  return 1;
}

#define DELEG (VM_MEDELEG_DEFAULT | (1ull << CAUSE_BREAKPOINT))

static uint64_t *root;

static void s_main(void)
{
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  uint64_t usp = VA_UDATA + PAGE_SIZE;
  vm_vec_hit = ~0ull;

  // Exception from S mode with SIE = 1: SPP = S, SPIE = 1, SIE = 0 in the handler; SRET
  // restores SIE = 1, SPIE = 1, SPP = U. Direct stvec (vm_s_entry): no vector stub runs.
  CSRS(sstatus, MSTATUS_SIE);
  s_ebreak();
  vm_check(t_count == 1 && t_cause == CAUSE_BREAKPOINT, 1);
  vm_check(t_epc == (uint64_t)(uintptr_t)s_ebreak && t_vec == ~0ull, 2);
  vm_check((t_status & (MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE)) ==
               (MSTATUS_SPP | MSTATUS_SPIE),
           3);
  uint64_t st = CSRR(sstatus);
  vm_check((st & (MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE)) == (MSTATUS_SPIE | MSTATUS_SIE),
           4);
  // With SIE = 0: SPIE = 0 in the handler, SIE stays 0 after SRET, SPIE = 1.
  CSRC(sstatus, MSTATUS_SIE);
  s_illegal();
  vm_check(t_count == 2 && t_cause == CAUSE_ILLEGAL, 5);
  vm_check(t_epc == (uint64_t)(uintptr_t)s_illegal, 6);
  vm_check((t_status & (MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE)) == MSTATUS_SPP, 7);
  st = CSRR(sstatus);
  vm_check((st & (MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE)) == MSTATUS_SPIE, 8);

  // Exceptions from U mode: ECALL (stval = 0), illegal instruction, load page fault (stval =
  // address), all delegated with SPP = U; a load access fault is not delegated: M mode takes it
  // (and forwards it to S mode).
  CSRW(stval, 0x5555);
  vm_check(vm_run_user(VA_UCODE + VM_USER_LI42, 0, usp) == 42, 9);
  vm_check(t_cause == CAUSE_ECALL_U && t_epc == VA_UCODE + VM_USER_LI42 + 4, 10);
  vm_check(t_tval == 0 && !(t_status & MSTATUS_SPP), 11);
  vm_run_user(VA_UCODE + 0x40, 0, usp);
  vm_check(t_cause == CAUSE_ILLEGAL && t_epc == VA_UCODE + 0x40, 12);
  vm_run_user(VA_UCODE + VM_USER_LD, VA_UDATA + 3 * PAGE_SIZE, usp);
  vm_check(t_cause == CAUSE_LOAD_PAGE && t_epc == VA_UCODE + VM_USER_LD, 13);
  vm_check(t_tval == VA_UDATA + 3 * PAGE_SIZE, 14);
  vm_run_user(VA_UCODE + VM_USER_SD, VA_UCODE, usp);
  vm_check(t_cause == CAUSE_STORE_PAGE && t_tval == VA_UCODE, 15);
  vm_check(vm_m_forwarded == 0, 16);
  vm_run_user(VA_UCODE + VM_USER_LD, VA_UFAULT + 8, usp);
  vm_check(vm_m_forwarded == 1 && t_cause == CAUSE_LOAD_ACCESS, 17);
  vm_check(t_epc == VA_UCODE + VM_USER_LD && t_tval == VA_UFAULT + 8, 18);
  vm_check(!(t_status & MSTATUS_SPP), 19);

  // Vectored stvec: exceptions at base, interrupts at base + 4 * cause.
  CSRW(stvec, (uint64_t)(uintptr_t)vec_table | 1);
  vm_check(CSRR(stvec) == ((uint64_t)(uintptr_t)vec_table | 1), 20);
  s_ebreak();
  vm_check(t_cause == CAUSE_BREAKPOINT && t_vec == 0, 21);
  // Software interrupt: pending, masked while SIE = 0, taken when SIE is set. (The SRETs to
  // U mode above left SIE = SPIE = 1.)
  vm_check(CSRR(sstatus) & MSTATUS_SIE, 50);
  CSRC(sstatus, MSTATUS_SIE);
  uint64_t n = t_count;
  CSRS(sie, MIP_SSIP);
  CSRS(sip, MIP_SSIP);
  vm_check((CSRR(sip) & MIP_SSIP) && t_count == n, 22);
  s_enable_sie();
  vm_check(t_count == n + 1 && t_cause == (CAUSE_INTERRUPT | IRQ_SSI), 23);
  vm_check(t_vec == IRQ_SSI && t_epc == (uint64_t)(uintptr_t)s_enable_sie_next, 24);
  vm_check((t_status & (MSTATUS_SPP | MSTATUS_SPIE)) == (MSTATUS_SPP | MSTATUS_SPIE), 25);
  vm_check(!(CSRR(sip) & MIP_SSIP), 26);
  // Timer interrupt, raised by M mode through mip.STIP.
  CSRS(sie, MIP_STIP);
  vm_sbi(SBI_SET_STIP, 0);
  vm_check((CSRR(sip) & MIP_STIP) && t_count == n + 1, 27);
  s_enable_sie();
  vm_check(t_count == n + 2 && t_cause == (CAUSE_INTERRUPT | IRQ_STI), 28);
  vm_check(t_vec == IRQ_STI && t_epc == (uint64_t)(uintptr_t)s_enable_sie_next, 29);
  vm_check(!(CSRR(sip) & MIP_STIP), 30);
  // sie bit clear: a pending interrupt is not taken even with SIE = 1.
  CSRC(sie, MIP_SSIP);
  CSRS(sip, MIP_SSIP);
  s_enable_sie();
  vm_check(t_count == n + 2, 31);
  // In U mode the interrupt is taken with SIE = 0 as soon as the sie bit is set: at the first
  // U-mode instruction.
  CSRS(sie, MIP_SSIP);
  vm_check(t_count == n + 2, 32);
  vm_run_user(VA_UCODE + VM_USER_LI42, 0, usp);
  vm_check(t_count == n + 3 && t_cause == (CAUSE_INTERRUPT | IRQ_SSI), 33);
  vm_check(t_vec == IRQ_SSI && t_epc == VA_UCODE + VM_USER_LI42, 34);
  vm_check(!(t_status & MSTATUS_SPP), 35);

  // Direct stvec: the interrupt goes to base.
  CSRW(stvec, (uint64_t)(uintptr_t)vec_direct);
  CSRS(sip, MIP_SSIP);
  s_enable_sie();
  vm_check(t_count == n + 4 && t_cause == (CAUSE_INTERRUPT | IRQ_SSI), 36);
  vm_check(t_vec == VEC_DIRECT, 37);
  s_ebreak();
  vm_check(t_cause == CAUSE_BREAKPOINT && t_vec == VEC_DIRECT, 38);
  CSRW(stvec, (uint64_t)(uintptr_t)vm_s_entry);
  CSRC(sie, MIP_SSIP | MIP_STIP);

  // sepc bit 0 reads zero; sscratch holds any value.
  uint64_t keep = CSRR(sepc);
  CSRW(sepc, 0x80001237ull);
  vm_check(CSRR(sepc) == 0x80001236ull, 39);
  CSRW(sepc, keep);
  keep = CSRR(sscratch);
  CSRW(sscratch, 0xfedcba9876543210ull);
  vm_check(CSRR(sscratch) == 0xfedcba9876543210ull, 40);
  CSRW(sscratch, keep);

  // TSR: SRET is illegal in S mode. TVM: satp and SFENCE.VMA are illegal in S mode.
  vm_sbi(SBI_SET_MSTATUS, MSTATUS_TSR);
  s_sret();
  vm_check(t_cause == CAUSE_ILLEGAL && t_epc == (uint64_t)(uintptr_t)s_sret, 41);
  vm_sbi(SBI_SET_MSTATUS, MSTATUS_TVM);
  n = t_count;
  s_satp_read();
  vm_check(t_count == n + 1 && t_cause == CAUSE_ILLEGAL, 42);
  vm_check(t_epc == (uint64_t)(uintptr_t)s_satp_read, 43);
  s_sfence();
  vm_check(t_count == n + 2 && t_cause == CAUSE_ILLEGAL, 44);
  vm_check(t_epc == (uint64_t)(uintptr_t)s_sfence, 45);
  vm_sbi(SBI_CLEAR_MSTATUS, MSTATUS_TVM);
  vm_check(s_satp_read() == VM_SATP(ASID, root) && t_count == n + 2, 46);
  vm_s_exit(0);
}

int main(void)
{
  // Delegation registers keep the bits this program delegates.
  CSRW(medeleg, DELEG);
  elm_check((CSRR(medeleg) & DELEG) == DELEG, 100);
  CSRW(mideleg, VM_MIDELEG_DEFAULT);
  elm_check((CSRR(mideleg) & VM_MIDELEG_DEFAULT) == VM_MIDELEG_DEFAULT, 101);
  // sstatus and sie are views of mstatus and mie.
  CSRS(mstatus, MSTATUS_SPP | MSTATUS_SUM);
  elm_check((CSRR(sstatus) & (MSTATUS_SPP | MSTATUS_SUM)) == (MSTATUS_SPP | MSTATUS_SUM), 102);
  CSRC(sstatus, MSTATUS_SPP | MSTATUS_SUM);
  elm_check(!(CSRR(mstatus) & (MSTATUS_SPP | MSTATUS_SUM)), 103);
  elm_check(!(CSRR(sstatus) & (MSTATUS_MPP | MSTATUS_MIE | MSTATUS_MPIE)), 104);
  CSRS(mie, MIP_STIP | (1ull << 7));
  elm_check((CSRR(sie) & (MIP_STIP | (1ull << 7))) == MIP_STIP, 105);
  CSRC(mie, MIP_STIP | (1ull << 7));
  elm_check(CSRR(sie) == 0, 106);
  // Traps taken in M mode stay there although medeleg delegates their causes.
  vm_pmp_all();
  CSRW(mscratch, (uint64_t)(uintptr_t)&vm_m_stack[512]);
  CSRW(mtvec, (uint64_t)(uintptr_t)vm_m_entry);
  vm_m_hook = m_hook;
  m_ebreak();
  elm_check(m_count == 1 && m_cause == CAUSE_BREAKPOINT, 107);
  elm_check(m_epc == (uint64_t)(uintptr_t)m_ebreak, 108);
  m_illegal();
  elm_check(m_count == 2 && m_cause == CAUSE_ILLEGAL, 109);
  elm_check(m_epc == (uint64_t)(uintptr_t)m_illegal, 110);

  root = vm_alloc();
  uint64_t *ucode = vm_alloc();
  uint64_t *udata = vm_alloc();
  vm_map_kernel(root);
  vm_user_page(ucode);
  ((uint32_t *)ucode)[0x40 / 4] = 0;  // all-zero word: illegal in U mode
  __asm__ volatile("fence.i" ::: "memory");
  vm_map(root, VA_UCODE, (uint64_t)(uintptr_t)ucode, 0, PTE_U | PTE_R | PTE_X | PTE_A);
  vm_map(root, VA_UDATA, (uint64_t)(uintptr_t)udata, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_UFAULT, PA_NONE, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_start_s(s_main, DELEG, VM_MIDELEG_DEFAULT);
}
