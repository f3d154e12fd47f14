// Sv39 accessed and dirty bits without hardware update (the Svade behaviour: Spike's with an
// ISA string without Svadu, as the test runner gives it, and the MMU's with menvcfg.ADUE = 0,
// its value while menvcfg is not built): an access through a leaf with A = 0, or a store or
// AMO through a leaf with D = 0, raises the page fault of the access type with stval = the
// virtual address, and the PTE in memory is left unchanged. After the S-mode handler sets the
// bit and SFENCE.VMA, the retried access completes. Covers 4 KiB pages and a 2 MiB page,
// loads, stores, AMOs and instruction fetch.
#include "elm_vm.h"

#define VA_DATA 0x100000000ull   // 4 KiB data page
#define VA_CODE 0x100001000ull   // 4 KiB code page
#define VA_MEGA 0x100200000ull   // 2 MiB page
#define PA_MEGA 0x80400000ull    // its frame (above the image)
#define ASID 1

VM_S_HOOK_FIXUP

static void s_main(void)
{
  uint64_t *root = vm_alloc();
  uint64_t *data = vm_alloc();
  uint64_t *code = vm_alloc();
  vm_check((uint64_t)(uintptr_t)_stack_top <= PA_MEGA, 1);
  vm_map_kernel(root);
  data[0] = 0x1122334455667788ull;
  data[1] = 7;
  vm_code_page(code, 42);
  uint64_t *pte_data = vm_pte(root, VA_DATA, 0);
  uint64_t *pte_code = vm_pte(root, VA_CODE, 0);
  uint64_t *pte_mega = vm_pte(root, VA_MEGA, 1);
  *pte_data = vm_leaf((uint64_t)(uintptr_t)data, PTE_R | PTE_W);
  *pte_code = vm_leaf((uint64_t)(uintptr_t)code, PTE_R | PTE_X);
  *pte_mega = vm_leaf(PA_MEGA, PTE_R | PTE_W | PTE_A);
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();

  // Load with A = 0: page fault, PTE unchanged; A set: the load completes.
  uint64_t before = *pte_data;
  VM_EXPECT_FAULT(vm_ld(VA_DATA), CAUSE_LOAD_PAGE, VA_DATA, 2);
  vm_check(vm_last_epc == (uint64_t)(uintptr_t)vm_ld, 3);
  vm_check(*pte_data == before, 4);
  // A store with A = 0 and D = 0 faults as a store.
  VM_EXPECT_FAULT(vm_sd(VA_DATA + 8, 1), CAUSE_STORE_PAGE, VA_DATA + 8, 5);
  vm_check(*pte_data == before, 6);
  *pte_data |= PTE_A;
  vm_sfence_va(VA_DATA);
  VM_EXPECT_VALUE(vm_ld(VA_DATA), 0x1122334455667788ull, 7);
  VM_EXPECT_VALUE(vm_lw(VA_DATA + 4), 0x11223344ull, 8);

  // Store and AMO with A = 1, D = 0: store/AMO page fault, memory and PTE unchanged.
  before = *pte_data;
  VM_EXPECT_FAULT(vm_sd(VA_DATA + 8, 0x55), CAUSE_STORE_PAGE, VA_DATA + 8, 9);
  VM_EXPECT_FAULT(vm_amoadd(VA_DATA + 8, 3), CAUSE_STORE_PAGE, VA_DATA + 8, 10);
  vm_check(*pte_data == before && data[1] == 7, 11);
  // Loads still complete while D = 0.
  VM_EXPECT_VALUE(vm_ld(VA_DATA + 8), 7, 12);
  *pte_data |= PTE_D;
  vm_sfence_va_asid(VA_DATA, ASID);
  VM_EXPECT_NO_FAULT(vm_sd(VA_DATA + 8, 0x55), 13);
  VM_EXPECT_VALUE(vm_amoadd(VA_DATA + 8, 3), 0x55, 14);
  vm_check(data[1] == 0x58, 15);

  // Instruction fetch with A = 0: instruction page fault at the target; then A set.
  before = *pte_code;
  VM_EXPECT_FAULT(vm_exec(VA_CODE), CAUSE_FETCH_PAGE, VA_CODE, 16);
  vm_check(vm_last_epc == VA_CODE && *pte_code == before, 17);
  *pte_code |= PTE_A;
  vm_sfence_va(VA_CODE);
  VM_EXPECT_VALUE(vm_exec(VA_CODE), 42, 18);

  // 2 MiB page with A = 1, D = 0: loads complete, a store faults; clearing A makes loads
  // fault as well.
  VM_EXPECT_FAULT(vm_sd(VA_MEGA + 0x1ff000, 9), CAUSE_STORE_PAGE, VA_MEGA + 0x1ff000, 19);
  *pte_mega |= PTE_D;
  vm_sfence_va(VA_MEGA + 0x1ff000);
  VM_EXPECT_NO_FAULT(vm_sd(VA_MEGA + 0x1ff000, 9), 20);
  VM_EXPECT_VALUE(vm_ld(VA_MEGA + 0x1ff000), 9, 21);
  vm_check(*(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x1ff000) == 9, 22);
  *pte_mega &= ~PTE_A;
  vm_sfence_all();
  VM_EXPECT_FAULT(vm_ld(VA_MEGA + 0x10), CAUSE_LOAD_PAGE, VA_MEGA + 0x10, 23);
  vm_check(!(*pte_mega & PTE_A), 24);

  vm_check(vm_traps == 7, 25);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
