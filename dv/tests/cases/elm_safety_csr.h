// Addresses of the safety unit's custom machine-mode CSRs for the assembly tests
// (doc/registers.rst; sw/elm_safety_regs.h gives the same addresses to C programs).
#ifndef ELM_SAFETY_CSR_H
#define ELM_SAFETY_CSR_H

  .equ MSAFESTAT, 0x7c0            // status
  .equ MSAFECLR,  0x7c1            // clear command
  .equ MSAFESEL,  0x7c2            // record select
  .equ MSAFEINFO, 0x7c3            // selected record: valid, severity, source, syndrome, count
  .equ MSAFEADDR, 0x7c4            // selected record: address
  .equ MSAFEINJ,  0x7c5            // fault-injection control
  .equ MSAFEBTO,  0x7c6            // bus response timeout
  .equ MSAFEWDT,  0x7c7            // watchdog timeout
  .equ MSAFECTL,  0x7c8            // control
  .equ MSAFEINJX, 0x7c9            // integer register-file injection
  .equ MSAFEINJF, 0x7ca            // FP register-file injection

#endif
