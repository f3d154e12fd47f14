// Sv39 superpages and PTE decode. Aligned 2 MiB and 1 GiB leaves translate loads, stores and
// fetches with the offset bits of the virtual address; a 2 MiB leaf whose PPN[0] is not zero
// and a 1 GiB leaf whose PPN[1] or PPN[0] is not zero are misaligned superpages and raise the
// page fault of the access type (stval = virtual address). The same holds for the other
// invalid encodings of the privileged specification's walk: W = 1 with R = 0, a pointer at
// level 0, reserved bits 63:54 set, and a virtual address whose bits 63:39 differ from bit 38.
#include "elm_vm.h"

#define VA_MEGA 0x100200000ull   // 2 MiB leaf (level 1)
#define VA_MEGA2 0x100400000ull  // second 2 MiB leaf (level 1)
#define VA_GIGA 0x200000000ull   // 1 GiB leaf (level 2)
#define VA_PAGE 0x100001000ull   // 4 KiB leaves (level 0)
#define VA_PAGE2 0x100002000ull
#define VA_PTR0 0x100003000ull
#define PA_MEGA 0x80400000ull  // frames of the 2 MiB leaves (above the image)
#define PA_MEGA2 0x80600000ull
#define ASID 3

VM_S_HOOK_FIXUP

static volatile uint64_t marker = 0x0123456789abcdefull;

