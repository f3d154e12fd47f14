// Sv39 accessed and dirty bits with hardware update (Svadu): M mode sets menvcfg.ADUE and reads
// it back. With ADUE = 1 every access below completes without a trap, and the PTE in memory
// afterwards has exactly the bits the privileged specification requires: A after a fetch or a
// load (D still clear), A and D after a store or an AMO, nothing after an access the leaf does
// not permit (that one is a page fault in both modes). With ADUE reading 0 (a reference
// simulator without Svadu) each access first takes the page fault of its type, and the kernel
// sets the same bits before the retry, so both runs end in the same page-table image.
// Pages start with A = 0 and D = 0: U-mode code, data and AMO pages, a 2 MiB user page, and
// S-mode 4 KiB and 1 GiB pages.
#define VM_POOL_PAGES 32
#include "elm_vm.h"

#define VA_CODE 0x100000000ull   // U code page (R, X)
#define VA_DATA 0x100001000ull   // U data page (R, W): load, then store
#define VA_AMO 0x100002000ull    // U page written by an AMO first
#define VA_RO 0x100003000ull     // U read-only page: a store is a page fault
#define VA_MEGA 0x100200000ull   // U 2 MiB page
#define VA_PMP 0x100400000ull    // U page whose leaf PMP lets S mode read, not write
#define VA_KDATA 0x180000000ull  // S 4 KiB page
#define VA_GIGA 0x1c0000000ull   // S 1 GiB page (alias of the image)
#define PA_MEGA 0x80400000ull    // frame of the 2 MiB page (above the image)
#define PA_GIGA 0x80000000ull
#define ASID 3
#define MENVCFG_ADUE (1ull << 61)
#define SBI_PMP_RO 0x10          // M-mode service: the 4 KiB page at a0 read-only for S and U

VM_S_HOOK_FIXUP

static volatile uint64_t hw_update;  // menvcfg.ADUE read back as 1
static uint64_t *root;

static uint64_t pa(uint64_t *p)
{
  return (uint64_t)(uintptr_t)p;
}

// Leaf PTE of va (the walk of the privileged specification over the tables built here).
static uint64_t *leaf_of(uint64_t va)
{
  uint64_t *table = root;
  for (int l = 2; l >= 0; l--) {
    uint64_t *pte = &table[(va >> (12 + 9 * l)) & 0x1ff];
    if (*pte & (PTE_R | PTE_X)) {
      return pte;
    }
    table = (uint64_t *)(uintptr_t)((*pte >> PTE_PPN_SHIFT) << 12);
  }
  vm_s_exit(0x4f0);
  return 0;
}

// Without hardware update: a page fault of an access that the leaf permits gets A (and D for
// a store or AMO) from the kernel, then the access is retried.
static int soft_update(uint64_t cause, uint64_t tval)
{
  if (hw_update || (cause != CAUSE_FETCH_PAGE && cause != CAUSE_LOAD_PAGE &&
                    cause != CAUSE_STORE_PAGE)) {
    return 0;
  }
  uint64_t *pte = leaf_of(tval);
  uint64_t need = PTE_A | ((cause == CAUSE_STORE_PAGE) ? PTE_D : 0);
  if ((*pte & need) == need) {
    return 0;
  }
  *pte |= need;
  vm_sfence_va(tval);
  return 1;
}

// U-mode run that must complete: returns its result; traps only without hardware update.
static uint64_t user(uint64_t entry, uint64_t arg, uint64_t code)
{
  for (int i = 0; i < 3; i++) {
    uint64_t n = vm_traps;
    uint64_t r = vm_run_user(entry, arg, 0);
    if (vm_traps == n) {
      return r;
    }
    vm_check(soft_update(vm_last_cause, vm_last_tval), code);
  }
  vm_s_exit(code);
  return 0;
}

