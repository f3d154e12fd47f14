// A small S-mode kernel with three Sv39 user processes.
// M mode (elm_vm.h) grants all memory through PMP, delegates page faults, illegal instruction,
// ECALL from U and the S-level software and timer interrupts, forwards access faults, and
// enters the kernel. The kernel builds one page table per process: global kernel mappings (a
// 1 GiB page and the HTIF page), the program image at PA + USER_DELTA (4 KiB pages, U, R, X),
// per-process 4 KiB pages (information page, stack), a page shared by all processes, a 2 MiB
// page per process, and for process 1 a 1 GiB alias of the image. Processes 1 and 2 run under
// ASIDs 1 and 2 and switch satp without SFENCE.VMA at every system call (distinct ASIDs);
// process 3 reuses the ASID of the first process that exits, after SFENCE.VMA with that ASID.
// The user code (user_main, the same for all) checks its private 2 MiB page across switches,
// runs AMOs and an LR/SC loop on the shared page, FP arithmetic with a value live in fs0
// across a switch (the kernel saves the FP state), and takes: load, store and instruction page
// faults on unmapped pages (the kernel maps a page and the access is retried), a store page
// fault on a read-only page (copied to a writable frame), a load page fault on a kernel page,
// two illegal instructions, a load access fault (taken in M mode and forwarded), and a timer
// interrupt that preempts it. Each trap is recorded in the process's information page, which
// the process checks; the kernel checks the shared results after the last exit.
#define VM_POOL_PAGES 56
#include "elm_vm.h"

#define USER_DELTA 0x100000000ull  // image window: VA = PA + USER_DELTA
#define DATA_VA 0x100000000ull     // information page: pid, cause, tval, traps, epc
#define STACK_VA 0x100001000ull    // two stack pages
#define STACK_TOP 0x100003000ull
#define SHARED_VA 0x100004000ull   // shared by every process
#define DEMAND_LD_VA 0x100005000ull
#define DEMAND_ST_VA 0x100006000ull
#define RO_VA 0x100007000ull       // read-only until the first store
#define CODE_VA 0x100008000ull     // code page installed on the first fetch
#define ACCESS_VA 0x100009000ull   // mapped to an address where no memory answers
#define MEGA_VA 0x100200000ull     // 2 MiB page per process
#define GIGA_VA 0x200000000ull     // 1 GiB alias of the image (process 1)
#define PA_NONE 0x30000000ull
#define PA_MEGA0 0x80400000ull     // 2 MiB frames: PA_MEGA0 + pid * MEGA_SIZE
#define KERNEL_PAGE 0x80000000ull  // a kernel address (no U)

#define SYS_EXIT 0
#define SYS_YIELD 1
#define SYS_TIMER 2

#define INFO_PID 0
#define INFO_CAUSE 1
#define INFO_TVAL 2
#define INFO_TRAPS 3
#define INFO_EPC 4
#define USER_TRAPS 8  // faults each process takes (ECALLs and interrupts not counted)
#define AMO_ROUNDS 4
#define NPROC 3

// ---------------------------------------------------------------------------------------------
// User code (runs in U mode through the image window; uses only its own VAs and .rodata)
// ---------------------------------------------------------------------------------------------
#define U_INFO ((volatile uint64_t *)DATA_VA)
#define U_SHARED ((volatile uint64_t *)SHARED_VA)

static inline uint64_t u_syscall(uint64_t n, uint64_t arg)
{
  register uint64_t a0 __asm__("a0") = arg;
  register uint64_t a7 __asm__("a7") = n;
  __asm__ volatile("ecall" : "+r"(a0) : "r"(a7) : "memory");
  return a0;
}

#define U_CHECK(cond, code)                                    \
  do {                                                         \
    if (!(cond)) {                                             \
      u_syscall(SYS_EXIT, (U_INFO[INFO_PID] << 8) | (code));   \
    }                                                          \
  } while (0)

