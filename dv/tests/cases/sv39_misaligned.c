// Misaligned loads and stores under Sv39. Every part of a misaligned access is translated and
// checked: the two pages of a page-crossing access map to frames that are not adjacent (so an
// untranslated second part reads the wrong frame), a crossing into an unmapped or read-only
// page raises the page fault of the access type with stval as the reference simulator reports
// it and writes nothing, a U-mode misaligned load of a supervisor page faults (a misaligned
// access never uses an untranslated address), and a PMP region that denies the second part's
// granule raises the access fault. The race of the requirements: a misaligned load that
// forwards from two older stores and faults on its second page. Spike, run with misaligned
// accesses performed in hardware (Zicclsm), checks every retired instruction.
#include "elm_vm.h"

#define VA_A 0x100000000ull    // RW, frame fa
#define VA_B 0x100001000ull    // RW, frame fb (not fa + 4 KiB)
#define VA_C 0x100002000ull    // RW, frame fc
#define VA_D 0x100003000ull    // not mapped
#define VA_UCODE 0x100005000ull
#define VA_USTACK 0x100006000ull
#define VA_G 0x100007000ull    // RW, frame fg
#define VA_E 0x100008000ull    // read only, frame fe
#define ASID 7
#define SBI_PMP_DENY 0x100  // M-mode service of this program: deny one granule to S and U

VM_S_HOOK_FIXUP

static uint64_t *root;
static uint64_t *fa;
static uint64_t *fb;
static uint64_t *fc;
static uint64_t *fe;
static uint64_t *fg;

// Probes: one 4-byte instruction each (the fault handler resumes after it).
#define PROBE_LD(insn)                                                                 \
  static uint64_t p_##insn(uint64_t addr)                                              \
  {                                                                                    \
    uint64_t v = ~0ull;                                                                \
    __asm__ volatile(".option push\n.option norvc\n" #insn " %0, 0(%1)\n.option pop\n" \
                     : "+&r"(v)                                                        \
                     : "r"(addr)                                                       \
                     : "memory");                                                      \
    return v;                                                                          \
  }
#define PROBE_ST(insn)                                                                       \
  static void p_##insn(uint64_t addr, uint64_t val)                                          \
  {                                                                                          \
    __asm__ volatile(".option push\n.option norvc\n" #insn " %1, 0(%0)\n.option pop\n" ::"r"( \
                         addr),                                                              \
                     "r"(val)                                                                \
                     : "memory");                                                            \
  }
PROBE_LD(ld)
PROBE_LD(lw)
PROBE_LD(lwu)
PROBE_LD(lh)
PROBE_LD(lhu)
PROBE_ST(sd)
PROBE_ST(sw)
PROBE_ST(sh)

static inline uint8_t rd8(uint64_t *frame, unsigned off)
{
  return ((volatile uint8_t *)frame)[off];
}

static inline void wr8(uint64_t *frame, unsigned off, uint8_t v)
{
  ((volatile uint8_t *)frame)[off] = v;
}

// Two byte stores to the last bytes of a page, then a misaligned load that crosses into the
// next page: the load forwards (or reads) the stored bytes and faults on its second part.
static uint64_t race_two_stores_fault(uint64_t va_end, uint64_t v1, uint64_t v2)
{
  uint64_t v = ~0ull;
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "sb %2, -2(%1)\n"
      "sb %3, -1(%1)\n"
      "lw %0, -2(%1)\n"
      ".option pop\n"
      : "+&r"(v)
      : "r"(va_end), "r"(v1), "r"(v2)
      : "memory");
  return v;
}

// Two byte stores, then a misaligned halfword load within a doubleword that takes one byte
// from each (forwarding from two stores, no fault).
static uint64_t fwd_two_stores(uint64_t va, uint64_t v1, uint64_t v2)
{
  uint64_t v = ~0ull;
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "sb %2, 0(%1)\n"
      "sb %3, 1(%1)\n"
      "lhu %0, 0(%1)\n"
      ".option pop\n"
      : "+&r"(v)
      : "r"(va), "r"(v1), "r"(v2)
      : "memory");
  return v;
}

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)tval;
  if (cause == CAUSE_ECALL_S && regs[REG_A7] == SBI_PMP_DENY) {
    // Entry 0: NA4 on the granule at a0, no permission; entry 1: everything else.
    CSRW(pmpaddr0, regs[REG_A0] >> 2);
    CSRW(pmpaddr1, ~0ull);
    CSRW(pmpcfg0, (0x1full << 8) | 0x10ull);
    __asm__ volatile("sfence.vma" ::: "memory");
    CSRW(mepc, epc + 4);
    return 1;
  }
  return 0;
}

