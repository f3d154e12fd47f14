// Sv39 smoke test: machine mode builds a three-level page table (a 1 GiB identity gigapage over
// RAM at 0x8000_0000 for code, data and stack, and 4 KiB pages at VA 0x4000_1000 (read and
// write) and 0x4000_3000 (read only), both mapping one data page; VA 0x4000_2000 is left
// invalid), grants S mode all memory through PMP entry 0, delegates load and store page faults,
// writes satp (Sv39, ASID 1) and enters S mode. S mode stores and loads through the 4 KiB page,
// reads the same data through the read-only alias, takes a load page fault and a store page
// fault in its own handler (stval = the address) and returns to machine mode with ECALL, where
// the results are checked. Every leaf has A and D set, so the result does not depend on
// hardware A/D update. The data page is reached only through the two 4 KiB mappings (the
// memory scoreboard keys its image by the trace's virtual addresses).
#include "elm_test.h"

  .option norvc

  .equ PTE_V, 0x01
  .equ PTE_RW_AD, 0xc7  // V R W A D
  .equ PTE_RWX_AD, 0xcf  // V R W X A D
  .equ PTE_R_A, 0x43  // V R A
  .equ VA_PAGE_RW, 0x40001000
  .equ VA_PAGE_BAD, 0x40002000
  .equ VA_PAGE_RO, 0x40003000

  TEST_BEGIN
  SET_MTVEC m_handler
  // PMP entry 0: NAPOT over all memory, R W X (S and U mode have no access otherwise).
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  // Page tables (zero-filled in .data).
  la s0, pt_root
  la s1, pt_l1
  la s2, pt_l0
  la s3, data_page
  // root[1] -> pt_l1 (VA 0x4000_0000 .. 0x7fff_ffff)
  srli t0, s1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 8(s0)
  // root[2]: gigapage VA 0x8000_0000 -> PA 0x8000_0000
  li t0, (0x80000 << 10) | PTE_RWX_AD
  sd t0, 16(s0)
  // pt_l1[0] -> pt_l0
  srli t0, s2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(s1)
  // pt_l0[1]: VA 0x4000_1000 -> data_page, read and write
  srli t1, s3, 12
  slli t1, t1, 10
  ori t0, t1, PTE_RW_AD
  sd t0, 8(s2)
  // pt_l0[3]: VA 0x4000_3000 -> data_page, read only
  ori t0, t1, PTE_R_A
  sd t0, 24(s2)

  // satp: Sv39, ASID 1, root table.
  srli t0, s0, 12
  li t1, (8 << 60) | (1 << 44)
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  // Load and store page faults go to S mode.
  li t0, (1 << 13) | (1 << 15)
  csrw medeleg, t0
  la t0, s_handler
  csrw stvec, t0
  // MRET to S mode at s_entry.
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  la t0, s_entry
  csrw mepc, t0
  li s8, 0
  li s9, 0
  li s10, 0
  li s11, 0
  mret

  // ---- Supervisor mode ----
s_entry:
  li s4, VA_PAGE_RW
  li t0, 0x1122334455667788
  sd t0, 0(s4)
  li t1, 0x0a0b0c0d
  li s7, VA_PAGE_RW + 0xffc
  sw t1, 0(s7)  // last word of the page
  ld a1, 0(s4)
  lwu a2, 0(s7)
  li s5, VA_PAGE_RO
  ld a4, 0(s5)  // and through the read-only alias
  li s6, VA_PAGE_BAD
fault_ld:
  ld a5, 0(s6)  // load page fault (V = 0)
  mv a6, s8
  mv a7, s10
fault_st:
  sd t0, 8(s5)  // store page fault (no W)
  ecall

  // S-mode trap handler: records scause, sepc and stval, skips the instruction.
  .align 2
s_handler:
  csrr s8, scause
  csrr s9, sepc
  csrr s10, stval
  addi s11, s11, 1
  addi t2, s9, 4
  csrw sepc, t2
  sret

  // ---- Machine mode: checks after the ECALL from S mode ----
  .align 2
m_handler:
  csrr t2, mcause
  li t3, 9  // ECALL from S mode
  bne t2, t3, 90f
  csrw satp, zero
  sfence.vma
  CHECK a1, 0x1122334455667788, 1
  CHECK a2, 0x0a0b0c0d, 2
  CHECK a4, 0x1122334455667788, 4
  CHECK a6, 13, 5  // load page fault
  CHECK a7, VA_PAGE_BAD, 6
  CHECK s8, 15, 7  // store page fault
  CHECK s10, VA_PAGE_RO + 8, 8
  la t4, fault_st
  bne s9, t4, 91f
  CHECK s11, 2, 9
  TEST_PASS
90:
  TEST_FAIL 20
91:
  TEST_FAIL 21

  .data
  .align 12
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
data_page:
  .zero 4096
