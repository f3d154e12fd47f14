/*
 * elm_safety.c: small machine-mode driver of the Elmwood-CPU safety unit (elm_safety.h).
 */
#include "elm_safety.h"

uint64_t elm_safety_status(void)
{
  return ELM_SAFETY_CSR_READ(ELM_CSR_MSAFESTAT);
}

int elm_safety_read_record(unsigned idx, struct elm_safety_record *rec)
{
  uint64_t info;

  ELM_SAFETY_CSR_WRITE(ELM_CSR_MSAFESEL, idx & ELM_MSAFESEL_MASK);
  info = ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEINFO);
  rec->valid = (info & ELM_MSAFEINFO_VALID) != 0;
  rec->severity = (unsigned)((info >> ELM_MSAFEINFO_SEV_SHIFT) & ELM_MSAFEINFO_SEV_MASK);
  rec->source = (unsigned)((info >> ELM_MSAFEINFO_SRC_SHIFT) & ELM_MSAFEINFO_SRC_MASK);
  rec->syndrome = (unsigned)((info >> ELM_MSAFEINFO_SYN_SHIFT) & ELM_MSAFEINFO_SYN_MASK);
  rec->count = (unsigned)((info >> ELM_MSAFEINFO_COUNT_SHIFT) & ELM_MSAFEINFO_COUNT_MASK);
  rec->addr = ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEADDR) & ELM_MSAFEADDR_MASK;
  return rec->valid;
}

int elm_safety_find_record(unsigned source, struct elm_safety_record *rec)
{
  uint64_t valid = elm_safety_status() & ELM_MSAFESTAT_REC_VALID_MASK;

  for (unsigned k = 0; k < ELM_SAFETY_NUM_RECORDS; k++) {
    if (((valid >> k) & 1u) && elm_safety_read_record(k, rec) && rec->source == source)
      return (int)k;
  }
  return -1;
}

void elm_safety_clear(uint32_t mask, uint32_t flags)
{
  ELM_SAFETY_CSR_WRITE(ELM_CSR_MSAFECLR, (mask & ELM_MSAFECLR_REC_ALL) |
                                             (flags & (ELM_MSAFECLR_OVERFLOW |
                                                       ELM_MSAFECLR_MERGED | ELM_MSAFECLR_WDT)));
}

void elm_safety_inject(unsigned array, unsigned bit0, int double_flip, unsigned bit1)
{
  uint64_t v = ELM_MSAFEINJ_ARM;

  if (double_flip)
    v |= ELM_MSAFEINJ_DOUBLE;
  v |= ((uint64_t)array & ELM_MSAFEINJ_ARRAY_MASK) << ELM_MSAFEINJ_ARRAY_SHIFT;
  v |= ((uint64_t)bit0 & ELM_MSAFEINJ_BIT_MASK) << ELM_MSAFEINJ_BIT0_SHIFT;
  v |= ((uint64_t)bit1 & ELM_MSAFEINJ_BIT_MASK) << ELM_MSAFEINJ_BIT1_SHIFT;
  ELM_SAFETY_CSR_WRITE(ELM_CSR_MSAFEINJ, v);
}

int elm_safety_injection_fired(void)
{
  return (ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEINJ) & ELM_MSAFEINJ_FIRED) != 0;
}

void elm_safety_disarm(void)
{
  ELM_SAFETY_CSR_CLEAR(ELM_CSR_MSAFEINJ, ELM_MSAFEINJ_ARM);
}

void elm_safety_set_bus_timeout(uint16_t cycles)
{
  ELM_SAFETY_CSR_WRITE(ELM_CSR_MSAFEBTO, cycles);
}

uint32_t elm_safety_set_watchdog(uint32_t ref_cycles)
{
  ELM_SAFETY_CSR_WRITE(ELM_CSR_MSAFEWDT, ref_cycles);
  return (uint32_t)ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEWDT);
}

void elm_safety_set_fatal_safe(int on)
{
  if (on)
    ELM_SAFETY_CSR_SET(ELM_CSR_MSAFECTL, ELM_MSAFECTL_FATAL_SAFE);
  else
    ELM_SAFETY_CSR_CLEAR(ELM_CSR_MSAFECTL, ELM_MSAFECTL_FATAL_SAFE);
}
