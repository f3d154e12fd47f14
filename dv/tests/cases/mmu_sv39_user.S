// Sv39 with a user process in two address spaces. Machine mode builds two page tables (ASID 1
// and ASID 2) that share a 1 GiB identity gigapage for the supervisor (code, data, stack) and
// a user code page at VA 0xc001_0000, and map the user data page VA 0x4002_0000 to page_a
// (ASID 1) or page_b (ASID 2); VA 0x4004_0000 is a supervisor execute-only alias of page_a and
// VA 0xc003_0000 is unmapped. (User code sits above 0x8000_0000 because the reference trace
// skips Spike's boot ROM by its addresses; user data below it, outside the RAM range that the
// memory scoreboard checks by virtual address, since page_a and page_b are aliases.) It delegates U-mode ECALL and the page faults and enters S mode.
// S mode: a load from the user page faults with SUM = 0 and reads page_a with SUM = 1; a load
// from the execute-only page faults with MXR = 0 and reads with MXR = 1; then the user process
// runs in ASID 1 and in ASID 2 (satp switched without SFENCE.VMA): each time it loads its data
// page, jumps to the unmapped page (instruction page fault, resumed by the S handler) and
// returns with ECALL. Back in machine mode, a load with MPRV = 1 (MPP = S) and SUM = 1 is
// translated through ASID 2. Every value is checked here, and the trace against Spike.
// Every leaf has A and D set, so the result does not depend on hardware A/D update.
#include "elm_test.h"

  .option norvc

  .equ PTE_V, 0x01
  .equ PTE_RWX_AD, 0xcf  // V R W X A D (supervisor)
  .equ PTE_URX_A, 0x5b  // V R X U A
  .equ PTE_URW_AD, 0xd7  // V R W U A D
  .equ PTE_X_A, 0x49  // V X A (supervisor, execute only)
  .equ VA_UCODE, 0xc0010000
  .equ VA_UDATA, 0x40020000
  .equ VA_UNMAPPED, 0xc0030000
  .equ VA_XONLY, 0x40040000
  .equ SSTATUS_SPP, 0x100
  .equ SSTATUS_SUM, 0x40000
  .equ SSTATUS_MXR, 0x80000

// Page-table builder: root -> l1 -> l0 with the shared entries; data = the user data page.
  .macro BUILD_PT root, l1, l0, data
  la t1, \root
  la t2, \l1
  la t3, \l0
  srli t0, t2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 8(t1)  // root[1] -> l1 (VA 0x4000_0000 .. 0x7fff_ffff)
  li t0, (0x80000 << 10) | PTE_RWX_AD
  sd t0, 16(t1)  // root[2]: gigapage VA 0x8000_0000 -> PA 0x8000_0000
  srli t0, t3, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(t2)  // l1[0] -> l0
  la t0, l1_u
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 24(t1)  // root[3] -> l1_u (VA 0xc000_0000 .. 0xffff_ffff, shared)
  la t0, \data
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_URW_AD
  sd t0, 32 * 8(t3)  // l0[32]: VA 0x4002_0000, user data
  la t0, page_a
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_X_A
  sd t0, 64 * 8(t3)  // l0[64]: VA 0x4004_0000, execute only
  .endm

  TEST_BEGIN
  SET_MTVEC m_handler
  // PMP entry 0: NAPOT over all memory, R W X.
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  BUILD_PT root_a, l1_a, l0_a, page_a
  BUILD_PT root_b, l1_b, l0_b, page_b
  // l1_u[0] -> l0_u; l0_u[16]: VA 0xc001_0000, user code (both address spaces).
  la t1, l1_u
  la t2, l0_u
  srli t0, t2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(t1)
  la t0, ucode_page
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_URX_A
  sd t0, 16 * 8(t2)
  // U-mode ECALL (8), instruction (12), load (13) and store (15) page faults go to S mode.
  li t0, (1 << 8) | (1 << 12) | (1 << 13) | (1 << 15)
  csrw medeleg, t0
  la t0, s_trap
  csrw stvec, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  li s8, 0
  li s9, 0
  li s10, 0
  li s11, 0
  mret

  // ---- Supervisor mode ----
