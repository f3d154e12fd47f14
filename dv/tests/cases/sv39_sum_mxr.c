// Sv39 permission checks by privilege: mstatus.SUM, MXR and MPRV.
// M mode, MPRV = 1: loads and stores are translated and checked with the privilege in MPP
// (S: a U page needs SUM; U: an S page faults), the trap goes to M mode although medeleg
// delegates page faults (traps taken in M mode are never delegated); with MPRV = 0 nothing is
// translated. S mode: a load or store to a U page faults unless SUM = 1; a fetch from a U page
// faults with SUM = 1 as well; a load from an execute-only page faults unless MXR = 1; MXR
// never allows a store. U mode: an S page faults, a U page with R = 0 and X = 1 is readable
// only with MXR = 1.
#include "elm_vm.h"

#define VA_UDATA 0x100000000ull  // U, RW
#define VA_SDATA 0x100001000ull  // S, RW
#define VA_SXO 0x100002000ull    // S, execute only
#define VA_UXO 0x100003000ull    // U, execute only
#define VA_UCODE 0x100004000ull  // U, RX (snippets of vm_user_page)
#define VA_USTACK 0x100006000ull
#define ASID 5

VM_S_HOOK_FIXUP

static uint64_t *root;
static uint64_t *f_udata;
static uint64_t *f_sdata;
static uint64_t *f_xo;

// Load through MPRV with MPP = mpp (mstatus bits); the faulting instruction is 4 bytes.
static uint64_t m_mprv_ld(uint64_t addr, uint64_t mpp)
{
  uint64_t v = 0;
  CSRC(mstatus, MSTATUS_MPP);
  CSRS(mstatus, mpp);
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "csrs mstatus, %2\n"
      "ld %0, 0(%1)\n"
      "csrc mstatus, %2\n"
      ".option pop\n"
      : "+&r"(v)
      : "r"(addr), "r"(MSTATUS_MPRV)
      : "memory");
  return v;
}

static void m_mprv_sd(uint64_t addr, uint64_t val, uint64_t mpp)
{
  CSRC(mstatus, MSTATUS_MPP);
  CSRS(mstatus, mpp);
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "csrs mstatus, %2\n"
      "sd %1, 0(%0)\n"
      "csrc mstatus, %2\n"
      ".option pop\n"
      :
      : "r"(addr), "r"(val), "r"(MSTATUS_MPRV)
      : "memory");
}

static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  if (cause == CAUSE_LOAD_PAGE || cause == CAUSE_STORE_PAGE) {
    CSRW(mepc, vm_fixup(regs, cause, epc, tval));
    return 1;
  }
  return 0;
}

#define MPP_S (1ull << 11)
#define MPP_U 0ull

static void m_tests(void)
{
  vm_pmp_all();
  CSRW(medeleg, VM_MEDELEG_DEFAULT);
  CSRW(mscratch, (uint64_t)(uintptr_t)&vm_m_stack[512]);
  CSRW(mtvec, (uint64_t)(uintptr_t)vm_m_entry);
  vm_m_hook = m_hook;
  CSRW(satp, VM_SATP(ASID, root));
  __asm__ volatile("sfence.vma" ::: "memory");
  // MPRV = 0: M mode is not translated (VA_SDATA is no memory in M mode: not touched).
  elm_check(*(volatile uint64_t *)(uintptr_t)f_sdata == 0x5d, 2);
  // MPRV = 1, MPP = S.
  CSRC(mstatus, MSTATUS_SUM | MSTATUS_MXR);
  VM_EXPECT_VALUE(m_mprv_ld(VA_SDATA, MPP_S), 0x5d, 3);
  VM_EXPECT_NO_FAULT(m_mprv_sd(VA_SDATA + 8, 0x77, MPP_S), 4);
  elm_check(f_sdata[1] == 0x77, 5);
  VM_EXPECT_FAULT(m_mprv_ld(VA_UDATA, MPP_S), CAUSE_LOAD_PAGE, VA_UDATA, 6);
  elm_check(CSRR(mcause) == CAUSE_LOAD_PAGE && CSRR(mtval) == VA_UDATA, 7);
  VM_EXPECT_FAULT(m_mprv_sd(VA_UDATA, 1, MPP_S), CAUSE_STORE_PAGE, VA_UDATA, 8);
  CSRS(mstatus, MSTATUS_SUM);
  VM_EXPECT_VALUE(m_mprv_ld(VA_UDATA, MPP_S), 0x0d, 9);
  VM_EXPECT_FAULT(m_mprv_ld(VA_SXO, MPP_S), CAUSE_LOAD_PAGE, VA_SXO, 10);
  CSRS(mstatus, MSTATUS_MXR);
  VM_EXPECT_VALUE(m_mprv_ld(VA_SXO, MPP_S), 0x10, 11);
  // MPRV = 1, MPP = U: SUM does not matter, an S page faults.
  VM_EXPECT_VALUE(m_mprv_ld(VA_UDATA, MPP_U), 0x0d, 12);
  VM_EXPECT_FAULT(m_mprv_ld(VA_SDATA, MPP_U), CAUSE_LOAD_PAGE, VA_SDATA, 13);
  VM_EXPECT_FAULT(m_mprv_sd(VA_SDATA, 1, MPP_U), CAUSE_STORE_PAGE, VA_SDATA, 14);
  CSRC(mstatus, MSTATUS_SUM | MSTATUS_MXR | MSTATUS_MPRV);
  elm_check(f_sdata[0] == 0x5d && f_udata[0] == 0x0d, 15);
  elm_check(vm_traps == 5, 16);
  vm_m_hook = 0;
  vm_traps = 0;
}

