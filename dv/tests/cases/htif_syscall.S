// htif_syscall: HTIF as Spike's front end serves it, from a program that uses none of the
// project's start-up code, library or symbols (built with sw=bare: its own entry point, which
// is not the first address of the image, and its own tohost, fromhost and syscall block in
// the HTIF page). SYS_write through the 64-byte block, answered through fromhost, must return
// the byte count in the block's first word; a console character through device 1, command 1;
// then SYS_exit with code 0. A wrong return value ends the test with exit code 3 through the
// exit command; a host that never answers leaves the program polling fromhost.
#define MSG_LEN 25
  .section .text.init, "ax", @progbits
  .align 2
// Exit with code a0 through the exit command (tohost = code << 1 | 1).
fail_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .text
  .align 2
  .globl _start
_start:
  li a0, 0
  li a1, 0
  li t0, 0
  // SYS_write(1, msg, msg_len)
  la s0, sysblock
  li t1, 64
  sd t1, 0(s0)
  li t1, 1
  sd t1, 8(s0)
  la t1, msg
  sd t1, 16(s0)
  li t1, MSG_LEN
  sd t1, 24(s0)
  fence
  la t2, tohost
  sd s0, 0(t2)
  call wait_fromhost
  ld a1, 0(s0)
  li t1, MSG_LEN
  li a0, 3
  bne a1, t1, fail_exit
  // Console character through device 1, command 1, then wait until tohost is taken.
  li t1, 0x0101000000000000 | 0x2a
  sd t1, 0(t2)
2:
  ld t3, 0(t2)
  bnez t3, 2b
  li t1, 0x0101000000000000 | 0x0a
  sd t1, 0(t2)
3:
  ld t3, 0(t2)
  bnez t3, 3b
  // SYS_exit(0)
  li t1, 93
  sd t1, 0(s0)
  sd zero, 8(s0)
  fence
  sd s0, 0(t2)
4:
  j 4b

// Poll fromhost until the host answers, then clear it.
wait_fromhost:
  la t3, fromhost
5:
  ld t4, 0(t3)
  beqz t4, 5b
  sd zero, 0(t3)
  ret

  .section .rodata
msg:
  .ascii "syscall proxy: SYS_write\n"
msg_end:

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
  .align 6
sysblock:
  .dword 0, 0, 0, 0, 0, 0, 0, 0