s_main:
  la t1, root_a
  srli t1, t1, 12
  li t0, (8 << 60) | (1 << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  // SUM: a supervisor load from a user page faults unless SUM = 1.
  li t0, SSTATUS_SUM
  csrc sstatus, t0
  li s4, VA_UDATA
  ld a1, 0(s4)  // load page fault
  mv a3, s8
  mv a4, s10
  csrs sstatus, t0
  ld a1, 0(s4)  // page_a
  csrc sstatus, t0
  // MXR: a load from an execute-only page faults unless MXR = 1.
  li s3, VA_XONLY
  ld a5, 0(s3)  // load page fault
  mv a6, s10
  li t0, SSTATUS_MXR
  csrs sstatus, t0
  ld a5, 0(s3)  // page_a
  csrc sstatus, t0
  // The user process in ASID 1.
  la t0, ucode_resume
  la t1, ucode_page
  sub t0, t0, t1
  li s7, VA_UCODE
  add s7, s7, t0
  la s5, s_ret1
  li t0, SSTATUS_SPP
  csrc sstatus, t0
  li t0, VA_UCODE
  csrw sepc, t0
  sret
s_ret1:
  mv s1, a2
  mv s2, s9
  mv s0, s6
  // The user process in ASID 2 (a new ASID: no fence needed).
  la t1, root_b
  srli t1, t1, 12
  li t0, (8 << 60) | (2 << 44)
  or t0, t0, t1
  csrw satp, t0
  li s9, 0
  li s6, 0
  la s5, s_ret2
  li t0, SSTATUS_SPP
  csrc sstatus, t0
  li t0, VA_UCODE
  csrw sepc, t0
  sret
s_ret2:
  mv a7, a2
  ecall  // to machine mode

  // S-mode trap handler. U-mode ECALL: continue the kernel at s5. Instruction page fault:
  // record cause (s9) and tval (s6), resume the user process at s7. Load/store page fault:
  // record cause (s8) and tval (s10), count (s11) and skip the instruction.
  .align 2
s_trap:
  csrr t5, scause
  li t4, 8
  beq t5, t4, 1f
  li t4, 12
  beq t5, t4, 2f
  mv s8, t5
  csrr s10, stval
  addi s11, s11, 1
  csrr t4, sepc
  addi t4, t4, 4
  csrw sepc, t4
  sret
1:
  jr s5
2:
  mv s9, t5
  csrr s6, stval
  csrw sepc, s7
  sret

  // ---- Machine mode: MPRV load, then the checks ----
  .align 2
m_handler:
  csrr t2, mcause
  li t3, 9  // ECALL from S mode
  bne t2, t3, 90f
  // MPP = S (set by the trap); loads use S-mode translation through ASID 2.
  li t0, (1 << 17) | (1 << 18)  // MPRV, SUM
  csrs mstatus, t0
  li t1, VA_UDATA
  ld t6, 0(t1)
  csrc mstatus, t0
  mv s3, t6
  csrw satp, zero
  sfence.vma
  CHECK a3, 13, 1  // SUM = 0: load page fault
  CHECK a4, VA_UDATA, 2
  CHECK a1, 0x1111111111111111, 3
  CHECK a6, VA_XONLY, 4  // MXR = 0: load page fault
  CHECK a5, 0x1111111111111111, 5
  CHECK s1, 0x1111111111111111, 6  // user load in ASID 1
  CHECK s2, 12, 7  // user fetch from the unmapped page
  CHECK s0, VA_UNMAPPED, 8
  CHECK a7, 0x2222222222222222, 9  // user load in ASID 2
  CHECK s9, 12, 10
  CHECK s6, VA_UNMAPPED, 11
  CHECK s3, 0x2222222222222222, 12  // MPRV load
  CHECK s11, 2, 13
  TEST_PASS
90:
  TEST_FAIL 20

  // ---- User code (position independent), mapped at VA 0xc001_0000 ----
  .text
  .align 12
ucode_page:
  li a0, VA_UDATA
  ld a2, 0(a0)
  li t0, VA_UNMAPPED
  jr t0  // instruction page fault; the S handler resumes at ucode_resume
ucode_resume:
  ecall
  .align 12

  .data
  .align 12
root_a:
  .zero 4096
l1_a:
  .zero 4096
l0_a:
  .zero 4096
root_b:
  .zero 4096
l1_b:
  .zero 4096
l0_b:
  .zero 4096
l1_u:
  .zero 4096
l0_u:
  .zero 4096
page_a:
  .dword 0x1111111111111111
  .zero 4088
page_b:
  .dword 0x2222222222222222
  .zero 4088
