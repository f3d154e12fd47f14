// elm_vm.h: supervisor-mode and Sv39 helpers of the virtual-memory test programs (C).
//
// A program includes this header once. main (machine mode, called by crt0) calls vm_start_s,
// which grants S and U all memory through PMP entry 0, sets the delegation registers, enables
// the FPU and enters the program's S-mode function with translation off. Traps taken in M mode
// go to vm_m_trap: ECALLs from S (or M) mode are the services below (exit, set or clear mip.STIP),
// access faults from S or U mode are forwarded to S mode as the privileged specification's
// trap redirection does, anything else ends the test with exit code 0x500 + mcause unless the
// program's vm_m_hook claims it. Traps taken in S mode save every integer register in a frame
// on the S trap stack and call the program's vm_s_hook; the frame is restored on SRET, so a
// hook changes a register of the interrupted code through the frame.
// Page tables and frames come from a pool of zeroed 4 KiB pages in .bss, which the kernel
// mapping (one global 1 GiB page at 0x8000_0000, identity) covers.
// Expected values in the programs come from the privileged specification; Spike checks every
// retired instruction besides.
#ifndef ELM_VM_H
#define ELM_VM_H

#include <stdint.h>
#include "elm_lib.h"

#define VM_FN static __attribute__((unused))

#define CSRR(csr)                                              \
  ({                                                           \
    uint64_t v_;                                               \
    __asm__ volatile("csrr %0, " #csr : "=r"(v_)::"memory");   \
    v_;                                                        \
  })
#define CSRW(csr, v) __asm__ volatile("csrw " #csr ", %0" ::"r"((uint64_t)(v)) : "memory")
#define CSRS(csr, v) __asm__ volatile("csrs " #csr ", %0" ::"r"((uint64_t)(v)) : "memory")
#define CSRC(csr, v) __asm__ volatile("csrc " #csr ", %0" ::"r"((uint64_t)(v)) : "memory")

// Page-table entry fields (Sv39).
#define PTE_V 0x001ull
#define PTE_R 0x002ull
#define PTE_W 0x004ull
#define PTE_X 0x008ull
#define PTE_U 0x010ull
#define PTE_G 0x020ull
#define PTE_A 0x040ull
#define PTE_D 0x080ull
#define PTE_RWX (PTE_R | PTE_W | PTE_X)
#define PTE_AD (PTE_A | PTE_D)
#define PTE_PPN_SHIFT 10
#define PAGE_SIZE 4096ull
#define MEGA_SIZE 0x200000ull
#define GIGA_SIZE 0x40000000ull
#define SATP_SV39 (8ull << 60)
#define SATP_ASID_SHIFT 44
#define VM_SATP(asid, root) \
  (SATP_SV39 | ((uint64_t)(asid) << SATP_ASID_SHIFT) | ((uint64_t)(uintptr_t)(root) >> 12))

// mstatus / sstatus fields.
#define MSTATUS_SIE (1ull << 1)
#define MSTATUS_MIE (1ull << 3)
#define MSTATUS_SPIE (1ull << 5)
#define MSTATUS_MPIE (1ull << 7)
#define MSTATUS_SPP (1ull << 8)
#define MSTATUS_MPP (3ull << 11)
#define MSTATUS_MPP_S (1ull << 11)
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_SUM (1ull << 18)
#define MSTATUS_MXR (1ull << 19)

// Exception causes (privileged specification, mcause table).
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define CAUSE_FETCH_PAGE 12
#define CAUSE_LOAD_PAGE 13
#define CAUSE_STORE_PAGE 15
#define CAUSE_INTERRUPT (1ull << 63)
#define IRQ_SSI 1
#define IRQ_STI 5
#define MIP_SSIP (1ull << IRQ_SSI)
#define MIP_STIP (1ull << IRQ_STI)

// Delegation used by most programs: page faults, illegal instruction, ECALL from U, and the
// supervisor software and timer interrupts.
#define VM_MEDELEG_DEFAULT                                                          \
  ((1ull << CAUSE_ILLEGAL) | (1ull << CAUSE_ECALL_U) | (1ull << CAUSE_FETCH_PAGE) | \
   (1ull << CAUSE_LOAD_PAGE) | (1ull << CAUSE_STORE_PAGE))
#define VM_MIDELEG_DEFAULT (MIP_SSIP | MIP_STIP)

// Services of the M-mode handler (a7 of an ECALL from S mode).
#define SBI_EXIT 0
#define SBI_SET_STIP 1
#define SBI_CLEAR_STIP 2

// Frame of a trap: x0..x31 by number (x0 unused).
#define REG_RA 1
#define REG_SP 2
#define REG_A0 10
#define REG_A1 11
#define REG_A7 17

extern uint8_t _start[];
extern uint8_t __bss_start[];
extern uint8_t _stack_top[];

// Hooks of the program. vm_s_hook handles every S-mode trap (scause, sepc and stval as read
// on entry; a program that never enters S mode defines VM_M_ONLY and gets one that fails the
// test); vm_m_hook may claim an M-mode trap by returning nonzero.
#ifdef VM_M_ONLY
static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  (void)regs;
  (void)cause;
  (void)epc;
  (void)tval;
  elm_exit(0x4fc);
}
#else
static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval);
#endif
static int (*vm_m_hook)(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval);

