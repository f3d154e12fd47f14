/*
 * elm_safety.h: small machine-mode driver of the Elmwood-CPU safety unit.
 *
 * Reads and clears the eight error records, programs the bus response timeout, the commit
 * watchdog and the fatal-to-safe-state control, and arms one-shot fault injections. Every
 * function runs in M mode. Reading a record selects it in msafesel first: a trap handler that
 * also reads records must save and restore msafesel.
 */
#ifndef ELM_SAFETY_H
#define ELM_SAFETY_H

#include <stdint.h>

#include "elm_safety_regs.h"

/* One error record as software sees it. */
struct elm_safety_record {
  int      valid;    /* the record holds an error */
  unsigned severity; /* ELM_SAFETY_SEV_* (highest seen) */
  unsigned source;   /* ELM_SAFETY_SRC_* */
  unsigned syndrome; /* syndrome of the last event */
  unsigned count;    /* occurrences, saturating at 65535 */
  uint64_t addr;     /* address field (meaning per source) */
};

/* msafestat. */
uint64_t elm_safety_status(void);
/* Read record idx (0..7) into *rec; returns rec->valid. */
int elm_safety_read_record(unsigned idx, struct elm_safety_record *rec);
/* Find the lowest valid record of a source; returns its index, or -1. */
int elm_safety_find_record(unsigned source, struct elm_safety_record *rec);
/* Free the records in mask (bit k = record k) and clear the flags in flags
 * (ELM_MSAFECLR_OVERFLOW, _MERGED, _WDT). Takes effect one cycle after the write. */
void elm_safety_clear(uint32_t mask, uint32_t flags);
/* Arm a one-shot injection into array (0..15): the next word the array writes gets bit0
 * inverted, and bit1 as well when double_flip is set. */
void elm_safety_inject(unsigned array, unsigned bit0, int double_flip, unsigned bit1);
/* 1 once the armed injection has been written into its array. */
int elm_safety_injection_fired(void);
/* Disarm an injection that has not fired. */
void elm_safety_disarm(void);
/* Bus response timeout in core cycles (0 switches the timers off). */
void elm_safety_set_bus_timeout(uint16_t cycles);
/* Watchdog timeout in reference-clock cycles (0 = off); returns the value stored (WARL). */
uint32_t elm_safety_set_watchdog(uint32_t ref_cycles);
/* Whether a fatal event requests the safe state by itself (the reset value is on). */
void elm_safety_set_fatal_safe(int on);

#endif /* ELM_SAFETY_H */