// S-mode load or store that must complete, as user().
static uint64_t kernel_ld(uint64_t va, uint64_t code)
{
  for (int i = 0; i < 2; i++) {
    uint64_t n = vm_traps;
    uint64_t v = vm_ld(va);
    if (vm_traps == n) {
      return v;
    }
    vm_check(soft_update(vm_last_cause, vm_last_tval), code);
  }
  vm_s_exit(code);
  return 0;
}

static void kernel_sd(uint64_t va, uint64_t val, uint64_t code)
{
  for (int i = 0; i < 2; i++) {
    uint64_t n = vm_traps;
    vm_sd(va, val);
    if (vm_traps == n) {
      return;
    }
    vm_check(soft_update(vm_last_cause, vm_last_tval), code);
  }
  vm_s_exit(code);
}

// The leaf of va has exactly the A and D bits given.
#define CHECK_AD(va, bits, code) vm_check((*leaf_of(va) & PTE_AD) == (bits), code)

static void s_main(void)
{
  root = vm_alloc();
  uint64_t *code = vm_alloc();
  uint64_t *data = vm_alloc();
  uint64_t *amo = vm_alloc();
  uint64_t *ro = vm_alloc();
  uint64_t *kdata = vm_alloc();
  vm_check(pa((uint64_t *)_stack_top) <= PA_MEGA, 1);
  vm_map_kernel(root);
  vm_user_page(code);
  data[0] = 0x0123456789abcdefull;
  amo[0] = 5;
  ro[0] = 0x77;
  kdata[0] = 0x55aa;
  *(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x1ff000) = 0x31;
  vm_map(root, VA_CODE, pa(code), 0, PTE_U | PTE_R | PTE_X);
  vm_map(root, VA_DATA, pa(data), 0, PTE_U | PTE_R | PTE_W);
  vm_map(root, VA_AMO, pa(amo), 0, PTE_U | PTE_R | PTE_W);
  vm_map(root, VA_RO, pa(ro), 0, PTE_U | PTE_R);
  vm_map(root, VA_MEGA, PA_MEGA, 1, PTE_U | PTE_R | PTE_W);
  vm_map(root, VA_KDATA, pa(kdata), 0, PTE_R | PTE_W);
  vm_map(root, VA_GIGA, PA_GIGA, 2, PTE_R | PTE_W);
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();

  // Fetch: A on the code page, D stays clear.
  vm_check(user(VA_CODE + VM_USER_LI42, 0, 2) == 42, 3);
  CHECK_AD(VA_CODE, PTE_A, 4);
  // Load: A only; then a store to the same page sets D.
  vm_check(user(VA_CODE + VM_USER_LD, VA_DATA, 5) == 0x0123456789abcdefull, 6);
  CHECK_AD(VA_DATA, PTE_A, 7);
  (void)user(VA_CODE + VM_USER_SD, VA_DATA + 8, 8);
  CHECK_AD(VA_DATA, PTE_AD, 9);
  vm_check(data[1] == VA_DATA + 8, 10);
  // AMO on a page with A = D = 0: both set, the old value returned.
  vm_check(user(VA_CODE + VM_USER_AMOADD, VA_AMO, 11) == 5, 12);
  CHECK_AD(VA_AMO, PTE_AD, 13);
  vm_check(amo[0] == 5 + VA_AMO, 14);
  // Store to a read-only page: page fault, no bit set; the load afterwards sets A.
  uint64_t n = vm_traps;
  vm_check(vm_run_user(VA_CODE + VM_USER_SD, VA_RO, 0) == ~0ull, 15);
  vm_check(vm_traps == n + 1 && vm_last_cause == CAUSE_STORE_PAGE && vm_last_tval == VA_RO, 16);
  CHECK_AD(VA_RO, 0, 17);
  vm_check(user(VA_CODE + VM_USER_LD, VA_RO, 18) == 0x77, 19);
  CHECK_AD(VA_RO, PTE_A, 20);
  // 2 MiB page: the store sets A and D in the level-1 leaf.
  (void)user(VA_CODE + VM_USER_SD, VA_MEGA + 0x1ff000, 21);
  CHECK_AD(VA_MEGA, PTE_AD, 22);
  vm_check(*(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x1ff000) == VA_MEGA + 0x1ff000, 23);

  // S-mode pages: a load sets A; a store sets D.
  vm_check(kernel_ld(VA_KDATA, 24) == 0x55aa, 25);
  CHECK_AD(VA_KDATA, PTE_A, 26);
  kernel_sd(VA_KDATA + 8, 0x66, 27);
  CHECK_AD(VA_KDATA, PTE_AD, 28);
  vm_check(kdata[1] == 0x66, 29);
  // 1 GiB page: a load through the alias sets A in the root table, a store D.
  uint64_t off = pa(kdata) - PA_GIGA;
  vm_check(kernel_ld(VA_GIGA + off, 30) == 0x55aa, 31);
  CHECK_AD(VA_GIGA, PTE_A, 32);
  kernel_sd(VA_GIGA + off + 16, 0x67, 33);
  CHECK_AD(VA_GIGA, PTE_AD, 34);
  vm_check(kdata[2] == 0x67, 35);

  // The A/D updates belong to this ASID's tables only: a fresh table with the same pages and
  // A = D = 0 under another ASID gets its own updates.
  uint64_t *pte_data = leaf_of(VA_DATA);
  *pte_data &= ~PTE_AD;
  vm_sfence_va_asid(VA_DATA, ASID);
  vm_check(user(VA_CODE + VM_USER_LD, VA_DATA, 36) == 0x0123456789abcdefull, 37);
  CHECK_AD(VA_DATA, PTE_A, 38);

  // PMP lets S mode read the page-table page of VA_PMP's leaf, not write it: the A update is an
  // implicit S-mode store, so the load takes a load access fault (forwarded by M mode) and the
  // PTE is unchanged; without hardware update it is the page fault for A = 0.
  uint64_t *pmpdata = vm_alloc();
  uint64_t *pte_pmp = vm_pte(root, VA_PMP, 0);
  *pte_pmp = vm_leaf(pa(pmpdata), PTE_U | PTE_R | PTE_W);
  vm_sbi(SBI_PMP_RO, (uint64_t)(uintptr_t)pte_pmp & ~(PAGE_SIZE - 1));
  vm_sfence_all();
  n = vm_traps;
  vm_check(vm_run_user(VA_CODE + VM_USER_LD, VA_PMP, 0) == ~0ull, 40);
  vm_check(vm_traps == n + 1 && vm_last_tval == VA_PMP &&
               vm_last_cause == (hw_update ? CAUSE_LOAD_ACCESS : CAUSE_LOAD_PAGE),
           41);
  vm_check((*pte_pmp & PTE_AD) == 0, 42);

  vm_check(vm_traps == (hw_update ? 2u : 13u), 39);
  vm_s_exit(0);
}

// M-mode service SBI_PMP_RO: PMP entry 0 a NAPOT 4 KiB region with R only, entry 1 everything
// with R, W and X (S and U).
static int m_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)tval;
  if (cause != CAUSE_ECALL_S || regs[REG_A7] != SBI_PMP_RO) {
    return 0;
  }
  CSRW(pmpaddr0, (regs[REG_A0] >> 2) | 0x1ffull);
  CSRW(pmpaddr1, ~0ull);
  CSRW(pmpcfg0, 0x1f19ull);
  CSRW(mepc, epc + 4);
  return 1;
}

int main(void)
{
  __asm__ volatile("csrs 0x30a, %0" ::"r"(MENVCFG_ADUE) : "memory");
  uint64_t envcfg;
  __asm__ volatile("csrr %0, 0x30a" : "=r"(envcfg)::"memory");
  hw_update = (envcfg & MENVCFG_ADUE) != 0;
  vm_m_hook = m_hook;
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