// Number of access faults the M-mode handler forwarded to S mode.
static volatile uint64_t vm_m_forwarded;

// ---------------------------------------------------------------------------------------------
// Trap entry and exit, probes (assembly)
// ---------------------------------------------------------------------------------------------
// The entry swaps sp with the scratch register (the top of the trap stack), saves x1..x31 in a
// 256-byte frame (x2 from the scratch register), calls the C handler with the frame, writes
// the stack top back into the scratch register and restores every register, sp last.
// vm_s_enter_frame(frame) leaves through the same exit: it loads a frame built by the kernel
// (a user process's registers) and executes SRET.
// Probes: vm_ld/vm_lw/vm_lbu(addr) load, vm_sd(addr, val) stores, vm_amoadd(addr, val) adds
// with AMOADD.D and returns the old value, vm_exec(addr) calls code at addr. Each faulting
// instruction is 4 bytes; vm_fixup resumes after it (for a fetch fault at ra).
#define VM_SAVE_REGS                                                                          \
  "sd x1, 8(sp)\n sd x3, 24(sp)\n sd x4, 32(sp)\n sd x5, 40(sp)\n sd x6, 48(sp)\n"            \
  "sd x7, 56(sp)\n sd x8, 64(sp)\n sd x9, 72(sp)\n sd x10, 80(sp)\n sd x11, 88(sp)\n"         \
  "sd x12, 96(sp)\n sd x13, 104(sp)\n sd x14, 112(sp)\n sd x15, 120(sp)\n sd x16, 128(sp)\n"  \
  "sd x17, 136(sp)\n sd x18, 144(sp)\n sd x19, 152(sp)\n sd x20, 160(sp)\n sd x21, 168(sp)\n" \
  "sd x22, 176(sp)\n sd x23, 184(sp)\n sd x24, 192(sp)\n sd x25, 200(sp)\n sd x26, 208(sp)\n" \
  "sd x27, 216(sp)\n sd x28, 224(sp)\n sd x29, 232(sp)\n sd x30, 240(sp)\n sd x31, 248(sp)\n"
#define VM_LOAD_REGS                                                                          \
  "ld x1, 8(sp)\n ld x3, 24(sp)\n ld x4, 32(sp)\n ld x5, 40(sp)\n ld x6, 48(sp)\n"            \
  "ld x7, 56(sp)\n ld x8, 64(sp)\n ld x9, 72(sp)\n ld x10, 80(sp)\n ld x11, 88(sp)\n"         \
  "ld x12, 96(sp)\n ld x13, 104(sp)\n ld x14, 112(sp)\n ld x15, 120(sp)\n ld x16, 128(sp)\n"  \
  "ld x17, 136(sp)\n ld x18, 144(sp)\n ld x19, 152(sp)\n ld x20, 160(sp)\n ld x21, 168(sp)\n" \
  "ld x22, 176(sp)\n ld x23, 184(sp)\n ld x24, 192(sp)\n ld x25, 200(sp)\n ld x26, 208(sp)\n" \
  "ld x27, 216(sp)\n ld x28, 224(sp)\n ld x29, 232(sp)\n ld x30, 240(sp)\n ld x31, 248(sp)\n"