// The last trap recorded by the kernel must be cause at tval, and the trap count traps.
#define U_CHECK_TRAP(cause, tval, traps, code)                                           \
  U_CHECK(U_INFO[INFO_CAUSE] == (cause) && U_INFO[INFO_TVAL] == (tval) &&                \
              U_INFO[INFO_TRAPS] == (traps),                                             \
          code)

static const uint64_t user_const = 0x5eed5eed12345678ull;
static const double fp_scale = 2.5;
static const double fp_bias = 0.25;

static void user_main(void)
{
  uint64_t pid = U_INFO[INFO_PID];
  volatile uint64_t *mega = (volatile uint64_t *)MEGA_VA;
  uint64_t traps = 0;

  // Private 2 MiB page: same VA in every process, another frame each.
  mega[0] = pid * 0x1111;
  mega[0x1ff000 / 8] = ~pid;
  u_syscall(SYS_YIELD, 0);
  U_CHECK(mega[0] == pid * 0x1111 && mega[0x1ff000 / 8] == ~pid, 1);
  U_CHECK(U_INFO[INFO_PID] == pid, 2);

  // AMOs on the shared page: add, swap on a private slot, OR, max, LR/SC increments.
  for (int i = 0; i < AMO_ROUNDS; i++) {
    __atomic_fetch_add(&U_SHARED[0], pid, __ATOMIC_RELAXED);
  }
  uint64_t old = __atomic_exchange_n(&U_SHARED[1 + pid], pid * 7, __ATOMIC_ACQ_REL);
  U_CHECK(old == 0, 3);
  old = __atomic_exchange_n(&U_SHARED[1 + pid], 5, __ATOMIC_ACQ_REL);
  U_CHECK(old == pid * 7, 4);
  u_syscall(SYS_YIELD, 0);
  U_CHECK(U_SHARED[1 + pid] == 5, 5);
  uint32_t bits;
  __asm__ volatile("amoor.w %0, %2, (%1)"
                   : "=r"(bits)
                   : "r"(&U_SHARED[10]), "r"(1u << pid)
                   : "memory");
  U_CHECK(!(bits & (1u << pid)), 6);
  uint64_t prev;
  __asm__ volatile("amomax.d %0, %2, (%1)" : "=r"(prev) : "r"(&U_SHARED[9]), "r"(pid) : "memory");
  for (int i = 0; i < AMO_ROUNDS; i++) {
    uint64_t tmp;
    uint64_t fail;
    __asm__ volatile(
        "1: lr.d.aq %0, (%2)\n"
        "   addi %0, %0, 1\n"
        "   sc.d.rl %1, %0, (%2)\n"
        "   bnez %1, 1b\n"
        : "=&r"(tmp), "=&r"(fail)
        : "r"(&U_SHARED[8])
        : "memory");
  }

  // FP: (pid * 2.5 + 0.25) * 4 = 10 * pid + 1, with the product live in fs0 across a switch.
  register double prod __asm__("fs0");
  double x;
  __asm__ volatile("fcvt.d.l %0, %1" : "=f"(x) : "r"(pid));
  __asm__ volatile("fmul.d %0, %1, %2" : "=f"(prod) : "f"(x), "f"(fp_scale));
  {
    register uint64_t a0 __asm__("a0") = 0;
    register uint64_t a7 __asm__("a7") = SYS_YIELD;
    __asm__ volatile("ecall" : "+r"(a0), "+f"(prod) : "r"(a7) : "memory");
  }
  double sum;
  double four;
  int64_t r;
  __asm__ volatile("fadd.d %0, %1, %2" : "=f"(sum) : "f"(prod), "f"(fp_bias));
  __asm__ volatile("fcvt.d.l %0, %1" : "=f"(four) : "r"(4l));
  __asm__ volatile("fmul.d %0, %0, %1" : "+f"(sum) : "f"(four));
  __asm__ volatile("fcvt.l.d %0, %1, rtz" : "=r"(r) : "f"(sum));
  U_CHECK(r == (int64_t)(10 * pid + 1), 7);
  float s;
  double back;
  __asm__ volatile("fcvt.s.d %0, %1" : "=f"(s) : "f"(sum));
  __asm__ volatile("fcvt.d.s %0, %1" : "=f"(back) : "f"(s));
  __asm__ volatile("fcvt.l.d %0, %1, rtz" : "=r"(r) : "f"(back));
  U_CHECK(r == (int64_t)(10 * pid + 1), 8);

  // Load page fault on an unmapped page: the kernel maps a frame holding 0xd000 + pid.
  U_CHECK(*(volatile uint64_t *)DEMAND_LD_VA == 0xd000 + pid, 9);
  U_CHECK_TRAP(CAUSE_LOAD_PAGE, DEMAND_LD_VA, ++traps, 10);
  // Store page fault on an unmapped page: mapped writable, the store retried.
  *(volatile uint64_t *)(DEMAND_ST_VA + 8) = pid + 0x50;
  U_CHECK_TRAP(CAUSE_STORE_PAGE, DEMAND_ST_VA + 8, ++traps, 11);
  U_CHECK(*(volatile uint64_t *)(DEMAND_ST_VA + 8) == pid + 0x50, 12);
  // Store page fault on a read-only page: the kernel copies it into a writable frame.
  U_CHECK(*(volatile uint64_t *)RO_VA == 0x0700 + pid, 13);
  U_CHECK(U_INFO[INFO_TRAPS] == traps, 14);
  *(volatile uint64_t *)(RO_VA + 16) = 0x77;
  U_CHECK_TRAP(CAUSE_STORE_PAGE, RO_VA + 16, ++traps, 15);
  U_CHECK(*(volatile uint64_t *)RO_VA == 0x0700 + pid, 16);
  U_CHECK(*(volatile uint64_t *)(RO_VA + 16) == 0x77, 17);
  // Instruction page fault: the kernel installs "a0 = 100 + pid; ret".
  uint64_t got = ((uint64_t(*)(void))CODE_VA)();
  U_CHECK(got == 100 + pid, 18);
  U_CHECK_TRAP(CAUSE_FETCH_PAGE, CODE_VA, ++traps, 19);

  // Illegal instructions in U mode: an M-mode CSR read and SRET (skipped by the kernel).
  uint64_t v = 0x1234;
  __asm__ volatile(".option push\n.option norvc\ncsrr %0, mstatus\n.option pop"
                   : "+r"(v)::"memory");
  U_CHECK(v == 0x1234 && U_INFO[INFO_CAUSE] == CAUSE_ILLEGAL, 20);
  U_CHECK(U_INFO[INFO_TRAPS] == ++traps, 21);
  __asm__ volatile(".option push\n.option norvc\nsret\n.option pop" ::: "memory");
  U_CHECK(U_INFO[INFO_CAUSE] == CAUSE_ILLEGAL && U_INFO[INFO_TRAPS] == ++traps, 22);
  // Load access fault (no memory behind the page): M mode forwards it, the kernel skips it.
  v = 0x4321;
  __asm__ volatile(".option push\n.option norvc\nld %0, 8(%1)\n.option pop"
                   : "+r"(v)
                   : "r"(ACCESS_VA)
                   : "memory");
  U_CHECK(v == 0x4321, 23);
  U_CHECK_TRAP(CAUSE_LOAD_ACCESS, ACCESS_VA + 8, ++traps, 24);
  // A kernel page (no U): load page fault, skipped.
  __asm__ volatile(".option push\n.option norvc\nld %0, 0(%1)\n.option pop"
                   : "+r"(v)
                   : "r"(KERNEL_PAGE)
                   : "memory");
  U_CHECK(v == 0x4321, 25);
  U_CHECK_TRAP(CAUSE_LOAD_PAGE, KERNEL_PAGE, ++traps, 26);

  // Timer: the kernel raises the S timer interrupt, which preempts this process.
  u_syscall(SYS_TIMER, 0);
  U_CHECK(mega[0] == pid * 0x1111, 27);

  // 1 GiB alias of the image (process 1): the constant read both ways.
  if (pid == 1) {
    uint64_t pa = (uint64_t)(uintptr_t)&user_const - USER_DELTA;
    U_CHECK(*(volatile uint64_t *)(GIGA_VA + (pa - 0x80000000ull)) == user_const, 28);
    U_CHECK(user_const == 0x5eed5eed12345678ull, 29);
  }
  U_CHECK(U_INFO[INFO_TRAPS] == USER_TRAPS && traps == USER_TRAPS, 30);
  u_syscall(SYS_EXIT, 0);
}

