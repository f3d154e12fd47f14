// I-cache fault injection through the safety unit's driver (sw/elm_safety.c, compiled into the
// program): a single-bit error injected into the I-cache data array and then into its tag
// array is found by the parity check on the next lookup of the corrupted word, recovered by
// refetch (the program's results stay correct) and logged as a corrected record of the right
// source, with the syndrome the specification gives for the bit (doc/units/safety.rst: the
// I-cache reports syndrome[4] for a tag error and one bit per failing 32-bit data word).
//
// Each injection is armed, followed by FENCE.I (every line invalid) and a call into code that
// therefore misses: the first word the refill writes is the corrupted one. A refill started by
// speculative fetch between the CSR write and FENCE.I can take the injection into a line that
// FENCE.I then discards; the attempt is repeated (at most eight times) until a record appears,
// and every attempt must have fired. Spike has no model of the safety CSRs: the program is
// self-checking, runs with the Spike comparison off, and ends at once on Spike (marchid
// nonzero; this core reads 0).
#include "elm_lib.h"
#include "../../../sw/elm_safety.c"

#define ATTEMPTS 8

// Work for the freshly fetched code: results are checked, so a wrong fetch would be seen.
__attribute__((noinline, aligned(64))) static uint64_t work(uint64_t x)
{
  uint64_t acc = 0x9e3779b97f4a7c15ull;
  for (int i = 0; i < 16; i++) {
    acc ^= x + (uint64_t)i;
    acc = (acc << 7) | (acc >> 57);
  }
  return acc;
}

static uint64_t work_ref(uint64_t x)
{
  uint64_t acc = 0x9e3779b97f4a7c15ull;
  for (int i = 0; i < 16; i++) {
    acc ^= x + (uint64_t)i;
    acc = (acc << 7) | (acc >> 57);
  }
  return acc;
}

static uint64_t read_marchid(void)
{
  uint64_t v;
  __asm__ volatile("csrr %0, marchid" : "=r"(v));
  return v;
}

// Arm an injection into array, invalidate the I-cache and run code that must be refetched,
// until the array's record appears. Returns the record index.
static int inject_until_recorded(unsigned array, unsigned bit, struct elm_safety_record *rec,
                                 int code)
{
  for (int a = 0; a < ATTEMPTS; a++) {
    elm_safety_inject(array, bit, 0, 0);
    __asm__ volatile("fence.i" ::: "memory");
    uint64_t r = work((uint64_t)a);
    elm_check(r == work_ref((uint64_t)a), code + 1);
    // The refill has written its first word: the injection has fired.
    elm_check(elm_safety_injection_fired(), code + 2);
    elm_check((ELM_SAFETY_CSR_READ(ELM_CSR_MSAFEINJ) & ELM_MSAFEINJ_ARM) == 0, code + 3);
    int k = elm_safety_find_record(array, rec);
    if (k >= 0)
      return k;
  }
  elm_check(0, code + 4);
  return -1;
}

int main(void)
{
  struct elm_safety_record rec;
  extern char _start[];
  extern char __bss_start[];

  if (read_marchid() != 0)
    return 0;

  // Nothing recorded yet.
  elm_check((elm_safety_status() & ELM_MSAFESTAT_REC_VALID_MASK) == 0, 1);
  // A fatal event must not halt this test (none is expected; a stray one shows in msafestat).
  elm_safety_set_fatal_safe(0);

  // Data array, bit 5 of the stored word: data word 0 (bits 0-31), parity group 0.
  int k = inject_until_recorded(ELM_SAFETY_SRC_IC_DATA, 5, &rec, 10);
  elm_check(rec.valid, 20);
  elm_check(rec.severity == ELM_SAFETY_SEV_CORRECTED, 21);
  elm_check(rec.source == ELM_SAFETY_SRC_IC_DATA, 22);
  elm_check(rec.syndrome == 0x01, 23);
  elm_check(rec.count >= 1, 24);
  elm_check((rec.addr & 63) == 0, 25);
  elm_check(rec.addr >= ((uint64_t)_start & ~63ull) && rec.addr < (uint64_t)__bss_start, 26);

  // Free it: the record and its valid bit go.
  elm_safety_clear(1u << k, 0);
  elm_check((elm_safety_status() & ELM_MSAFESTAT_REC_VALID_MASK & (1u << k)) == 0, 27);
  elm_check(!elm_safety_read_record((unsigned)k, &rec), 28);

  // Tag array, bit 3 of the tag word: syndrome bit 4 names the tag.
  inject_until_recorded(ELM_SAFETY_SRC_IC_TAG, 3, &rec, 30);
  elm_check(rec.severity == ELM_SAFETY_SEV_CORRECTED, 40);
  elm_check(rec.source == ELM_SAFETY_SRC_IC_TAG, 41);
  elm_check((rec.syndrome & 0x10) != 0, 42);
  elm_check(rec.count >= 1, 43);
  elm_check((rec.addr & 63) == 0, 44);
  elm_check(rec.addr >= ((uint64_t)_start & ~63ull) && rec.addr < (uint64_t)__bss_start, 45);

  // Only corrected I-cache records; no other flag, no fatal or uncorrected fault pending.
  uint64_t st = elm_safety_status();
  elm_check((st & (ELM_MSAFESTAT_OVERFLOW | ELM_MSAFESTAT_WDT_EXPIRED |
                   ELM_MSAFESTAT_HW_ERR_PENDING | ELM_MSAFESTAT_FAULT_UNCORR |
                   ELM_MSAFESTAT_FAULT_FATAL | ELM_MSAFESTAT_SAFE_REQ)) == 0, 50);
  for (unsigned i = 0; i < ELM_SAFETY_NUM_RECORDS; i++) {
    if (elm_safety_read_record(i, &rec))
      elm_check(rec.source <= ELM_SAFETY_SRC_IC_DATA &&
                rec.severity == ELM_SAFETY_SEV_CORRECTED, 51);
  }

  // Clear everything and restore the reset control value.
  elm_safety_clear(ELM_MSAFECLR_REC_ALL, ELM_MSAFECLR_OVERFLOW | ELM_MSAFECLR_DROPPED);
  elm_check((elm_safety_status() & ELM_MSAFESTAT_REC_VALID_MASK) == 0, 60);
  elm_safety_set_fatal_safe(1);
  return 0;
}