__asm__(
    ".pushsection .text\n"
    ".option push\n"
    ".option norvc\n"
    ".align 2\n"
    "vm_m_entry:\n"
    "  csrrw sp, mscratch, sp\n"
    "  addi sp, sp, -256\n" VM_SAVE_REGS
    "  csrr t0, mscratch\n"
    "  sd t0, 16(sp)\n"
    "  mv a0, sp\n"
    "  call vm_m_trap\n"
    "  addi t0, sp, 256\n"
    "  csrw mscratch, t0\n" VM_LOAD_REGS
    "  ld sp, 16(sp)\n"
    "  mret\n"
    ".align 2\n"
    "vm_s_entry:\n"
    "  csrrw sp, sscratch, sp\n"
    "  addi sp, sp, -256\n" VM_SAVE_REGS
    "  csrr t0, sscratch\n"
    "  sd t0, 16(sp)\n"
    "  mv a0, sp\n"
    "  call vm_s_trap\n"
    "vm_s_ret:\n"
    "  addi t0, sp, 256\n"
    "  csrw sscratch, t0\n" VM_LOAD_REGS
    "  ld sp, 16(sp)\n"
    "  sret\n"
    ".align 2\n"
    "vm_s_enter_frame:\n"
    "  mv sp, a0\n"
    "  j vm_s_ret\n"
    "vm_run_user:\n"
    "  addi sp, sp, -112\n"
    "  sd ra, 0(sp)\n sd s0, 8(sp)\n sd s1, 16(sp)\n sd s2, 24(sp)\n sd s3, 32(sp)\n"
    "  sd s4, 40(sp)\n sd s5, 48(sp)\n sd s6, 56(sp)\n sd s7, 64(sp)\n sd s8, 72(sp)\n"
    "  sd s9, 80(sp)\n sd s10, 88(sp)\n sd s11, 96(sp)\n"
    "  la t0, vm_user_ksp\n"
    "  sd sp, 0(t0)\n"
    "  csrw sepc, a0\n"
    "  li t0, 0x100\n"
    "  csrc sstatus, t0\n"
    "  mv a0, a1\n"
    "  mv sp, a2\n"
    "  sret\n"
    "vm_user_return:\n"
    "  ld ra, 0(sp)\n ld s0, 8(sp)\n ld s1, 16(sp)\n ld s2, 24(sp)\n ld s3, 32(sp)\n"
    "  ld s4, 40(sp)\n ld s5, 48(sp)\n ld s6, 56(sp)\n ld s7, 64(sp)\n ld s8, 72(sp)\n"
    "  ld s9, 80(sp)\n ld s10, 88(sp)\n ld s11, 96(sp)\n"
    "  addi sp, sp, 112\n"
    "  ret\n"
    ".globl vm_ld_insn\n"
    "vm_ld:\n"
    "vm_ld_insn:\n"
    "  ld a0, 0(a0)\n"
    "  ret\n"
    "vm_lw:\n"
    "  lw a0, 0(a0)\n"
    "  ret\n"
    "vm_lbu:\n"
    "  lbu a0, 0(a0)\n"
    "  ret\n"
    "vm_sd:\n"
    "  sd a1, 0(a0)\n"
    "  ret\n"
    "vm_amoadd:\n"
    "  amoadd.d a0, a1, (a0)\n"
    "  ret\n"
    "vm_exec:\n"
    "  addi sp, sp, -16\n"
    "  sd ra, 8(sp)\n"
    "  jalr ra, 0(a0)\n"
    "  ld ra, 8(sp)\n"
    "  addi sp, sp, 16\n"
    "  ret\n"
    ".option pop\n"
    ".popsection\n"
    ".pushsection .bss\n"
    ".align 3\n"
    "vm_user_ksp:\n"
    "  .dword 0\n"
    ".popsection\n");

extern void vm_m_entry(void);
extern void vm_s_entry(void);
extern void vm_s_enter_frame(uint64_t *frame) __attribute__((noreturn));
extern uint64_t vm_ld(uint64_t addr);
extern uint64_t vm_lw(uint64_t addr);
extern uint64_t vm_lbu(uint64_t addr);
extern void vm_sd(uint64_t addr, uint64_t val);
extern uint64_t vm_amoadd(uint64_t addr, uint64_t val);
extern uint64_t vm_exec(uint64_t addr);
extern void vm_user_return(void);
extern uint64_t vm_user_ksp;

