// SFENCE.VMA in each operand form between switches of two address spaces (ASID 1 and 2), on
// pages of every size: non-global 4 KiB, 2 MiB and 1 GiB pages that map other frames in each
// address space, and global 4 KiB and 1 GiB pages that map the same frame in both. Every step
// first uses the translations of both address spaces (so that the TLBs may hold them), then
// changes PTEs, executes the fence the privileged specification requires for that change
// (rs1 = the address or x0; rs2 = the ASID, or x0 for a global page), possibly from the other
// address space, and checks that the access sees the new PTE: another frame, or a page fault
// for a PTE made invalid. A satp switch between distinct ASIDs needs no fence.
#define VM_POOL_PAGES 40
#include "elm_vm.h"

#define VA_K 0x100000000ull     // 4 KiB, non-global
#define VA_M 0x100200000ull     // 2 MiB, non-global
#define VA_G 0x100400000ull     // 4 KiB, global
#define VA_GIGA 0x180000000ull  // 1 GiB, non-global
#define VA_GG 0x1c0000000ull    // 1 GiB, global
#define PA_LO 0x80000000ull     // the two 1 GiB frames of main memory
#define PA_HI 0xc0000000ull
#define PA_M1 0x80400000ull     // 2 MiB frames (above the image)
#define PA_M2 0x80600000ull
#define PA_M3 0x80800000ull
#define ASID1 1
#define ASID2 2
#define FLAGS (PTE_R | PTE_W | PTE_AD)

VM_S_HOOK_FIXUP

static volatile uint64_t marker;  // read through the 1 GiB pages at its offset

static uint64_t pa(uint64_t *p)
{
  return (uint64_t)(uintptr_t)p;
}

static uint64_t *root1;
static uint64_t *root2;

static void as1(void)
{
  CSRW(satp, VM_SATP(ASID1, root1));
}

static void as2(void)
{
  CSRW(satp, VM_SATP(ASID2, root2));
}

// Touch every page of the running address space.
static void touch(void)
{
  uint64_t off = pa((uint64_t *)&marker) - PA_LO;
  (void)vm_ld(VA_K);
  (void)vm_ld(VA_M + 0x1000);
  (void)vm_ld(VA_G);
  (void)vm_ld(VA_GIGA + off);
  (void)vm_ld(VA_GG + off);
}

