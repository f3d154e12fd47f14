// bare_printf: printf through HTIF's syscall proxy, the way the common bare-metal benchmark
// environments print, with none of the project's start-up code, library or symbols (built with
// sw=bare ld=bare_env.ld). Its own start-up (stack, bss, trap vector), a minimal printf that
// formats into a buffer and hands each line to SYS_write: the 64-byte-aligned block
// {SYS_write, 1, buffer, length} in cacheable RAM, its address stored to tohost, fromhost
// polled until the host answers, the return value (the byte count) read back from the
// block's first word and checked. The exit is SYS_exit through the same block. tohost and
// fromhost sit in cacheable RAM too.
#include <stdarg.h>
#include <stdint.h>

#define SYS_WRITE 64
#define SYS_EXIT 93

volatile uint64_t tohost __attribute__((section(".tohost"), aligned(64)));
volatile uint64_t fromhost __attribute__((section(".tohost"), aligned(64)));

static volatile uint64_t sys_block[8] __attribute__((aligned(64)));

void exit_program(int code);
void clear_bss(void);
void trap_handler(void);
int main(void);

static uint64_t syscall(uint64_t num, uint64_t a0, uint64_t a1, uint64_t a2) {
  sys_block[0] = num;
  sys_block[1] = a0;
  sys_block[2] = a1;
  sys_block[3] = a2;
  __sync_synchronize();
  tohost = (uint64_t)(uintptr_t)sys_block;
  while (fromhost == 0) {
  }
  fromhost = 0;
  __sync_synchronize();
  return sys_block[0];
}

void exit_program(int code) {
  syscall(SYS_EXIT, (uint64_t)code, 0, 0);
  for (;;) {
  }
}

static char line[128];
static unsigned line_len;
static unsigned writes;
static int bad_return;

static void flush_line(void) {
  if (line_len == 0) return;
  uint64_t ret = syscall(SYS_WRITE, 1, (uint64_t)(uintptr_t)line, line_len);
  if (ret != line_len) bad_return = 1;
  writes++;
  line_len = 0;
}

static void put_char(char c) {
  line[line_len++] = c;
  if (c == '\n' || line_len == sizeof(line)) flush_line();
}

static void put_unsigned(uint64_t v, unsigned base, int width, char pad) {
  char digits[24];
  int n = 0;
  do {
    unsigned d = (unsigned)(v % base);
    digits[n++] = (char)(d < 10 ? '0' + d : 'a' + d - 10);
    v /= base;
  } while (v != 0);
  while (width-- > n) put_char(pad);
  while (n > 0) put_char(digits[--n]);
}

int printf(const char* fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  for (const char* p = fmt; *p; p++) {
    if (*p != '%') {
      put_char(*p);
      continue;
    }
    p++;
    char pad = ' ';
    int width = 0;
    int is_long = 0;
    if (*p == '0') pad = *p++;
    while (*p >= '0' && *p <= '9') width = width * 10 + (*p++ - '0');
    while (*p == 'l') {
      is_long = 1;
      p++;
    }
    switch (*p) {
      case 'd': {
        int64_t v = is_long ? va_arg(ap, int64_t) : va_arg(ap, int);
        if (v < 0) {
          put_char('-');
          v = -v;
        }
        put_unsigned((uint64_t)v, 10, width, pad);
        break;
      }
      case 'u':
        put_unsigned(is_long ? va_arg(ap, uint64_t) : va_arg(ap, unsigned), 10, width, pad);
        break;
      case 'x':
        put_unsigned(is_long ? va_arg(ap, uint64_t) : va_arg(ap, unsigned), 16, width, pad);
        break;
      case 's':
        for (const char* s = va_arg(ap, const char*); *s; s++) put_char(*s);
        break;
      case 'c':
        put_char((char)va_arg(ap, int));
        break;
      default:
        put_char('%');
        put_char(*p);
        break;
    }
  }
  va_end(ap);
  return 0;
}

static uint64_t fib(unsigned n) { return n < 2 ? n : fib(n - 1) + fib(n - 2); }

void trap_handler(void) { exit_program(99); }

int main(void) {
  uint64_t sum = 0;
  printf("bare_printf: hello from SYS_write\n");
  for (unsigned i = 1; i <= 12; i++) {
    sum += fib(i);
    printf("fib(%u) = %lu, sum %lu, hex %08lx\n", i, fib(i), sum, sum * 0x9e3779b9u);
  }
  printf("%s %c %d %ld\n", "signed:", '=', -42, (int64_t)-1234567890123);
  printf("writes so far: %u\n", writes);
  return (bad_return || sum != 376) ? 1 : 0;
}

// Start-up: every register cleared (as the environments do: the core's register file has no
// reset value, Spike's starts at zero), stack, bss cleared, trap vector, main, exit with
// main's value.
__asm__(
    "  .section .text.init, \"ax\", @progbits\n"
    "  .globl _start\n"
    "_start:\n"
    "  li x1, 0\n"
    "  li x2, 0\n"
    "  li x3, 0\n"
    "  li x4, 0\n"
    "  li x5, 0\n"
    "  li x6, 0\n"
    "  li x7, 0\n"
    "  li x8, 0\n"
    "  li x9, 0\n"
    "  li x10, 0\n"
    "  li x11, 0\n"
    "  li x12, 0\n"
    "  li x13, 0\n"
    "  li x14, 0\n"
    "  li x15, 0\n"
    "  li x16, 0\n"
    "  li x17, 0\n"
    "  li x18, 0\n"
    "  li x19, 0\n"
    "  li x20, 0\n"
    "  li x21, 0\n"
    "  li x22, 0\n"
    "  li x23, 0\n"
    "  li x24, 0\n"
    "  li x25, 0\n"
    "  li x26, 0\n"
    "  li x27, 0\n"
    "  li x28, 0\n"
    "  li x29, 0\n"
    "  li x30, 0\n"
    "  li x31, 0\n"
    "  la sp, _stack_top\n"
    "  la t0, trap_entry\n"
    "  csrw mtvec, t0\n"
    "  li t0, 0x2000\n"  // mstatus.FS = Initial: the compiler may use FP registers
    "  csrs mstatus, t0\n"
    "  call clear_bss\n"
    "  call main\n"
    "  call exit_program\n"
    "1: j 1b\n"
    "  .align 2\n"
    "trap_entry:\n"
    "  la sp, _stack_top\n"
    "  call trap_handler\n"
    "  .text\n");

extern char __bss_start_sym[] __asm__("__bss_start");
extern char __bss_end_sym[] __asm__("__bss_end");

void clear_bss(void) {
  for (volatile char* p = __bss_start_sym; p < __bss_end_sym; p++) *p = 0;
}