// Run U-mode code at entry (a virtual address) with a0 = arg and sp = usp; returns when the
// S-mode hook calls vm_user_done, with its result. Callee-saved registers are kept.
extern uint64_t vm_run_user(uint64_t entry, uint64_t arg, uint64_t usp);

// From the S-mode hook: end the U-mode run of vm_run_user, which returns result.
VM_FN inline void vm_user_done(uint64_t *regs, uint64_t result)
{
  regs[REG_SP] = vm_user_ksp;
  regs[REG_A0] = result;
  CSRW(sepc, (uint64_t)(uintptr_t)vm_user_return);
  CSRS(sstatus, MSTATUS_SPP);
}

// U-mode code snippets of vm_user_page, by offset: load a0 = *a0; store *a0 = a1; AMOADD.D
// a0 = *a0, *a0 += a1; a0 = 42. Each ends with ECALL, which ends the run with a0.
#define VM_USER_LD 0x00
#define VM_USER_SD 0x08
#define VM_USER_AMOADD 0x10
#define VM_USER_LI42 0x18

VM_FN void vm_user_page(uint64_t *page)
{
  static const uint32_t code[8] = {0x00053503u, 0x00000073u, 0x00b53023u, 0x00000073u,
                                   0x00b5352fu, 0x00000073u, 0x02a00513u, 0x00000073u};
  uint32_t *w = (uint32_t *)page;
  for (int i = 0; i < 8; i++) {
    w[i] = code[i];
  }
  __asm__ volatile("fence.i" ::: "memory");
}

// ---------------------------------------------------------------------------------------------
// Stacks, pool and page tables
// ---------------------------------------------------------------------------------------------
#ifndef VM_POOL_PAGES
#define VM_POOL_PAGES 24
#endif
static uint64_t vm_m_stack[512] __attribute__((aligned(16)));
static uint64_t vm_s_stack[1024] __attribute__((aligned(16)));
static uint64_t vm_pool[VM_POOL_PAGES][512] __attribute__((aligned(4096)));
static unsigned vm_pool_used;

// A zeroed page of the pool (crt0 cleared .bss); running out ends the test with 0x4ff.
VM_FN uint64_t *vm_alloc(void)
{
  if (vm_pool_used >= VM_POOL_PAGES) {
    __asm__ volatile("li a7, 0\n li a0, 0x4ff\n ecall" ::: "a0", "a7", "memory");
  }
  return vm_pool[vm_pool_used++];
}

// Address of the PTE of va at level (2: 1 GiB, 1: 2 MiB, 0: 4 KiB) under root; missing
// pointer tables are allocated (non-global pointers).
VM_FN uint64_t *vm_pte(uint64_t *root, uint64_t va, int level)
{
  uint64_t *table = root;
  for (int l = 2; l > level; l--) {
    uint64_t *pte = &table[(va >> (12 + 9 * l)) & 0x1ff];
    if (!(*pte & PTE_V)) {
      uint64_t *next = vm_alloc();
      *pte = (((uint64_t)(uintptr_t)next >> 12) << PTE_PPN_SHIFT) | PTE_V;
    }
    table = (uint64_t *)(uintptr_t)((*pte >> PTE_PPN_SHIFT) << 12);
  }
  return &table[(va >> (12 + 9 * level)) & 0x1ff];
}

VM_FN inline uint64_t vm_leaf(uint64_t pa, uint64_t flags)
{
  return ((pa >> 12) << PTE_PPN_SHIFT) | flags | PTE_V;
}

// Map va to pa at level with flags (V added).
VM_FN void vm_map(uint64_t *root, uint64_t va, uint64_t pa, int level, uint64_t flags)
{
  *vm_pte(root, va, level) = vm_leaf(pa, flags);
}

// The kernel mapping: 1 GiB at 0x8000_0000 (identity, global, RWX, A and D set) and the HTIF
// page at 0x4000_0000 (identity, global, RW).
VM_FN void vm_map_kernel(uint64_t *root)
{
  vm_map(root, 0x80000000ull, 0x80000000ull, 2, PTE_RWX | PTE_G | PTE_AD);
  vm_map(root, 0x40000000ull, 0x40000000ull, 0, PTE_R | PTE_W | PTE_G | PTE_AD);
}

