// Custom machine-mode safety CSRs 0x7C0-0x7C8 (doc/registers.rst, doc/units/safety.rst; the
// register-file injection registers 0x7C9 and 0x7CA are exercised by safety_rf_inject):
// reset values, read-back of every read/write field and the bits that read zero, WARL of the
// watchdog timeout (1..15 stored as 16), CSRRS/CSRRC/CSRRSI/CSRRCI semantics, msafeclr reading
// zero, the injection control of an array without a hook (armed, never fires, disarmed), and
// illegal-instruction exceptions (cause 2) for writes to the read-only registers, for the
// unimplemented addresses of the window, and for any access from U mode; CSRRS/CSRRC with x0 on
// a read-only register is a legal read. Expected values are the specification's: Spike has no
// model of these registers (it traps on them), so the program is self-checking and runs with
// the Spike comparison off. The runner still runs every program on Spike first and needs it to
// exit with code 0: on Spike (marchid nonzero, Spike's own architecture ID; this core's marchid
// reads 0, doc/registers.rst) the program ends at once, and the checks run on the core only.
// Values that must not disturb the rest of the test: the bus response timeout is only ever set
// to 0 or above 4096 cycles (slower than any response of the AXI model), the watchdog timeout
// is set to a small value only inside one cached block that retires every few cycles and
// switches it off again, with msafectl.FATAL_SAFE cleared so that a spurious expiry would be
// seen in msafestat instead of halting the core.
#include "elm_test.h"

  // CSR addresses (doc/registers.rst)
#include "elm_safety_csr.h"

  // Expect an illegal-instruction trap at label (the handler skips the instruction).
  .macro CHECK_ILLEGAL label, code
  CHECK s8, 2, \code
  la t4, \label
  bne s9, t4, .Lbad\@
  addi s5, s5, 1
  bne s11, s5, .Lbad\@
  j .Lgood\@
.Lbad\@:
  TEST_FAIL \code
.Lgood\@:
  li s8, 0
  .endm

  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  SET_MTVEC handler
  li s11, 0                      // traps taken
  li s5, 0                       // traps expected so far
  li s8, 0
  li s10, 0                      // traps taken in U mode

  // ---- Reset values --------------------------------------------------------------------------
  csrr s4, MSAFESTAT
  CHECK s4, 0, 1
  csrr s4, MSAFECLR
  CHECK s4, 0, 2
  csrr s4, MSAFESEL
  CHECK s4, 0, 3
  csrr s4, MSAFEINFO
  CHECK s4, 0, 4
  csrr s4, MSAFEADDR
  CHECK s4, 0, 5
  csrr s4, MSAFEINJ
  CHECK s4, 0, 6
  csrr s4, MSAFEBTO
  CHECK s4, 0, 7
  csrr s4, MSAFEWDT
  CHECK s4, 0, 8
  csrr s4, MSAFECTL
  CHECK s4, 1, 9

  // ---- msafesel: [2:0]; every record reads as invalid (zero) ---------------------------------
  li s2, -3
  csrw MSAFESEL, s2
  csrr s4, MSAFESEL
  CHECK s4, 5, 10
  li s3, 7
