// Fetch PMP and fetch permission at instruction granularity (privileged specification,
// "Physical Memory Protection" and "Sv39"): every instruction is checked on its own bytes, not
// on the fetch window it comes in. S-mode code runs from machine mode by MRET; every trap goes
// to the M-mode handler, which records mcause, mepc and mtval and resumes at s7.
//
// PMP part (translation off): TOR regions make three 64-byte holes without X in one page, each
// starting 8 bytes into a 16- and a 32-byte fetch window. 1: a jump from the allowed side into
// a hole; 2: straight-line code up to the first hole, falling into it; 3: compressed
// instructions ending at the second hole, falling into it; 4: a 32-bit instruction whose second
// half lies in the third hole. Sv39 part: two code pages mapped at the end of a page whose next
// page is 5: readable but not executable, or 6: not mapped; the first ends in compressed
// instructions that fall into the next page, the second in a 32-bit instruction across the
// page boundary. Expected: the instructions before the boundary retire (a1 counts them), the
// fault is an access fault (1) or an instruction page fault (12), mepc is the first address of
// the faulting instruction and mtval the first address of its part that is not allowed.
#include "elm_test.h"

#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define PMP_TOR_RWX 0x0f
#define PMP_TOR_RW 0x0b
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_X 0x08
#define PTE_A 0x40
#define VA_BASE 0x100000000
#define PAGE 0x1000

  // Enter S mode at entry with a1 = 0; the handler comes back at cont.
  .macro RUN_S entry, cont
  la s7, \cont
  la t0, \entry
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li a1, 0
  mret
  .endm

  // Same for a virtual entry address.
  .macro RUN_S_VA va, cont
  la s7, \cont
  li t0, \va
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li a1, 0
  mret
  .endm

  // s9 (mepc) and s10 (mtval) against addresses held in t1 and t2.
  .macro CHECK_EPC_TVAL code
  beq s9, t1, .Lepc_ok\@
  TEST_FAIL \code
.Lepc_ok\@:
  beq s10, t2, .Ltval_ok\@
  TEST_FAIL (\code + 1)
.Ltval_ok\@:
  .endm

  // Page-table entry of a physical address in t0 with flags into t0.
  .macro PTE_OF flags
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, \flags
  .endm

  TEST_BEGIN
  .option push
  .option norvc
  SET_MTVEC handler

  // ---- PMP regions: RWX below each hole, RW (no X) in the three holes, RWX above ----
  la t0, pmp_page + 0x048
  srli t0, t0, 2
  csrw pmpaddr0, t0
  la t0, pmp_page + 0x088
  srli t0, t0, 2
  csrw pmpaddr1, t0
  la t0, pmp_page + 0x128
  srli t0, t0, 2
  csrw pmpaddr2, t0
  la t0, pmp_page + 0x168
  srli t0, t0, 2
  csrw pmpaddr3, t0
  la t0, pmp_page + 0x1a8
  srli t0, t0, 2
  csrw pmpaddr4, t0
  la t0, pmp_page + 0x1e8
  srli t0, t0, 2
  csrw pmpaddr5, t0
  li t0, -1
  srli t0, t0, 10
  csrw pmpaddr6, t0
  li t0, 0x000f0b0f0b0f0b0f
  csrw pmpcfg0, t0

  // 1: jump into the first hole: fault at the target.
  RUN_S pmp_jump, 1f
1:
  CHECK s8, 1, 10
  la t1, pmp_page + 0x050
  mv t2, t1
  CHECK_EPC_TVAL 11
  CHECK a1, 1, 13

  // 2: fourteen instructions up to the first hole, then the hole.
  RUN_S pmp_fall, 2f
2:
  CHECK s8, 1, 20
  la t1, pmp_page + 0x048
  mv t2, t1
  CHECK_EPC_TVAL 21
  CHECK a1, 14, 23

  // 3: compressed instructions ending at the second hole.
  RUN_S pmp_rvc, 3f
3:
  CHECK s8, 1, 30
  la t1, pmp_page + 0x128
  mv t2, t1
  CHECK_EPC_TVAL 31
  CHECK a1, 11, 33

  // 4: a 32-bit instruction across the third hole's start.
  RUN_S pmp_straddle, 4f