static void s_main(void)
{
  uint64_t *f[6];
  root1 = vm_alloc();
  root2 = vm_alloc();
  for (int i = 0; i < 6; i++) {
    f[i] = vm_alloc();
    f[i][0] = 0xf0 + (uint64_t)i;
  }
  vm_check(pa((uint64_t *)_stack_top) <= PA_M1, 1);
  uint64_t off = pa((uint64_t *)&marker) - PA_LO;
  marker = 0x10;
  // Translation is off: the other 1 GiB frame and the 2 MiB frames are written directly.
  *(volatile uint64_t *)(uintptr_t)(PA_HI + off) = 0x20;
  *(volatile uint64_t *)(uintptr_t)(PA_M1 + 0x1000) = 0xa1;
  *(volatile uint64_t *)(uintptr_t)(PA_M2 + 0x1000) = 0xa2;
  *(volatile uint64_t *)(uintptr_t)(PA_M3 + 0x1000) = 0xa3;
  vm_map_kernel(root1);
  vm_map_kernel(root2);
  uint64_t *k1 = vm_pte(root1, VA_K, 0);
  uint64_t *k2 = vm_pte(root2, VA_K, 0);
  uint64_t *m1 = vm_pte(root1, VA_M, 1);
  uint64_t *m2 = vm_pte(root2, VA_M, 1);
  uint64_t *g1 = vm_pte(root1, VA_G, 0);
  uint64_t *g2 = vm_pte(root2, VA_G, 0);
  uint64_t *gi1 = vm_pte(root1, VA_GIGA, 2);
  uint64_t *gi2 = vm_pte(root2, VA_GIGA, 2);
  uint64_t *gg1 = vm_pte(root1, VA_GG, 2);
  uint64_t *gg2 = vm_pte(root2, VA_GG, 2);
  *k1 = vm_leaf(pa(f[0]), FLAGS);
  *k2 = vm_leaf(pa(f[1]), FLAGS);
  *m1 = vm_leaf(PA_M1, FLAGS);
  *m2 = vm_leaf(PA_M2, FLAGS);
  *g1 = vm_leaf(pa(f[2]), FLAGS | PTE_G);
  *g2 = *g1;
  *gi1 = vm_leaf(PA_LO, FLAGS);
  *gi2 = vm_leaf(PA_HI, FLAGS);
  *gg1 = vm_leaf(PA_HI, FLAGS | PTE_G);
  *gg2 = *gg1;

  // Both address spaces, switched without a fence: each sees its own pages.
  as1();
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf0, 2);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x1000), 0xa1, 3);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf2, 4);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x10, 5);
  VM_EXPECT_VALUE(vm_ld(VA_GG + off), 0x20, 6);
  as2();
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf1, 7);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x1000), 0xa2, 8);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf2, 9);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x20, 10);
  VM_EXPECT_VALUE(vm_ld(VA_GG + off), 0x20, 11);
  as1();
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf0, 12);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x10, 13);

  // 4 KiB page of ASID 1 changed while ASID 2 runs: rs1 = address, rs2 = ASID 1.
  touch();
  as2();
  touch();
  *k1 = vm_leaf(pa(f[3]), FLAGS);
  vm_sfence_va_asid(VA_K, ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf1, 14);
  as1();
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf3, 15);

  // 2 MiB page of ASID 2 changed while ASID 1 runs: rs1 = x0, rs2 = ASID 2.
  touch();
  *m2 = vm_leaf(PA_M3, FLAGS);
  vm_sfence_asid(ASID2);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x1000), 0xa1, 16);
  as2();
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x1000), 0xa3, 17);

  // Global 4 KiB page: rs1 = address, rs2 = x0, seen from both address spaces.
  touch();
  as1();
  touch();
  *g1 = vm_leaf(pa(f[4]), FLAGS | PTE_G);
  *g2 = *g1;
  vm_sfence_va(VA_G);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 18);
  as2();
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 19);

  // 1 GiB page of ASID 1 moved to the other frame: rs1 = an address inside it, rs2 = x0.
  touch();
  as1();
  touch();
  *gi1 = vm_leaf(PA_HI, FLAGS);
  vm_sfence_va(VA_GIGA + 0x3ff00000);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x20, 20);
  // and back with rs1 = address, rs2 = ASID 1.
  *gi1 = vm_leaf(PA_LO, FLAGS);
  vm_sfence_va_asid(VA_GIGA + off, ASID1);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x10, 21);

  // Global 1 GiB page moved: rs1 = rs2 = x0, seen from both address spaces.
  touch();
  as2();
  touch();
  *gg1 = vm_leaf(PA_LO, FLAGS | PTE_G);
  *gg2 = *gg1;
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_GG + off), 0x10, 22);
  as1();
  VM_EXPECT_VALUE(vm_ld(VA_GG + off), 0x10, 23);

  // PTEs made invalid from the other address space: ASID 2's 4 KiB page (rs1 = address,
  // rs2 = ASID 2) and 1 GiB page (rs1 = x0, rs2 = ASID 2); ASID 1's pages are unchanged.
  touch();
  as2();
  touch();
  as1();
  *k2 &= ~PTE_V;
  vm_sfence_va_asid(VA_K, ASID2);
  *gi2 &= ~PTE_V;
  vm_sfence_asid(ASID2);
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf3, 24);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x10, 25);
  as2();
  VM_EXPECT_FAULT(vm_ld(VA_K), CAUSE_LOAD_PAGE, VA_K, 26);
  VM_EXPECT_FAULT(vm_ld(VA_GIGA + off), CAUSE_LOAD_PAGE, VA_GIGA + off, 27);
  VM_EXPECT_VALUE(vm_ld(VA_M + 0x1000), 0xa3, 28);
  VM_EXPECT_VALUE(vm_ld(VA_G), 0xf4, 29);
  // Valid again, with the same four forms in turn.
  *k2 |= PTE_V;
  vm_sfence_va(VA_K);
  VM_EXPECT_VALUE(vm_ld(VA_K), 0xf1, 30);
  *gi2 |= PTE_V;
  vm_sfence_va_asid(VA_GIGA, ASID2);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x20, 31);

  vm_check(vm_traps == 2, 32);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
