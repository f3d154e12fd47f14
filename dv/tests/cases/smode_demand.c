// Demand paging by an S-mode kernel. A U-mode process runs from a window of the program image
// (VA = PA + USER_DELTA) in which nothing is mapped at first: every page it fetches, loads or
// stores, and its stack page, are mapped by the kernel's page-fault handler, which copies the
// image page into a fresh frame (the stack page stays zero), maps it, executes FENCE.I (the
// copy is code) and SFENCE.VMA of the page and ASID, and returns with SRET to the faulting
// instruction. The process's code spans two pages, reads a table in .rodata and writes an
// array of more than one page in .bss; it returns its checksum with an ECALL, and the kernel
// compares it with the value the same function computes in S mode. The process runs three
// times: under ASID 1 and ASID 2 with their own page tables (satp switched without a fence,
// the ASIDs differ), then again under ASID 1 with a new table after SFENCE.VMA of ASID 1.
#define VM_POOL_PAGES 56
#include "elm_vm.h"

#define USER_DELTA 0x100000000ull  // image window: VA = PA + USER_DELTA
#define STACK_VA 0x140000000ull    // stack page (zero-filled on demand)
#define BUF_WORDS 640              // more than one page of .bss
#define RUNS 3

// ---------------------------------------------------------------------------------------------
// Process code (runs in U mode through the window; PC-relative references only)
// ---------------------------------------------------------------------------------------------
static const uint32_t u_table[16] = {3,  1,  4,  1,  5,  9,  2,  6,
                                     5,  3,  5,  8,  9,  7,  9,  3};
static uint64_t u_buf[BUF_WORDS];

// Second code page: the checksum over the array.
__attribute__((noinline, aligned(4096))) static uint64_t u_sum(void)
{
  uint64_t s = 0;
  for (int i = 0; i < BUF_WORDS; i++) {
    s = (s << 1 | s >> 63) ^ u_buf[i];
  }
  return s;
}

// First code page: fill the array from the table, then sum it.
__attribute__((noinline, aligned(4096))) static uint64_t u_work(uint64_t seed)
{
  for (int i = 0; i < BUF_WORDS; i++) {
    u_buf[i] = (uint64_t)u_table[i & 15] * (seed + (uint64_t)i);
  }
  return u_sum();
}

__attribute__((noinline)) static void u_entry(uint64_t seed)
{
  register uint64_t a0 __asm__("a0") = u_work(seed);
  __asm__ volatile("ecall" : "+r"(a0)::"memory");
  for (;;) {
  }
}

// ---------------------------------------------------------------------------------------------
// Kernel
// ---------------------------------------------------------------------------------------------
static uint64_t *cur_root;
static uint64_t cur_asid;
static volatile uint64_t demand_faults;
static volatile uint64_t fetch_faults;

static uint64_t pa(uint64_t *p)
{
  return (uint64_t)(uintptr_t)p;
}

// Map the page of va for the running process: a copy of the image page, or a zero stack page.
static void demand_map(uint64_t tval)
{
  uint64_t va = tval & ~(PAGE_SIZE - 1);
  uint64_t *frame = vm_alloc();
  if (va == STACK_VA) {
    // Zero page from the pool.
  } else if (va >= pa((uint64_t *)_start) + USER_DELTA &&
             va < pa((uint64_t *)_stack_top) + USER_DELTA) {
    const uint64_t *src = (const uint64_t *)(uintptr_t)(va - USER_DELTA);
    for (int i = 0; i < 512; i++) {
      frame[i] = src[i];
    }
  } else {
    vm_s_exit(0x4f1);
  }
  vm_map(cur_root, va, pa(frame), 0, PTE_U | PTE_RWX | PTE_AD);
  __asm__ volatile("fence.i" ::: "memory");
  vm_sfence_va_asid(va, cur_asid);
  demand_faults++;
}

static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)epc;
  if ((cause & CAUSE_INTERRUPT) || (CSRR(sstatus) & MSTATUS_SPP)) {
    vm_s_exit(0x400 + (cause & 0xff));
  }
  if (cause == CAUSE_ECALL_U) {
    vm_user_done(regs, regs[REG_A0]);
  } else if (cause == CAUSE_FETCH_PAGE || cause == CAUSE_LOAD_PAGE ||
             cause == CAUSE_STORE_PAGE) {
    if (cause == CAUSE_FETCH_PAGE) {
      fetch_faults++;
    }
    demand_map(tval);  // sepc unchanged: the faulting instruction runs again
  } else {
    vm_s_exit(0x480 + (cause & 0x3f));
  }
}

static void s_main(void)
{
  static const uint64_t asids[RUNS] = {1, 2, 1};
  uint64_t *roots[RUNS];
  uint64_t entry = (uint64_t)(uintptr_t)u_entry + USER_DELTA;
  for (int r = 0; r < RUNS; r++) {
    roots[r] = vm_alloc();
    vm_map_kernel(roots[r]);
  }
  for (int r = 0; r < RUNS; r++) {
    uint64_t seed = 0x1000 * (uint64_t)(r + 1);
    uint64_t expect = u_work(seed);
    uint64_t faults = demand_faults;
    uint64_t fetches = fetch_faults;
    cur_root = roots[r];
    cur_asid = asids[r];
    if (r == 2) {
      vm_sfence_asid(cur_asid);  // ASID 1 reused for another page table
    }
    CSRW(satp, VM_SATP(cur_asid, cur_root));
    uint64_t got = vm_run_user(entry, seed, STACK_VA + PAGE_SIZE);
    vm_check(got == expect, 0x10 + (uint64_t)r);
    // Two code pages (and the entry's), the table, two or more array pages and the stack.
    vm_check(demand_faults - faults >= 6, 0x20 + (uint64_t)r);
    vm_check(fetch_faults - fetches >= 2, 0x30 + (uint64_t)r);
  }
  // ASID 2's pages stay mapped while other address spaces run: a rerun under it takes no
  // fault.
  uint64_t faults = demand_faults;
  cur_root = roots[1];
  cur_asid = asids[1];
  CSRW(satp, VM_SATP(cur_asid, cur_root));
  vm_check(vm_run_user(entry, 0x2000, STACK_VA + PAGE_SIZE) == u_work(0x2000), 0x40);
  vm_check(demand_faults == faults, 0x41);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