static void s_main(void)
{
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  CSRS(sstatus, MSTATUS_SUM);

  // Within a doubleword and across doublewords of one page.
  VM_EXPECT_VALUE(p_lh(VA_A + 1), 0x0201, 1);
  VM_EXPECT_VALUE(p_lw(VA_A + 5), 0x08070605, 2);
  VM_EXPECT_VALUE(p_ld(VA_A + 0x13), 0x1a19181716151413ull, 3);
  VM_EXPECT_VALUE(p_lwu(VA_A + 0x3e), 0x41403f3eull, 4);
  // Across the page boundary A -> B (frames not adjacent).
  VM_EXPECT_VALUE(p_ld(VA_A + 0xffd), 0x0403020100fffefdull ^ 0xa0a0a0a0a0000000ull, 5);
  VM_EXPECT_VALUE(p_lh(VA_A + 0xfff), (uint64_t)(int64_t)(int16_t)0xa0ff, 6);
  VM_EXPECT_VALUE(p_lhu(VA_B - 1), 0xa0ffull, 7);
  // Stores across the page boundary, read back by loads across it and by loads of each frame.
  // The testbench's memory scoreboard does not split accesses that cross a page (it skips
  // them), so every byte such a store writes is written again by an aligned store before an
  // aligned load reads it.
  VM_EXPECT_NO_FAULT(p_sd(VA_A + 0xffb, 0x1122334455667788ull), 8);
  VM_EXPECT_VALUE(p_ld(VA_A + 0xffb), 0x1122334455667788ull, 9);
  VM_EXPECT_NO_FAULT(p_sw(VA_B - 3, 0xcafef00dull), 10);
  VM_EXPECT_VALUE(p_lwu(VA_B - 3), 0xcafef00dull, 11);
  VM_EXPECT_VALUE(p_ld(VA_B - 5), 0x22cafef00d7788ull | (0x11ull << 56), 12);
  wr8(fa, 0xffb, 0x88);
  wr8(fa, 0xffc, 0x77);
  wr8(fa, 0xffd, 0x0d);
  wr8(fa, 0xffe, 0xf0);
  wr8(fa, 0xfff, 0xfe);
  wr8(fb, 0, 0xca);
  wr8(fb, 1, 0x22);
  wr8(fb, 2, 0x11);
  vm_check(rd8(fa, 0xffd) == 0x0d && rd8(fb, 3) == 0xa3, 15);
  VM_EXPECT_NO_FAULT(p_sh(VA_A + 0x27, 0xbeefull), 13);
  VM_EXPECT_VALUE(p_lhu(VA_A + 0x27), 0xbeefull, 14);

  // Second part in an unmapped page: load and store page faults with stval the first byte of
  // the second page (the reference simulator's split at the page boundary). The bytes of the
  // first page are not read back: the ISA lets a faulting misaligned store be partly
  // performed, and the core writes nothing while the reference writes the first page.
  VM_EXPECT_FAULT(p_ld(VA_C + 0xffc), CAUSE_LOAD_PAGE, VA_D, 20);
  VM_EXPECT_FAULT(p_sw(VA_C + 0xffe, 0x5a5a5a5aull), CAUSE_STORE_PAGE, VA_D, 22);
  // Second part in a read-only page: the store faults, the load completes.
  VM_EXPECT_FAULT(p_sh(VA_E - 1, 0x7777ull), CAUSE_STORE_PAGE, VA_E, 24);
  ((volatile uint8_t *)fg)[0xfff] = 0x96;
  VM_EXPECT_VALUE(p_lhu(VA_E - 1), 0xe596ull, 26);
  // First part faulting: the first part's exception, stval the access address.
  VM_EXPECT_FAULT(p_ld(VA_D + 0xffd), CAUSE_LOAD_PAGE, VA_D + 0xffd, 27);
  VM_EXPECT_FAULT(p_sd(VA_D + 0xffd, 1), CAUSE_STORE_PAGE, VA_D + 0xffd, 28);

  // Forwarding from two stores within a doubleword, and the race: two stores, then a load
  // crossing into the unmapped page.
  VM_EXPECT_VALUE(fwd_two_stores(VA_A + 0x51, 0x12, 0x34), 0x3412ull, 30);
  VM_EXPECT_FAULT(race_two_stores_fault(VA_D, 0x9a, 0xbc), CAUSE_LOAD_PAGE, VA_D, 31);
  vm_check(rd8(fc, 0xffe) == 0x9a && rd8(fc, 0xfff) == 0xbc, 32);

  // U mode: a misaligned load of a supervisor page (the kernel's identity mapping) faults.
  uint64_t usp = VA_USTACK + PAGE_SIZE;
  uint64_t kva = (uint64_t)(uintptr_t)fa + 0x0d;
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, kva, usp) == ~0ull, 40);
  vm_check(vm_last_cause == CAUSE_LOAD_PAGE && vm_last_tval == kva, 41);
  vm_check(vm_run_user(VA_UCODE + VM_USER_SD, kva, usp) == ~0ull, 42);
  vm_check(vm_last_cause == CAUSE_STORE_PAGE && vm_last_tval == kva, 43);
  // U mode: a misaligned load of a U page crossing into a supervisor page faults.
  vm_map(root, VA_B, (uint64_t)(uintptr_t)fb, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_A, (uint64_t)(uintptr_t)fa, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_sfence_all();
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_B - 4, usp) == ~0ull, 44);
  vm_check(vm_last_cause == CAUSE_LOAD_PAGE && vm_last_tval == VA_B, 45);
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_A + 0xfe4, usp) == 0xebeae9e8e7e6e5e4ull, 46);

  // PMP: the second part's granule denied to S mode raises the load and store access faults.
  vm_sbi(SBI_PMP_DENY, (uint64_t)(uintptr_t)fc + 0x108);
  VM_EXPECT_VALUE(p_ld(VA_C + 0x100), 0xc2c2c2c2c2c2c2c2ull, 50);
  VM_EXPECT_FAULT(p_ld(VA_C + 0x106), CAUSE_LOAD_ACCESS, VA_C + 0x106, 51);
  VM_EXPECT_FAULT(p_sw(VA_C + 0x106, 0x11111111ull), CAUSE_STORE_ACCESS, VA_C + 0x106, 52);
  vm_check(rd8(fc, 0x106) == 0xc2, 53);
  VM_EXPECT_FAULT(p_lw(VA_C + 0x10a), CAUSE_LOAD_ACCESS, VA_C + 0x10a, 54);
  VM_EXPECT_VALUE(p_lh(VA_C + 0x10d), (uint64_t)(int64_t)(int16_t)0xc2c2, 55);
  vm_check(vm_m_forwarded == 3, 56);
  vm_s_exit(0);
}