4:
  CHECK s8, 1, 40
  la t1, pmp_page + 0x1a6
  la t2, pmp_page + 0x1a8
  CHECK_EPC_TVAL 41
  CHECK a1, 10, 43

  // ---- Sv39: VA_BASE + n pages; 0 and 4 map vm_page_rvc, 2 and 6 vm_page_wide, 1 and 3 the
  // data page without X, 5 and 7 nothing ----
  la t3, pt_root
  la t0, pt_l1
  PTE_OF PTE_V
  sd t0, 32(t3)                 // root[4]: VA 0x1_0000_0000
  la t3, pt_l1
  la t0, pt_l0
  PTE_OF PTE_V
  sd t0, 0(t3)
  la t3, pt_l0
  la t0, vm_page_rvc
  PTE_OF (PTE_V | PTE_R | PTE_X | PTE_A)
  sd t0, 0(t3)
  sd t0, 32(t3)
  la t0, vm_page_wide
  PTE_OF (PTE_V | PTE_R | PTE_X | PTE_A)
  sd t0, 16(t3)
  sd t0, 48(t3)
  la t0, vm_page_data
  PTE_OF (PTE_V | PTE_R | PTE_A)
  sd t0, 8(t3)
  sd t0, 24(t3)
  sd zero, 40(t3)
  sd zero, 56(t3)
  la t0, pt_root
  srli t0, t0, 12
  li t1, 8
  slli t1, t1, 60
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  // 5: compressed instructions up to a page without X, then that page.
  RUN_S_VA (VA_BASE + 0 * PAGE + 0xfe0), 5f
5:
  CHECK s8, 12, 50
  li t1, VA_BASE + 1 * PAGE
  mv t2, t1
  CHECK_EPC_TVAL 51
  CHECK a1, 9, 53

  // 5b: a 32-bit instruction across the boundary to a page without X.
  RUN_S_VA (VA_BASE + 2 * PAGE + 0xfe0), 6f
6:
  CHECK s8, 12, 60
  li t1, VA_BASE + 2 * PAGE + 0xffe
  li t2, VA_BASE + 3 * PAGE
  CHECK_EPC_TVAL 61
  CHECK a1, 8, 63

  // 6: compressed instructions up to a page that is not mapped.
  RUN_S_VA (VA_BASE + 4 * PAGE + 0xfe0), 7f
7:
  CHECK s8, 12, 70
  li t1, VA_BASE + 5 * PAGE
  mv t2, t1
  CHECK_EPC_TVAL 71
  CHECK a1, 9, 73

  // 6b: a 32-bit instruction across the boundary to a page that is not mapped.
  RUN_S_VA (VA_BASE + 6 * PAGE + 0xfe0), 8f
8:
  CHECK s8, 12, 80
  li t1, VA_BASE + 6 * PAGE + 0xffe
  li t2, VA_BASE + 7 * PAGE
  CHECK_EPC_TVAL 81
  CHECK a1, 8, 83

  csrw satp, zero
  sfence.vma
  TEST_PASS

  // Every trap: record it and resume in M mode at s7.
  .align 2
handler:
  csrr s8, mcause
  csrr s9, mepc
  csrr s10, mtval
  jr s7
  .option pop

  // ---- S-mode code of the PMP part (one page; holes at 0x048, 0x128 and 0x1a8) ----
  .option push
  .option norvc
  .balign 4096
pmp_page:
pmp_jump:
  addi a1, a1, 1
  j pmp_page + 0x050
  .org pmp_page + 0x010
pmp_fall:
  .rept 14
  addi a1, a1, 1
  .endr
  // 0x048: first hole (no X); never executed
  .rept 16
  addi a1, a1, 0x100
  .endr
  .org pmp_page + 0x100
pmp_rvc:
  .rept 9
  addi a1, a1, 1
  .endr
  .option rvc
  c.addi a1, 1
  c.addi a1, 1
  .option norvc
  // 0x128: second hole
  .rept 16
  addi a1, a1, 0x100
  .endr
  .org pmp_page + 0x180
pmp_straddle:
  .rept 9
  addi a1, a1, 1
  .endr
  .option rvc
  c.addi a1, 1
  .option norvc
  addi a1, a1, 1                // 0x1a6: its second half is in the third hole
  .rept 16
  addi a1, a1, 0x100
  .endr

  // ---- S-mode code of the Sv39 part: the last 32 bytes of two pages ----
  .balign 4096
vm_page_rvc:
  .org vm_page_rvc + 0xfe0
  .rept 7
  addi a1, a1, 1
  .endr
  .option rvc
  c.addi a1, 1
  c.addi a1, 1                  // 0xffe: last parcel of the page
  .option norvc
  .balign 4096
vm_page_wide:
  .org vm_page_wide + 0xfe0
  .rept 7
  addi a1, a1, 1
  .endr
  .option rvc
  c.addi a1, 1
  .option norvc
  addi a1, a1, 1                // 0xffe: its second half is on the next page
  .balign 4096
vm_page_data:
  .rept 1024
  .word 0
  .endr
  .option pop

  // Page tables (zeroed by crt0).
  .bss
  .balign 4096
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