// ---------------------------------------------------------------------------------------------
// Kernel
// ---------------------------------------------------------------------------------------------
__asm__(
    ".pushsection .text\n"
    ".align 2\n"
    "fp_save:\n"
    ".irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15\n"
    "  fsd f\\r, (8 * \\r)(a0)\n"
    ".endr\n"
    ".irp r, 16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31\n"
    "  fsd f\\r, (8 * \\r)(a0)\n"
    ".endr\n"
    "  frcsr t0\n"
    "  sd t0, 256(a0)\n"
    "  ret\n"
    "fp_restore:\n"
    ".irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15\n"
    "  fld f\\r, (8 * \\r)(a0)\n"
    ".endr\n"
    ".irp r, 16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31\n"
    "  fld f\\r, (8 * \\r)(a0)\n"
    ".endr\n"
    "  ld t0, 256(a0)\n"
    "  fscsr t0\n"
    "  ret\n"
    ".popsection\n");
extern void fp_save(uint64_t *buf);
extern void fp_restore(uint64_t *buf);

struct proc {
  uint64_t regs[32];
  uint64_t fregs[33];
  uint64_t epc;
  uint64_t satp;
  uint64_t asid;
  uint64_t *root;
  uint64_t *info;  // information page (physical address, seen through the kernel mapping)
  int alive;
};