1:
  csrw MSAFESEL, s3
  csrr s4, MSAFESEL
  bne s4, s3, 90f
  csrr s4, MSAFEINFO
  bnez s4, 91f
  csrr s4, MSAFEADDR
  bnez s4, 91f
  addi s3, s3, -1
  bgez s3, 1b
  csrr s4, MSAFESEL
  CHECK s4, 0, 11
  csrrwi s4, MSAFESEL, 0x1e
  CHECK s4, 0, 12
  csrrsi s4, MSAFESEL, 0x1
  CHECK s4, 6, 13
  csrrci s4, MSAFESEL, 0x4
  CHECK s4, 7, 14
  csrr s4, MSAFESEL
  CHECK s4, 3, 15
  csrw MSAFESEL, zero

  // ---- msafebto: [15:0]; CSRRW/CSRRS/CSRRC return the old value ------------------------------
  li s2, 0xffffffff00012345
  csrrw s4, MSAFEBTO, s2
  CHECK s4, 0, 20
  csrr s4, MSAFEBTO
  CHECK s4, 0x2345, 21
  li s2, 0x00f0
  csrrs s4, MSAFEBTO, s2
  CHECK s4, 0x2345, 22
  li s2, 0x0300
  csrrc s4, MSAFEBTO, s2
  CHECK s4, 0x23f5, 23
  csrrci s4, MSAFEBTO, 0x15
  CHECK s4, 0x20f5, 24
  csrrsi s4, MSAFEBTO, 0x0       // no write: a read
  CHECK s4, 0x20e0, 25
  csrrc s4, MSAFEBTO, zero       // no write: a read
  CHECK s4, 0x20e0, 26
  csrw MSAFEBTO, zero
  csrr s4, MSAFEBTO
  CHECK s4, 0, 27

  // ---- msafectl: [0] FATAL_SAFE --------------------------------------------------------------
  li s2, -1
  csrrw s4, MSAFECTL, s2
  CHECK s4, 1, 30
  csrr s4, MSAFECTL
  CHECK s4, 1, 31
  li s2, -2
  csrrw s4, MSAFECTL, s2
  CHECK s4, 1, 32
  csrr s4, MSAFECTL
  CHECK s4, 0, 33

  // ---- msafewdt: [31:0], WARL 1..15 -> 16 (FATAL_SAFE is 0 from here on) ---------------------
  // Each pair is written, read back and the timeout switched off again by wdt_block.
  la s6, wdt_table
  la s7, wdt_table_end
2:
  ld a0, 0(s6)
  ld a2, 8(s6)
  jal ra, wdt_block
  bne a1, a2, 92f
  bnez a3, 93f
  addi s6, s6, 16
  bltu s6, s7, 2b
  li s2, 0x00012345
  csrw MSAFEWDT, s2
  li s2, 0x40
  csrrc s4, MSAFEWDT, s2
  CHECK s4, 0x00012345, 40
  li s2, 0x0c
  csrrs s4, MSAFEWDT, s2
  CHECK s4, 0x00012305, 41
  csrrw s4, MSAFEWDT, zero
  CHECK s4, 0x0001230d, 42

  // ---- msafeinj: [0] ARM, [1] DOUBLE, [2] FIRED (RO), [11:8] array, [23:16] BIT0, [31:24] BIT1
  // Array 15 has no injection hook: it stays armed and never fires.
  li s2, 0xffffffff34120f07
  csrrw s4, MSAFEINJ, s2
  CHECK s4, 0, 50
  li s3, 200
3:
  addi s3, s3, -1
  bnez s3, 3b
  csrr s4, MSAFEINJ
  CHECK s4, 0x34120f03, 51
  csrrci s4, MSAFEINJ, 0x1
  CHECK s4, 0x34120f03, 52
  csrr s4, MSAFEINJ
  CHECK s4, 0x34120f02, 53
  li s2, 0xff0000
  csrrc s4, MSAFEINJ, s2
  CHECK s4, 0x34120f02, 54
  csrr s4, MSAFEINJ
  CHECK s4, 0x34000f02, 55
  csrw MSAFEINJ, zero
  csrr s4, MSAFEINJ
  CHECK s4, 0, 56

  // ---- msafeclr: write-only command, reads zero; nothing to clear ----------------------------
  li s2, -1
  csrrw s4, MSAFECLR, s2
  CHECK s4, 0, 60
  csrrs s4, MSAFECLR, s2
  CHECK s4, 0, 61
  csrr s4, MSAFECLR
  CHECK s4, 0, 62

  // ---- Illegal accesses ----------------------------------------------------------------------
t_stat_w:
  csrw MSAFESTAT, zero
  CHECK_ILLEGAL t_stat_w, 70
t_stat_s:
  csrrs s4, MSAFESTAT, s2
  CHECK_ILLEGAL t_stat_s, 71
