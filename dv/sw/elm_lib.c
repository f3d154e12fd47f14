// elm_lib: HTIF console, checks and the two memory routines the compiler may call.
#include "elm_lib.h"

extern volatile uint64_t tohost;
extern void elm_htif_wait(void);

void elm_putchar(int c)
{
  elm_htif_wait();
  tohost = (1ull << 56) | (1ull << 48) | (uint8_t)c;
}

void elm_puts(const char *s)
{
  while (*s) {
    elm_putchar(*s++);
  }
}

void elm_puthex(uint64_t v)
{
  for (int i = 60; i >= 0; i -= 4) {
    elm_putchar("0123456789abcdef"[(v >> i) & 0xf]);
  }
}

void elm_check(int cond, int code)
{
  if (!cond) {
    elm_exit(code);
  }
}

void *memcpy(void *dst, const void *src, size_t n)
{
  uint8_t *d = dst;
  const uint8_t *s = src;
  while (n--) {
    *d++ = *s++;
  }
  return dst;
}

void *memset(void *dst, int c, size_t n)
{
  uint8_t *d = dst;
  while (n--) {
    *d++ = (uint8_t)c;
  }
  return dst;
}
