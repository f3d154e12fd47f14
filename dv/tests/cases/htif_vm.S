// htif_vm: supervisor code at a low virtual address under Sv39 ends the test by storing to
// tohost through a virtual address. Machine mode (built with sw=bare, no dv/sw) builds three
// page tables that map the code page at VA 0x1_0000 (R, X) and the HTIF page (tohost,
// PA 0x4000_0000) at VA 0x2_0000 (R, W), opens PMP region 0 to everything, and enters S mode
// at VA 0x1_0000 with MRET. There the program computes a checksum of its own work and writes
// tohost = 1 (exit code 0) through VA 0x2_0000: the host must recognise tohost by its physical
// address, and the reference must hold the instructions below 0x8000_0000. With TOHOST_IN_RAM
// (htif_vm_ram.S) tohost and fromhost sit in cacheable RAM instead, and VA 0x2_0000 maps
// their page there.
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define VA_CODE 0x10000
#define VA_HTIF 0x20000
#define PA_HTIF 0x40000000
#define SATP_SV39 (8 << 60)
#define TOHOST_OFF 0  // tohost starts its page in both placements

  .text
  .align 2
  .globl _start
_start:
  li a0, 0
  li a1, 0
  li t0, 0
  // Root[0] -> level 1, level1[0] -> level 0.
  la s0, pt_root
  la s1, pt_l1
  la s2, pt_l0
  srli t0, s1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(s0)
  srli t0, s2, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  sd t0, 0(s1)
  // level0[0x10] -> the S-mode code page, level0[0x20] -> the HTIF page.
  la t1, s_page
  srli t0, t1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V | PTE_R | PTE_X | PTE_A | PTE_D
  sd t0, 8 * (VA_CODE >> 12)(s2)
#ifdef TOHOST_IN_RAM
  la t1, tohost
#else
  li t1, PA_HTIF
#endif
  srli t0, t1, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  sd t0, 8 * (VA_HTIF >> 12)(s2)
  // PMP region 0: NAPOT over the whole address space, R W X.
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  // satp = Sv39, ASID 0, root; MPP = S; enter S mode at VA_CODE.
  srli t0, s0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  li t0, VA_CODE
  csrw mepc, t0
  la t0, m_trap
  csrw mtvec, t0
  mret

// Any trap ends the test with exit code 2 (tohost by its physical address, from M mode).
  .align 2
m_trap:
  la t0, tohost
  li t1, (2 << 1) | 1
  sd t1, 0(t0)
1:
  j 1b

// The supervisor page: position-independent code executed at VA_CODE.
  .section .text.spage, "ax", @progbits
  .balign 4096
s_page:
  li a0, 0
  li a1, 1
  li t2, 20
2:
  add a0, a0, a1
  slli a1, a1, 1
  xori a1, a1, 0x55
  addi t2, t2, -1
  bnez t2, 2b
  li t0, VA_HTIF + TOHOST_OFF
  li t1, 1
  sd t1, 0(t0)
3:
  j 3b

  .data
  .balign 4096
pt_root:
  .space 4096
pt_l1:
  .space 4096
pt_l0:
  .space 4096

#ifdef TOHOST_IN_RAM
  .data
  .balign 4096
#else
  .section .tohost, "aw", @progbits
#endif
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