VM_FN inline void vm_sfence_all(void)
{
  __asm__ volatile("sfence.vma zero, zero" ::: "memory");
}
VM_FN inline void vm_sfence_va(uint64_t va)
{
  __asm__ volatile("sfence.vma %0, zero" ::"r"(va) : "memory");
}
VM_FN inline void vm_sfence_asid(uint64_t asid)
{
  __asm__ volatile("sfence.vma zero, %0" ::"r"(asid) : "memory");
}
VM_FN inline void vm_sfence_va_asid(uint64_t va, uint64_t asid)
{
  __asm__ volatile("sfence.vma %0, %1" ::"r"(va), "r"(asid) : "memory");
}

// ---------------------------------------------------------------------------------------------
// Services from S mode
// ---------------------------------------------------------------------------------------------
VM_FN inline uint64_t vm_sbi(uint64_t fn, uint64_t arg)
{
  register uint64_t a0 __asm__("a0") = arg;
  register uint64_t a7 __asm__("a7") = fn;
  __asm__ volatile("ecall" : "+r"(a0) : "r"(a7) : "memory");
  return a0;
}

VM_FN void vm_s_exit(uint64_t code) __attribute__((noreturn));
VM_FN void vm_s_exit(uint64_t code)
{
  vm_sbi(SBI_EXIT, code);
  for (;;) {
  }
}

// S-mode check: a false condition ends the test with code.
VM_FN inline void vm_check(int cond, uint64_t code)
{
  if (!cond) {
    vm_s_exit(code);
  }
}

// ---------------------------------------------------------------------------------------------
// Trap handlers (C)
// ---------------------------------------------------------------------------------------------
void vm_m_trap(uint64_t *regs);
void vm_m_trap(uint64_t *regs)
{
  uint64_t cause = CSRR(mcause);
  uint64_t epc = CSRR(mepc);
  uint64_t tval = CSRR(mtval);
  uint64_t mpp = (CSRR(mstatus) & MSTATUS_MPP) >> 11;
  if (vm_m_hook && vm_m_hook(regs, cause, epc, tval)) {
    return;
  }
  if (cause == CAUSE_ECALL_S || cause == CAUSE_ECALL_M) {
    switch (regs[REG_A7]) {
      case SBI_EXIT:
        elm_exit((int)regs[REG_A0]);
      case SBI_SET_STIP:
        CSRS(mip, MIP_STIP);
        break;
      case SBI_CLEAR_STIP:
        CSRC(mip, MIP_STIP);
        break;
      default:
        elm_exit(0x4fe);
    }
    CSRW(mepc, epc + 4);
    return;
  }
  if ((cause == CAUSE_FETCH_ACCESS || cause == CAUSE_LOAD_ACCESS ||
       cause == CAUSE_STORE_ACCESS) &&
      mpp != 3) {
    // Redirect to S mode: the S trap CSRs as if the trap had been delegated, then continue
    // at stvec in S mode (stvec direct in every program that relies on this).
    uint64_t ms = CSRR(mstatus);
    CSRW(scause, cause);
    CSRW(sepc, epc);
    CSRW(stval, tval);
    ms &= ~(MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE | MSTATUS_MPP);
    if (mpp == 1) {
      ms |= MSTATUS_SPP;
    }
    if (CSRR(mstatus) & MSTATUS_SIE) {
      ms |= MSTATUS_SPIE;
    }
    ms |= MSTATUS_MPP_S;
    CSRW(mstatus, ms);
    CSRW(mepc, CSRR(stvec) & ~3ull);
    vm_m_forwarded++;
    return;
  }
  elm_exit((int)(0x500 + (cause & 0xff)));
}

void vm_s_trap(uint64_t *regs);
void vm_s_trap(uint64_t *regs)
{
  vm_s_hook(regs, CSRR(scause), CSRR(sepc), CSRR(stval));
}

// Trap record of vm_fixup.
static volatile uint64_t vm_last_cause;
static volatile uint64_t vm_last_epc;
static volatile uint64_t vm_last_tval;
static volatile uint64_t vm_traps;

// Record an exception and resume after the probe instruction (fetch faults: at ra). Returns
// through the xepc given by set_epc (S: sepc, M: mepc).
VM_FN inline uint64_t vm_fixup(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  vm_last_cause = cause;
  vm_last_epc = epc;
  vm_last_tval = tval;
  vm_traps++;
  if (cause == CAUSE_FETCH_PAGE || cause == CAUSE_FETCH_ACCESS) {
    return regs[REG_RA];
  }
  return epc + 4;
}