static void s_main(void)
{
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  // SUM = 0: U pages fault on load and store.
  CSRC(sstatus, MSTATUS_SUM | MSTATUS_MXR);
  VM_EXPECT_FAULT(vm_ld(VA_UDATA), CAUSE_LOAD_PAGE, VA_UDATA, 20);
  VM_EXPECT_FAULT(vm_sd(VA_UDATA + 8, 1), CAUSE_STORE_PAGE, VA_UDATA + 8, 21);
  VM_EXPECT_FAULT(vm_amoadd(VA_UDATA + 8, 1), CAUSE_STORE_PAGE, VA_UDATA + 8, 22);
  VM_EXPECT_VALUE(vm_ld(VA_SDATA), 0x5d, 23);
  // SUM = 1: loads, stores and AMOs complete; a fetch from a U page still faults.
  CSRS(sstatus, MSTATUS_SUM);
  VM_EXPECT_VALUE(vm_ld(VA_UDATA), 0x0d, 24);
  VM_EXPECT_NO_FAULT(vm_sd(VA_UDATA + 8, 40), 25);
  VM_EXPECT_VALUE(vm_amoadd(VA_UDATA + 8, 2), 40, 26);
  vm_check(f_udata[1] == 42, 27);
  VM_EXPECT_FAULT(vm_exec(VA_UCODE + VM_USER_LI42), CAUSE_FETCH_PAGE, VA_UCODE + VM_USER_LI42,
                  28);
  vm_check(vm_last_epc == VA_UCODE + VM_USER_LI42, 29);
  // MXR: execute-only pages are readable (S page; U page with SUM), never writable.
  VM_EXPECT_FAULT(vm_ld(VA_SXO), CAUSE_LOAD_PAGE, VA_SXO, 30);
  VM_EXPECT_FAULT(vm_ld(VA_UXO), CAUSE_LOAD_PAGE, VA_UXO, 31);
  CSRS(sstatus, MSTATUS_MXR);
  VM_EXPECT_VALUE(vm_ld(VA_SXO), 0x10, 32);
  VM_EXPECT_VALUE(vm_ld(VA_UXO), 0x10, 33);
  VM_EXPECT_FAULT(vm_sd(VA_SXO, 1), CAUSE_STORE_PAGE, VA_SXO, 34);
  CSRC(sstatus, MSTATUS_SUM);
  VM_EXPECT_FAULT(vm_ld(VA_UXO), CAUSE_LOAD_PAGE, VA_UXO, 35);
  // U mode: a U page is accessible (the store writes a1 = its address), an S page faults,
  // an execute-only U page is readable only with MXR.
  CSRC(sstatus, MSTATUS_MXR);
  uint64_t usp = VA_USTACK + PAGE_SIZE;
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_UDATA, usp) == 0x0d, 36);
  vm_check(vm_run_user(VA_UCODE + VM_USER_SD, VA_UDATA + 16, usp) == VA_UDATA + 16, 37);
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_SDATA, usp) == ~0ull, 38);
  vm_check(vm_last_cause == CAUSE_LOAD_PAGE && vm_last_tval == VA_SDATA, 39);
  vm_check(vm_last_epc == VA_UCODE + VM_USER_LD, 40);
  vm_check(vm_run_user(VA_UCODE + VM_USER_SD, VA_SDATA, usp) == ~0ull, 41);
  vm_check(vm_last_cause == CAUSE_STORE_PAGE && vm_last_tval == VA_SDATA, 42);
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_UXO, usp) == ~0ull, 43);
  vm_check(vm_last_cause == CAUSE_LOAD_PAGE && vm_last_tval == VA_UXO, 44);
  CSRS(sstatus, MSTATUS_MXR);
  vm_check(vm_run_user(VA_UCODE + VM_USER_LD, VA_UXO, usp) == 0x10, 45);
  // U mode cannot fetch from an S page: the fetch faults at the target.
  vm_check(vm_run_user(VA_SXO, 0, usp) == ~0ull, 46);
  vm_check(vm_last_cause == CAUSE_FETCH_PAGE && vm_last_tval == VA_SXO, 47);
  CSRC(sstatus, MSTATUS_MXR);
  vm_check(f_sdata[0] == 0x5d && f_udata[2] == VA_UDATA + 16, 48);
  vm_check(vm_traps == 12, 49);
  vm_s_exit(0);
}

int main(void)
{
  root = vm_alloc();
  f_udata = vm_alloc();
  f_sdata = vm_alloc();
  f_xo = vm_alloc();
  uint64_t *f_ucode = vm_alloc();
  uint64_t *f_ustack = vm_alloc();
  vm_map_kernel(root);
  f_udata[0] = 0x0d;
  f_sdata[0] = 0x5d;
  f_xo[0] = 0x10;
  f_udata[2] = 0;
  vm_user_page(f_ucode);
  vm_map(root, VA_UDATA, (uint64_t)(uintptr_t)f_udata, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_SDATA, (uint64_t)(uintptr_t)f_sdata, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_SXO, (uint64_t)(uintptr_t)f_xo, 0, PTE_X | PTE_A);
  vm_map(root, VA_UXO, (uint64_t)(uintptr_t)f_xo, 0, PTE_U | PTE_X | PTE_A);
  vm_map(root, VA_UCODE, (uint64_t)(uintptr_t)f_ucode, 0, PTE_U | PTE_R | PTE_X | PTE_A);
  vm_map(root, VA_USTACK, (uint64_t)(uintptr_t)f_ustack, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  m_tests();
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