t_info_w:
  csrw MSAFEINFO, s2
  CHECK_ILLEGAL t_info_w, 72
t_addr_c:
  csrrc s4, MSAFEADDR, s2
  CHECK_ILLEGAL t_addr_c, 73
t_addr_wi:
  csrrwi s4, MSAFEADDR, 0
  CHECK_ILLEGAL t_addr_wi, 74
t_rsv_lo:
  csrr s4, 0x7cb
  CHECK_ILLEGAL t_rsv_lo, 75
t_rsv_hi:
  csrr s4, 0x7ff
  CHECK_ILLEGAL t_rsv_hi, 76
t_rsv_w:
  csrw 0x7e0, s2
  CHECK_ILLEGAL t_rsv_w, 77
  // CSRRS/CSRRC/CSRRSI/CSRRCI without a write are legal reads of the read-only registers.
  csrrs s4, MSAFESTAT, zero
  CHECK s4, 0, 78
  csrrci s4, MSAFEINFO, 0
  CHECK s4, 0, 79
  csrrsi s4, MSAFEADDR, 0
  CHECK s4, 0, 80
  CHECK s11, 8, 81

  // ---- U mode: every register of the window is machine-only --------------------------------
  // PMP region 0 covers all of memory (NAPOT, RWX), so that U mode may fetch at all.
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  la s7, 4f
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret
4:
  // Back in M mode through the U-mode ECALL (cause 8); two illegal accesses before it.
  CHECK s8, 8, 85
  CHECK s11, 11, 86
  CHECK s10, 2, 87

  // ---- Final state: no record, no flag, no fault ---------------------------------------------
  csrr s4, MSAFESTAT
  CHECK s4, 0, 95
  li s2, 1
  csrw MSAFECTL, s2
  csrr s4, MSAFECTL
  CHECK s4, 1, 96
  TEST_PASS
on_reference_model:
  TEST_PASS
90:
  TEST_FAIL 16
91:
  TEST_FAIL 17
92:
  TEST_FAIL 43
93:
  TEST_FAIL 44

  // Write a0 to msafewdt, read it back into a1, switch the watchdog off and return msafestat's
  // watchdog-expired flag in a3. Aligned so that the three CSR accesses share one cached block.
  .align 6
wdt_block:
  csrw MSAFEWDT, a0
  csrr a1, MSAFEWDT
  csrw MSAFEWDT, zero
  csrr a3, MSAFESTAT
  srli a3, a3, 10
  andi a3, a3, 1
  ret

  // U-mode code: two illegal accesses (counted in s10 by the handler), then ECALL.
  .align 2
user_code:
  csrr s4, MSAFESTAT
  csrw MSAFECTL, zero
  ecall
  TEST_FAIL 88

  // Trap handler: an illegal instruction is counted (s11, and s10 from U mode) and skipped; an
  // ECALL from U mode returns to machine mode at s7. mcause in s8, mepc in s9.
  .align 2
handler:
  csrr s8, mcause
  csrr s9, mepc
  addi s11, s11, 1
  li t4, 8
  beq s8, t4, 5f
  csrr t5, mstatus
  srli t5, t5, 11
  andi t5, t5, 3
  bnez t5, 6f
  addi s10, s10, 1
6:
  addi t3, s9, 4
  csrw mepc, t3
  mret
5:
  li t0, 0x1800
  csrs mstatus, t0
  csrw mepc, s7
  mret

  .section .rodata
  .align 3
  // {value written, value read back}; the first entry warms the cache for wdt_block.
wdt_table:
  .dword 0x0000000000100000, 0x0000000000100000
  .dword 0x0000000000000005, 0x0000000000000010
  .dword 0x0000000000000001, 0x0000000000000010
  .dword 0x000000000000000f, 0x0000000000000010
  .dword 0x0000000000000010, 0x0000000000000010
  .dword 0xffffffff00000011, 0x0000000000000011
  .dword 0xffffffff00000000, 0x0000000000000000
  .dword 0x00000000ffffffff, 0x00000000ffffffff
wdt_table_end:
