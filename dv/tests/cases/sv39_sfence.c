// SFENCE.VMA after a PTE change, in each of its four forms (rs1 = x0 or an address, rs2 = x0
// or an ASID). Every step first uses the old translation (so that a TLB may hold it), then
// changes the PTE in memory, fences, and checks that the access sees the new PTE: a new frame,
// or a page fault when the PTE was made invalid (a stale translation would hit). Covered: an
// address inside the page other than its base, a 2 MiB page fenced through an address in a
// different 4 KiB part of it, a global page (fenced with rs2 = x0), a pointer PTE (fenced
// with rs1 = x0), an ASID changed in another address space while it is not running, and an
// ASID reused for another page table.
#include "elm_vm.h"

#define VA_X 0x100000000ull     // non-global 4 KiB page (own tables in each address space)
#define VA_M 0x100200000ull     // non-global 2 MiB page
#define VA_G 0x140000000ull     // global 4 KiB page (tables shared by both address spaces)
#define PA_MEGA 0x80400000ull   // frames of the 2 MiB page (above the image)
#define PA_MEGA2 0x80600000ull
#define ASID1 1
#define ASID2 2
#define FLAGS (PTE_R | PTE_W | PTE_AD)

VM_S_HOOK_FIXUP

static uint64_t pa(uint64_t *p)
{
  return (uint64_t)(uintptr_t)p;
}