static struct proc procs[NPROC];
static int cur;
static int started;
static int exited;
static uint64_t *shared;
static uint64_t ticks;
static uint64_t switches;

static uint64_t pa_of(void *p)
{
  return (uint64_t)(uintptr_t)p;
}

// Build process i (pid i + 1) under asid.
static void proc_create(int i, uint64_t asid)
{
  struct proc *p = &procs[i];
  uint64_t pid = (uint64_t)i + 1;
  uint64_t *root = vm_alloc();
  vm_map_kernel(root);
  for (uint64_t pa = (uint64_t)(uintptr_t)_start & ~(PAGE_SIZE - 1);
       pa < (uint64_t)(uintptr_t)__bss_start; pa += PAGE_SIZE) {
    vm_map(root, pa + USER_DELTA, pa, 0, PTE_U | PTE_R | PTE_X | PTE_A);
  }
  p->info = vm_alloc();
  p->info[INFO_PID] = pid;
  vm_map(root, DATA_VA, pa_of(p->info), 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, STACK_VA, pa_of(vm_alloc()), 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, STACK_VA + PAGE_SIZE, pa_of(vm_alloc()), 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, SHARED_VA, pa_of(shared), 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  uint64_t *ro = vm_alloc();
  ro[0] = 0x0700 + pid;
  vm_map(root, RO_VA, pa_of(ro), 0, PTE_U | PTE_R | PTE_A);
  vm_map(root, ACCESS_VA, PA_NONE, 0, PTE_U | PTE_R | PTE_W | PTE_AD);
  vm_map(root, MEGA_VA, PA_MEGA0 + pid * MEGA_SIZE, 1, PTE_U | PTE_R | PTE_W | PTE_AD);
  if (pid == 1) {
    vm_map(root, GIGA_VA, 0x80000000ull, 2, PTE_U | PTE_R | PTE_A);
  }
  for (int r = 0; r < 32; r++) {
    p->regs[r] = 0;
  }
  for (int r = 0; r < 33; r++) {
    p->fregs[r] = 0;
  }
  p->regs[REG_SP] = STACK_TOP;
  p->epc = (uint64_t)(uintptr_t)user_main + USER_DELTA;
  p->asid = asid;
  p->root = root;
  p->satp = VM_SATP(asid, root);
  p->alive = 1;
  started++;
}

static void save(uint64_t *regs)
{
  struct proc *p = &procs[cur];
  for (int r = 1; r < 32; r++) {
    p->regs[r] = regs[r];
  }
  p->epc = CSRR(sepc);
  fp_save(p->fregs);
}

// Continue process i at its saved state: the trap exit restores the frame.
static void resume(uint64_t *regs, int i)
{
  struct proc *p = &procs[i];
  if (i != cur) {
    switches++;
  }
  cur = i;
  for (int r = 1; r < 32; r++) {
    regs[r] = p->regs[r];
  }
  CSRW(sepc, p->epc);
  CSRW(satp, p->satp);
  fp_restore(p->fregs);
}

// The next live process after cur (cur itself if it is the only one).
static int next_proc(void)
{
  for (int k = 1; k <= NPROC; k++) {
    int i = (cur + k) % NPROC;
    if (procs[i].alive) {
      return i;
    }
  }
  return -1;
}

static void final_checks(void)
{
  vm_check(shared[0] == AMO_ROUNDS * (1 + 2 + 3), 0x601);
  vm_check(shared[8] == AMO_ROUNDS * NPROC, 0x602);
  vm_check(shared[9] == 3, 0x603);
  vm_check((uint32_t)shared[10] == 0xe, 0x604);
  vm_check(shared[2] == 5 && shared[3] == 5 && shared[4] == 5, 0x605);
  vm_check(ticks == NPROC && vm_m_forwarded == NPROC, 0x606);
  vm_check(switches >= 2 * NPROC, 0x607);
  vm_s_exit(0);
}

static void sys_exit(uint64_t *regs)
{
  struct proc *p = &procs[cur];
  if (regs[REG_A0] != 0) {
    vm_s_exit(regs[REG_A0]);
  }
  // Read the trap count through the process's own mapping (SUM: S access to a U page).
  CSRS(sstatus, MSTATUS_SUM);
  uint64_t traps = *(volatile uint64_t *)(DATA_VA + 8 * INFO_TRAPS);
  CSRC(sstatus, MSTATUS_SUM);
  vm_check(traps == USER_TRAPS && p->info[INFO_TRAPS] == USER_TRAPS, 0x610);
  p->alive = 0;
  exited++;
  if (started < NPROC) {
    // Process 3 reuses the ASID just freed: translations cached under it must go.
    proc_create(started, p->asid);
    vm_sfence_asid(p->asid);
  }
  int n = next_proc();
  if (n < 0) {
    final_checks();
  }
  resume(regs, n);
}

static void record(struct proc *p, uint64_t cause, uint64_t epc, uint64_t tval)
{
  p->info[INFO_CAUSE] = cause;
  p->info[INFO_TVAL] = tval;
  p->info[INFO_EPC] = epc;
  p->info[INFO_TRAPS]++;
}

static void page_fault(uint64_t cause, uint64_t epc, uint64_t tval)
{
  struct proc *p = &procs[cur];
  uint64_t page = tval & ~(PAGE_SIZE - 1);
  uint64_t pid = (uint64_t)cur + 1;
  uint64_t *pte = vm_pte(p->root, page, 0);
  record(p, cause, epc, tval);
  if (cause == CAUSE_LOAD_PAGE && page == DEMAND_LD_VA && !(*pte & PTE_V)) {
    uint64_t *f = vm_alloc();
    f[0] = 0xd000 + pid;
    *pte = vm_leaf(pa_of(f), PTE_U | PTE_R | PTE_A);
  } else if (cause == CAUSE_STORE_PAGE && page == DEMAND_ST_VA && !(*pte & PTE_V)) {
    *pte = vm_leaf(pa_of(vm_alloc()), PTE_U | PTE_R | PTE_W | PTE_AD);
  } else if (cause == CAUSE_STORE_PAGE && page == RO_VA && !(*pte & PTE_W)) {
    uint64_t *old = (uint64_t *)(uintptr_t)((*pte >> PTE_PPN_SHIFT) << 12);
    uint64_t *f = vm_alloc();
    for (int i = 0; i < 512; i++) {
      f[i] = old[i];
    }
    *pte = vm_leaf(pa_of(f), PTE_U | PTE_R | PTE_W | PTE_AD);
  } else if (cause == CAUSE_FETCH_PAGE && tval == CODE_VA && !(*pte & PTE_V)) {
    uint64_t *f = vm_alloc();
    vm_code_page(f, (unsigned)(100 + pid));
    *pte = vm_leaf(pa_of(f), PTE_U | PTE_R | PTE_X | PTE_A);
  } else if (cause != CAUSE_FETCH_PAGE) {
    CSRW(sepc, epc + 4);  // the user code's probe instructions are 4 bytes
    return;
  } else {
    vm_s_exit(0x620);
  }
  vm_sfence_va_asid(page, p->asid);
}

static void vm_s_hook(uint64_t *regs, uint64_t cause, uint64_t epc, uint64_t tval)
{
  struct proc *p = &procs[cur];
  vm_check(!(CSRR(sstatus) & MSTATUS_SPP), 0x630);  // the kernel itself takes no trap
  if (cause == (CAUSE_INTERRUPT | IRQ_STI)) {
    vm_sbi(SBI_CLEAR_STIP, 0);
    CSRC(sie, MIP_STIP);
    ticks++;
    save(regs);
    resume(regs, next_proc());
    return;
  }
  switch (cause) {
    case CAUSE_ECALL_U:
      vm_check(tval == 0, 0x631);
      CSRW(sepc, epc + 4);
      if (regs[REG_A7] == SYS_EXIT) {
        sys_exit(regs);
      } else if (regs[REG_A7] == SYS_YIELD) {
        save(regs);
        resume(regs, next_proc());
      } else if (regs[REG_A7] == SYS_TIMER) {
        CSRS(sie, MIP_STIP);
        vm_sbi(SBI_SET_STIP, 0);
      } else {
        vm_s_exit(0x632);
      }
      break;
    case CAUSE_LOAD_PAGE:
    case CAUSE_STORE_PAGE:
    case CAUSE_FETCH_PAGE:
      page_fault(cause, epc, tval);
      break;
    case CAUSE_ILLEGAL:
    case CAUSE_LOAD_ACCESS:
      record(p, cause, epc, tval);
      CSRW(sepc, epc + 4);
      break;
    default:
      vm_s_exit(0x700 + (cause & 0xff));
  }
}

static void s_main(void)
{
  vm_check(pa_of(_stack_top) <= PA_MEGA0, 0x640);
  shared = vm_alloc();
  proc_create(0, 1);
  proc_create(1, 2);
  // First entry: process 1 from a frame on the trap stack, SRET to U mode.
  uint64_t *frame = &vm_s_stack[1024 - 32];
  for (int r = 0; r < 32; r++) {
    frame[r] = procs[0].regs[r];
  }
  cur = 0;
  CSRW(satp, procs[0].satp);
  vm_sfence_all();
  CSRW(sepc, procs[0].epc);
  CSRC(sstatus, MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE);
  vm_s_enter_frame(frame);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
