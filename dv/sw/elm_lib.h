// elm_lib: minimal run-time library of the test programs (HTIF console and exit, counters).
#ifndef ELM_LIB_H
#define ELM_LIB_H

#include <stddef.h>
#include <stdint.h>

// End the test through tohost; code 0 is a pass.
void elm_exit(int code) __attribute__((noreturn));
// Print one character through the HTIF console (device 1, command 1).
void elm_putchar(int c);
// Print a NUL-terminated string.
void elm_puts(const char *s);
// Print a 64-bit value as 16 hex digits.
void elm_puthex(uint64_t v);
// Record mcycle and minstret in report slot 0..15 (see crt0.S); the testbench prints the
// slots and the cycles between them.
void elm_mark(int slot);
// Enable the FPU (mstatus.FS = Initial) and clear the FP registers and fcsr.
void elm_fp_enable(void);
// Fail the test with the given code if cond is false.
void elm_check(int cond, int code);

void *memcpy(void *dst, const void *src, size_t n);
void *memset(void *dst, int c, size_t n);

// Architectural counters (their values differ between the core and Spike: only print or
// compare them with each other, never against a constant).
static inline uint64_t elm_rdcycle(void)
{
  uint64_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v));
  return v;
}

static inline uint64_t elm_rdinstret(void)
{
  uint64_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v));
  return v;
}

#endif