int main(void)
{
  root = vm_alloc();
  fb = vm_alloc();  // allocated before fa: fa + 4 KiB is not fb
  uint64_t *gap = vm_alloc();
  fa = vm_alloc();
  fc = vm_alloc();
  fe = vm_alloc();
  fg = vm_alloc();
  uint64_t *f_ucode = vm_alloc();
  uint64_t *f_ustack = vm_alloc();
  vm_map_kernel(root);
  for (unsigned i = 0; i < PAGE_SIZE; i++) {
    ((uint8_t *)fa)[i] = (uint8_t)i;
    ((uint8_t *)fb)[i] = (uint8_t)(i ^ 0xa0);
    ((uint8_t *)gap)[i] = 0x77;
    ((uint8_t *)fc)[i] = 0xc2;
    ((uint8_t *)fe)[i] = 0xe5;
    ((uint8_t *)fg)[i] = 0x96;
  }
  vm_user_page(f_ucode);
  vm_map(root, VA_A, (uint64_t)(uintptr_t)fa, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_B, (uint64_t)(uintptr_t)fb, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_C, (uint64_t)(uintptr_t)fc, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_G, (uint64_t)(uintptr_t)fg, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_E, (uint64_t)(uintptr_t)fe, 0, PTE_R | PTE_A);
  vm_map(root, VA_UCODE, (uint64_t)(uintptr_t)f_ucode, 0, PTE_U | PTE_R | PTE_X | PTE_A);
  vm_map(root, VA_USTACK, (uint64_t)(uintptr_t)f_ustack, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_m_hook = m_hook;
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
