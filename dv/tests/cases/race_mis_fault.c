// Race of the requirements: a misaligned load forwarding from two stores and faulting on its
// second page. Under Sv39 the S-mode kernel maps page A (read, write) and, after it, page B
// that is either not mapped or a user page (an S-mode access without SUM). Each round stores
// two values (two bytes, a byte and a halfword, or two halfwords) into the last bytes of page A
// and then loads a halfword, word or doubleword that starts among those bytes and crosses into
// page B. The load takes the bytes of both older stores, which are still in the store queue
// when it first executes, and faults on its second part: a load page fault (delegated to S
// mode) with stval the first byte of page B, as the reference simulator (misaligned accesses
// in hardware, Zicclsm) reports it; the destination register keeps its value. The same bytes
// are then read back with aligned loads. Spike checks every retired instruction. The
// testbench counts crossing loads that overlapped two older stores in the store queue at their
// first pass and then faulted on their second page (+race=mis_fwd_fault fails the test when
// none did).
#include "elm_vm.h"

#define VA_A 0x100000000ull  // RW
#define VA_B 0x100001000ull  // not mapped (rounds of one kind) or a user page
#define VA_C 0x100010000ull  // RW, followed by a user page at VA_C + 4 KiB
#define ROUNDS 96
#define ASID 4

VM_S_HOOK_FIXUP

static uint64_t *root;

// Two stores (of v1, then v2) and a load that crosses from the page before end into the page
// at end. Each instruction is 4 bytes; the faulting load is skipped by the handler and leaves
// v unchanged.
#define RACE_FN(name, st1, st2, ld)                                                   \
  static uint64_t name(uint64_t end, uint64_t v1, uint64_t v2)                        \
  {                                                                                   \
    uint64_t v = 0x5a5a5a5a5a5a5a5aull;                                               \
    __asm__ volatile(".option push\n.option norvc\n" st1 "\n" st2 "\n" ld "\n"        \
                     ".option pop\n"                                                  \
                     : "+&r"(v)                                                       \
                     : "r"(end), "r"(v1), "r"(v2)                                     \
                     : "memory");                                                     \
    return v;                                                                         \
  }

// Offsets are relative to end (the first byte of the second page).
RACE_FN(r_sh_sb_lh, "sh %2, -2(%1)", "sb %3, -1(%1)", "lh %0, -1(%1)")
RACE_FN(r_sb_sb_lw, "sb %2, -2(%1)", "sb %3, -1(%1)", "lw %0, -2(%1)")
RACE_FN(r_sh_sb_lw, "sh %2, -3(%1)", "sb %3, -1(%1)", "lw %0, -3(%1)")
RACE_FN(r_sh_sh_ld, "sh %2, -4(%1)", "sh %3, -2(%1)", "ld %0, -4(%1)")
RACE_FN(r_sb_sh_ld, "sb %2, -3(%1)", "sh %3, -2(%1)", "ld %0, -3(%1)")
RACE_FN(r_sw_sb_ld, "sw %2, -7(%1)", "sb %3, -2(%1)", "ld %0, -6(%1)")

static uint64_t rd_bytes(uint64_t va, int n)
{
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--) {
    v = (v << 8) | *(volatile uint8_t *)(va + (uint64_t)i);
  }
  return v;
}

static void s_main(void)
{
  root = vm_alloc();
  vm_map_kernel(root);
  uint64_t *fa = vm_alloc();
  uint64_t *fc = vm_alloc();
  uint64_t *fu = vm_alloc();
  vm_map(root, VA_A, (uint64_t)(uintptr_t)fa, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_C, (uint64_t)(uintptr_t)fc, 0, PTE_R | PTE_W | PTE_AD);
  vm_map(root, VA_C + PAGE_SIZE, (uint64_t)(uintptr_t)fu, 0, PTE_R | PTE_W | PTE_U | PTE_AD);
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  CSRC(sstatus, MSTATUS_SUM);
  uint64_t seed = 0x1234567;
  uint64_t sum = 0;
  for (unsigned r = 0; r < ROUNDS; r++) {
    uint64_t end = (r & 1) ? VA_C + PAGE_SIZE : VA_B;
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    uint64_t v1 = seed >> 7;
    uint64_t v2 = seed >> 23;
    uint64_t n = vm_traps;
    uint64_t v;
    vm_clear_trap();
    switch ((r >> 1) % 6) {
      case 0: v = r_sh_sb_lh(end, v1, v2); break;
      case 1: v = r_sb_sb_lw(end, v1, v2); break;
      case 2: v = r_sh_sb_lw(end, v1, v2); break;
      case 3: v = r_sh_sh_ld(end, v1, v2); break;
      case 4: v = r_sb_sh_ld(end, v1, v2); break;
      default: v = r_sw_sb_ld(end, v1, v2); break;
    }
    vm_check(vm_traps == n + 1 && vm_last_cause == CAUSE_LOAD_PAGE && vm_last_tval == end,
             0x10 + (r >> 1) % 6);
    vm_check(v == 0x5a5a5a5a5a5a5a5aull, 0x20);
    // The stored bytes, read back from the first page (Spike checks the values).
    sum += rd_bytes(end - 8, 8);
  }
  vm_s_exit(sum == 0 ? 0x22 : 0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
