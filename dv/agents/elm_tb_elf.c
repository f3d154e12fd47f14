// elm_tb_elf: DPI-C loader of 64-bit little-endian RISC-V ELF executables for the testbench.
//
// elm_elf_load() reads the PT_LOAD segments (file bytes; the rest of memsz is zero) and the
// symbol table; the testbench then copies the segments into its memory models byte by byte and
// looks up symbols (tohost, elm_report, the scoreboard's skip regions) by name.
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint64_t addr;
  uint64_t size;
  uint8_t *data;
} elm_seg_t;

static elm_seg_t g_segs[64];
static int g_num_segs;
static char *g_strtab;
static uint8_t *g_symtab;
static uint64_t g_num_syms;
static uint64_t g_entry;

static uint64_t rd(const uint8_t *p, int n)
{
  uint64_t v = 0;
  for (int i = n - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

// Returns 0 on success, a negative number on any error (message on stderr).
int elm_elf_load(const char *path)
{
  FILE *f = fopen(path, "rb");
  if (!f) {
    fprintf(stderr, "elm_elf_load: cannot open %s\n", path);
    return -1;
  }
  fseek(f, 0, SEEK_END);
  long len = ftell(f);
  fseek(f, 0, SEEK_SET);
  uint8_t *img = (uint8_t *)malloc((size_t)len);
  if (!img || fread(img, 1, (size_t)len, f) != (size_t)len) {
    fclose(f);
    fprintf(stderr, "elm_elf_load: cannot read %s\n", path);
    return -2;
  }
  fclose(f);
  if (len < 64 || memcmp(img, "\177ELF", 4) != 0 || img[4] != 2 || img[5] != 1 ||
      rd(img + 18, 2) != 243) {
    fprintf(stderr, "elm_elf_load: %s is not a 64-bit little-endian RISC-V ELF\n", path);
    return -3;
  }
  g_entry = rd(img + 24, 8);
  uint64_t phoff = rd(img + 32, 8);
  uint64_t shoff = rd(img + 40, 8);
  int phentsize = (int)rd(img + 54, 2);
  int phnum = (int)rd(img + 56, 2);
  int shentsize = (int)rd(img + 58, 2);
  int shnum = (int)rd(img + 60, 2);
  g_num_segs = 0;
  for (int i = 0; i < phnum && g_num_segs < 64; i++) {
    const uint8_t *ph = img + phoff + (uint64_t)i * phentsize;
    if (rd(ph, 4) != 1) continue;
    uint64_t off = rd(ph + 8, 8);
    uint64_t paddr = rd(ph + 24, 8);
    uint64_t filesz = rd(ph + 32, 8);
    uint64_t memsz = rd(ph + 40, 8);
    if (off + filesz > (uint64_t)len) return -4;
    elm_seg_t *s = &g_segs[g_num_segs++];
    s->addr = paddr;
    s->size = memsz;
    s->data = (uint8_t *)calloc(memsz ? memsz : 1, 1);
    memcpy(s->data, img + off, filesz);
  }
  g_num_syms = 0;
  for (int i = 0; i < shnum; i++) {
    const uint8_t *sh = img + shoff + (uint64_t)i * shentsize;
    if (rd(sh + 4, 4) != 2) continue;
    uint64_t off = rd(sh + 24, 8);
    uint64_t size = rd(sh + 32, 8);
    uint32_t link = (uint32_t)rd(sh + 40, 4);
    const uint8_t *strsh = img + shoff + (uint64_t)link * shentsize;
    g_symtab = img + off;
    g_num_syms = size / 24;
    g_strtab = (char *)img + rd(strsh + 24, 8);
  }
  return 0;
}

int elm_elf_num_segments(void) { return g_num_segs; }
long long elm_elf_seg_addr(int i) { return (long long)g_segs[i].addr; }
long long elm_elf_seg_size(int i) { return (long long)g_segs[i].size; }
int elm_elf_seg_byte(int i, long long off) { return g_segs[i].data[off]; }
long long elm_elf_entry(void) { return (long long)g_entry; }

// Address of a symbol, or -1 when the ELF has no symbol of that name.
long long elm_elf_symbol(const char *name)
{
  for (uint64_t i = 0; i < g_num_syms; i++) {
    const uint8_t *s = g_symtab + i * 24;
    if (strcmp(g_strtab + rd(s, 4), name) == 0) return (long long)rd(s + 8, 8);
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