static void s_main(void)
{
  uint64_t *root1 = vm_alloc();
  uint64_t *root2 = vm_alloc();
  uint64_t *root3 = vm_alloc();
  uint64_t *f[5];
  for (int i = 0; i < 5; i++) {
    f[i] = vm_alloc();
    f[i][0] = 0xf0 + (uint64_t)i;
  }
  vm_check(pa((uint64_t *)_stack_top) <= PA_MEGA, 1);
  *(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x12340) = 0xa1;
  *(volatile uint64_t *)(uintptr_t)(PA_MEGA2 + 0x12340) = 0xa2;
  vm_map_kernel(root1);
  vm_map_kernel(root2);
  vm_map_kernel(root3);
  uint64_t *pte_x = vm_pte(root1, VA_X, 0);
  uint64_t *pte_x2 = vm_pte(root2, VA_X, 0);
  uint64_t *pte_m = vm_pte(root1, VA_M, 1);
  uint64_t *pte_g = vm_pte(root1, VA_G, 0);
  root2[VA_G >> 30] = root1[VA_G >> 30];  // shared tables of the global page
  vm_map(root3, VA_X, pa(f[3]), 0, FLAGS);
  *pte_x = vm_leaf(pa(f[0]), FLAGS);
  *pte_x2 = vm_leaf(pa(f[2]), FLAGS);
  *pte_m = vm_leaf(PA_MEGA, FLAGS);
  *pte_g = vm_leaf(pa(f[4]), FLAGS | PTE_G);

  CSRW(satp, VM_SATP(ASID1, root1));
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf0, 2);
  // rs1 = address, rs2 = x0.
  *pte_x = vm_leaf(pa(f[1]), FLAGS);
  vm_sfence_va(VA_X);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 3);
  // rs1 = x0, rs2 = ASID.
  *pte_x = vm_leaf(pa(f[2]), FLAGS);
  vm_sfence_asid(ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf2, 4);
  // rs1 = address, rs2 = ASID.
  *pte_x = vm_leaf(pa(f[3]), FLAGS);
  vm_sfence_va_asid(VA_X, ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf3, 5);
  // rs1 = rs2 = x0.
  *pte_x = vm_leaf(pa(f[0]), FLAGS);
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf0, 6);
  // An address inside the page (not its base) selects the page.
  *pte_x = vm_leaf(pa(f[1]), FLAGS);
  vm_sfence_va(VA_X + 0x7f8);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 7);

  // Invalid PTEs: each form must remove the cached translation.
  *pte_x &= ~PTE_V;
  vm_sfence_va_asid(VA_X, ASID1);
  VM_EXPECT_FAULT(vm_ld(VA_X), CAUSE_LOAD_PAGE, VA_X, 8);
  *pte_x |= PTE_V;
  vm_sfence_va(VA_X);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 9);
  *pte_x &= ~PTE_V;
  vm_sfence_asid(ASID1);
  VM_EXPECT_FAULT(vm_sd(VA_X + 8, 1), CAUSE_STORE_PAGE, VA_X + 8, 10);
  *pte_x |= PTE_V;
  vm_sfence_asid(ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 11);
  // Permission change: W removed, the store faults.
  VM_EXPECT_NO_FAULT(vm_sd(VA_X + 8, 0x99), 12);
  *pte_x &= ~PTE_W;
  vm_sfence_va(VA_X + 8);
  VM_EXPECT_FAULT(vm_sd(VA_X + 8, 1), CAUSE_STORE_PAGE, VA_X + 8, 13);
  vm_check(f[1][1] == 0x99, 14);
  *pte_x |= PTE_W;
  vm_sfence_va(VA_X);

  // 2 MiB page, fenced through an address in another 4 KiB part of it.
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x12340), 0xa1, 15);
  *pte_m = vm_leaf(PA_MEGA2, FLAGS);
  vm_sfence_va(VA_M + 0x150000);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x12340), 0xa2, 16);
  *pte_m = vm_leaf(PA_MEGA, FLAGS);
  vm_sfence_va_asid(VA_M + 0x1ff000, ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x12340), 0xa1, 17);

  // Global page: rs2 = x0 forms.
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 18);
  *pte_g = vm_leaf(pa(f[3]), FLAGS | PTE_G);
  vm_sfence_va(VA_G);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf3, 19);
  *pte_g &= ~PTE_V;
  vm_sfence_all();
  VM_EXPECT_FAULT(vm_ld(VA_G), CAUSE_LOAD_PAGE, VA_G, 20);
  *pte_g = vm_leaf(pa(f[4]), FLAGS | PTE_G);
  vm_sfence_va(VA_G);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 21);

  // Pointer PTE changed: a new level-0 table maps VA_X to f[2]; fenced with rs1 = x0.
  uint64_t *l0 = vm_alloc();
  l0[(VA_X >> 12) & 0x1ff] = vm_leaf(pa(f[2]), FLAGS);
  uint64_t *l1 = (uint64_t *)(uintptr_t)((root1[VA_X >> 30] >> PTE_PPN_SHIFT) << 12);
  uint64_t old_ptr = l1[(VA_X >> 21) & 0x1ff];
  l1[(VA_X >> 21) & 0x1ff] = vm_leaf(pa(l0), 0);
  vm_sfence_asid(ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf2, 22);
  l1[(VA_X >> 21) & 0x1ff] = old_ptr;
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 23);

  // Second address space: a new ASID needs no fence; the global page is shared.
  CSRW(satp, VM_SATP(ASID2, root2));
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf2, 24);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 25);
  CSRW(satp, VM_SATP(ASID1, root1));
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf1, 26);
  // Change ASID 2's PTE while ASID 1 runs, fence ASID 2, switch.
  *pte_x2 = vm_leaf(pa(f[0]), FLAGS);
  vm_sfence_asid(ASID2);
  CSRW(satp, VM_SATP(ASID2, root2));
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf0, 27);
  *pte_x2 = vm_leaf(pa(f[3]), FLAGS);
  CSRW(satp, VM_SATP(ASID1, root1));
  vm_sfence_va_asid(VA_X, ASID2);
  CSRW(satp, VM_SATP(ASID2, root2));
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf3, 28);
  // ASID 1 reused for root3 (VA_X -> f[3]): fenced with rs2 = ASID 1.
  CSRW(satp, VM_SATP(ASID1, root3));
  vm_sfence_asid(ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_X), 0xf3, 29);
  VM_EXPECT_FAULT(vm_ld(VA_M + 0x12340), CAUSE_LOAD_PAGE, VA_M + 0x12340, 30);

  // SFENCE.VMA in U mode is an illegal instruction (a code page with SFENCE.VMA; ECALL).
  uint64_t *ucode = vm_alloc();
  uint32_t *w = (uint32_t *)ucode;
  w[0] = 0x12000073u;  // sfence.vma zero, zero
  w[1] = 0x00000073u;  // ecall
  __asm__ volatile("fence.i" ::: "memory");
  vm_map(root3, VA_X + 0x1000, pa(ucode), 0, PTE_U | PTE_R | PTE_X | PTE_A);
  vm_sfence_va(VA_X + 0x1000);
  vm_check(vm_run_user(VA_X + 0x1000, 0, 0) == ~0ull, 31);
  vm_check(vm_last_cause == CAUSE_ILLEGAL && vm_last_epc == VA_X + 0x1000, 32);

  vm_check(vm_traps == 6, 33);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