static void s_main(void)
{
  uint64_t *root = vm_alloc();
  uint64_t *page = vm_alloc();
  vm_check((uint64_t)(uintptr_t)_stack_top <= PA_MEGA, 1);
  vm_map_kernel(root);
  uint64_t *pte_mega = vm_pte(root, VA_MEGA, 1);
  uint64_t *pte_mega2 = vm_pte(root, VA_MEGA2, 1);
  uint64_t *pte_giga = vm_pte(root, VA_GIGA, 2);
  uint64_t *pte_page = vm_pte(root, VA_PAGE, 0);
  uint64_t *pte_page2 = vm_pte(root, VA_PAGE2, 0);
  uint64_t *pte_ptr0 = vm_pte(root, VA_PTR0, 0);
  *pte_mega = vm_leaf(PA_MEGA, PTE_RWX | PTE_AD);
  *pte_mega2 = vm_leaf(PA_MEGA2, PTE_R | PTE_W | PTE_AD);
  *pte_giga = vm_leaf(0x80000000ull, PTE_R | PTE_AD);
  *pte_page = vm_leaf((uint64_t)(uintptr_t)page, PTE_R | PTE_W | PTE_AD);
  *pte_page2 = vm_leaf((uint64_t)(uintptr_t)page, PTE_W | PTE_AD);
  *pte_ptr0 = vm_leaf((uint64_t)(uintptr_t)page, 0);
  page[0] = 0x600d;
  vm_code_page((uint64_t *)(uintptr_t)(PA_MEGA + 0x1000), 42);
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();

  // Aligned 2 MiB page: every offset bit of the VA reaches the physical address.
  VM_EXPECT_NO_FAULT(vm_sd(VA_MEGA + 0x1ffff8, 0xa5a5), 2);
  vm_check(*(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x1ffff8) == 0xa5a5, 3);
  VM_EXPECT_VALUE(vm_ld(VA_MEGA + 0x1ffff8), 0xa5a5, 4);
  VM_EXPECT_VALUE(vm_exec(VA_MEGA + 0x1000), 42, 5);
  VM_EXPECT_NO_FAULT(vm_sd(VA_MEGA2 + 0x12340, 77), 6);
  vm_check(*(volatile uint64_t *)(uintptr_t)(PA_MEGA2 + 0x12340) == 77, 7);
  // Aligned 1 GiB page over the image: the marker is seen through it.
  uint64_t off = (uint64_t)(uintptr_t)&marker - 0x80000000ull;
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x0123456789abcdefull, 8);
  VM_EXPECT_FAULT(vm_sd(VA_GIGA + off, 1), CAUSE_STORE_PAGE, VA_GIGA + off, 9);
  vm_check(marker == 0x0123456789abcdefull, 10);

  // Misaligned 2 MiB page (PPN[0] = 1): load, store and fetch page faults.
  *pte_mega = vm_leaf(PA_MEGA + 0x1000, PTE_RWX | PTE_AD);
  vm_sfence_va(VA_MEGA + 0x1000);
  vm_sfence_va(VA_MEGA + 0x1ffff8);
  VM_EXPECT_FAULT(vm_ld(VA_MEGA + 0x1ffff8), CAUSE_LOAD_PAGE, VA_MEGA + 0x1ffff8, 11);
  VM_EXPECT_FAULT(vm_sd(VA_MEGA + 8, 3), CAUSE_STORE_PAGE, VA_MEGA + 8, 12);
  VM_EXPECT_FAULT(vm_exec(VA_MEGA + 0x1000), CAUSE_FETCH_PAGE, VA_MEGA + 0x1000, 13);
  vm_check(*(volatile uint64_t *)(uintptr_t)(PA_MEGA + 0x1008) == 0 &&
               *(volatile uint64_t *)(uintptr_t)(PA_MEGA + 8) == 0,
           14);
  // Misaligned 2 MiB page with the top bit of PPN[0] (PPN[0] = 0x100).
  *pte_mega2 = vm_leaf(PA_MEGA2 + 0x100000, PTE_R | PTE_W | PTE_AD);
  vm_sfence_all();
  VM_EXPECT_FAULT(vm_ld(VA_MEGA2 + 0x12340), CAUSE_LOAD_PAGE, VA_MEGA2 + 0x12340, 15);
  // Misaligned 1 GiB pages: PPN[1] not zero, then PPN[0] not zero.
  *pte_giga = vm_leaf(0x80200000ull, PTE_R | PTE_AD);
  vm_sfence_va(VA_GIGA + off);
  VM_EXPECT_FAULT(vm_ld(VA_GIGA + off), CAUSE_LOAD_PAGE, VA_GIGA + off, 16);
  *pte_giga = vm_leaf(0x80001000ull, PTE_R | PTE_AD);
  vm_sfence_va(VA_GIGA + off);
  VM_EXPECT_FAULT(vm_ld(VA_GIGA + off), CAUSE_LOAD_PAGE, VA_GIGA + off, 17);
  // Realigned: translation works again.
  *pte_mega = vm_leaf(PA_MEGA, PTE_RWX | PTE_AD);
  *pte_giga = vm_leaf(0x80000000ull, PTE_R | PTE_AD);
  vm_sfence_all();
  VM_EXPECT_VALUE(vm_ld(VA_MEGA + 0x1ffff8), 0xa5a5, 18);
  VM_EXPECT_VALUE(vm_ld(VA_GIGA + off), 0x0123456789abcdefull, 19);

  // Other invalid leaves and pointers.
  VM_EXPECT_VALUE(vm_ld(VA_PAGE), 0x600d, 20);
  VM_EXPECT_FAULT(vm_ld(VA_PAGE2), CAUSE_LOAD_PAGE, VA_PAGE2, 21);      // W = 1, R = 0
  VM_EXPECT_FAULT(vm_sd(VA_PAGE2, 5), CAUSE_STORE_PAGE, VA_PAGE2, 22);  // W = 1, R = 0
  VM_EXPECT_FAULT(vm_ld(VA_PTR0), CAUSE_LOAD_PAGE, VA_PTR0, 23);        // pointer at level 0
  *pte_page |= 1ull << 60;                                              // reserved bit
  vm_sfence_va(VA_PAGE);
  VM_EXPECT_FAULT(vm_ld(VA_PAGE), CAUSE_LOAD_PAGE, VA_PAGE, 24);
  *pte_page &= ~(1ull << 60);
  vm_sfence_va(VA_PAGE);
  VM_EXPECT_VALUE(vm_ld(VA_PAGE), 0x600d, 25);
  // Non-canonical virtual addresses: bit 39 set with bit 38 clear, and the reverse.
  VM_EXPECT_FAULT(vm_ld(VA_PAGE | (1ull << 39)), CAUSE_LOAD_PAGE, VA_PAGE | (1ull << 39), 26);
  VM_EXPECT_FAULT(vm_sd(0xffffff8000000000ull, 1), CAUSE_STORE_PAGE,
                  0xffffff8000000000ull, 27);
  vm_check(page[0] == 0x600d, 28);

  vm_check(vm_traps == 13, 29);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
