// Short names of the safety unit's custom machine-mode CSRs for the assembly tests; the
// addresses are those of the software header (sw/elm_safety_regs.h, doc/registers.rst).
#ifndef ELM_SAFETY_CSR_H
#define ELM_SAFETY_CSR_H

#include "../../../sw/elm_safety_regs.h"

  .equ MSAFESTAT, ELM_CSR_MSAFESTAT
  .equ MSAFECLR,  ELM_CSR_MSAFECLR
  .equ MSAFESEL,  ELM_CSR_MSAFESEL
  .equ MSAFEINFO, ELM_CSR_MSAFEINFO
  .equ MSAFEADDR, ELM_CSR_MSAFEADDR
  .equ MSAFEINJ,  ELM_CSR_MSAFEINJ
  .equ MSAFEBTO,  ELM_CSR_MSAFEBTO
  .equ MSAFEWDT,  ELM_CSR_MSAFEWDT
  .equ MSAFECTL,  ELM_CSR_MSAFECTL
  .equ MSAFEINJX, ELM_CSR_MSAFEINJX
  .equ MSAFEINJF, ELM_CSR_MSAFEINJF

#endif