VM_FN inline void vm_clear_trap(void)
{
  vm_last_cause = ~0ull;
  vm_last_epc = 0;
  vm_last_tval = 0;
}

// Expect expr to trap once with cause and tval (recorded by vm_fixup); else exit with code.
#define VM_EXPECT_FAULT(expr, cause, tval, code)                                           \
  do {                                                                                     \
    uint64_t n_ = vm_traps;                                                                \
    vm_clear_trap();                                                                       \
    (void)(expr);                                                                          \
    vm_check(vm_traps == n_ + 1 && vm_last_cause == (uint64_t)(cause) &&                   \
                 vm_last_tval == (uint64_t)(tval),                                         \
             code);                                                                        \
  } while (0)

// Expect expr to complete without a trap and to equal val; else exit with code.
#define VM_EXPECT_VALUE(expr, val, code)             \
  do {                                               \
    uint64_t n_ = vm_traps;                          \
    uint64_t v_ = (expr);                            \
    vm_check(vm_traps == n_ && v_ == (val), code);   \
  } while (0)

// Expect expr (no value) to complete without a trap; else exit with code.
#define VM_EXPECT_NO_FAULT(expr, code) \
  do {                                 \
    uint64_t n_ = vm_traps;            \
    (expr);                            \
    vm_check(vm_traps == n_, code);    \
  } while (0)

// Fill a page with the code "addi a0, zero, value; ret" and make it visible to fetch.
VM_FN void vm_code_page(uint64_t *page, unsigned value)
{
  uint32_t *w = (uint32_t *)page;
  w[0] = ((value & 0x7ffu) << 20) | 0x513u;
  w[1] = 0x00008067u;
  __asm__ volatile("fence.i" ::: "memory");
}

// Hook of the directed programs: an S-mode exception is recorded and skipped by vm_fixup; an
// exception from U mode is recorded and ends the vm_run_user run (result ~0), its ECALL ends
// the run with a0; an interrupt ends the test with 0x4fd.
#define VM_S_HOOK_FIXUP                                                                     \
  static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)       \
  {                                                                                         \
    if (cause & CAUSE_INTERRUPT) {                                                          \
      vm_s_exit(0x4fd);                                                                     \
    }                                                                                       \
    if (!(CSRR(sstatus) & MSTATUS_SPP)) {                                                   \
      if (cause == CAUSE_ECALL_U) {                                                         \
        vm_user_done(regs, regs[REG_A0]);                                                   \
      } else {                                                                              \
        (void)vm_fixup(regs, cause, epc, tval);                                             \
        vm_user_done(regs, ~0ull);                                                          \
      }                                                                                     \
      return;                                                                               \
    }                                                                                       \
    CSRW(sepc, vm_fixup(regs, cause, epc, tval));                                           \
  }

// ---------------------------------------------------------------------------------------------
// Start-up (M mode)
// ---------------------------------------------------------------------------------------------
// PMP entry 0: NAPOT over the whole address space, R, W and X for S and U.
VM_FN void vm_pmp_all(void)
{
  CSRW(pmpaddr0, ~0ull);
  CSRW(pmpcfg0, 0x1f);
}

VM_FN void vm_start_s(void (*s_main)(void), uint64_t medeleg, uint64_t mideleg)
    __attribute__((noreturn));
VM_FN void vm_start_s(void (*s_main)(void), uint64_t medeleg, uint64_t mideleg)
{
  vm_pmp_all();
  CSRW(mscratch, (uint64_t)(uintptr_t)&vm_m_stack[512]);
  CSRW(mtvec, (uint64_t)(uintptr_t)vm_m_entry);
  CSRW(sscratch, (uint64_t)(uintptr_t)&vm_s_stack[1024]);
  CSRW(stvec, (uint64_t)(uintptr_t)vm_s_entry);
  CSRW(medeleg, medeleg);
  CSRW(mideleg, mideleg);
  CSRW(satp, 0);
  elm_fp_enable();
  CSRC(mstatus, MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_SUM | MSTATUS_MXR);
  CSRS(mstatus, MSTATUS_MPP_S);
  CSRW(mepc, (uint64_t)(uintptr_t)s_main);
  __asm__ volatile("mret" ::: "memory");
  __builtin_unreachable();
}

#endif
