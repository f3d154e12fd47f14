// CRC-32 (IEEE 802.3, reflected) bitwise and table-driven, with the standard check value of
// "123456789" (0xCBF43926); FNV-1a 64-bit with its published value for "a"
// (0xAF63DC4C8601EC8C); both methods must agree on a pseudo-random buffer.
#include "elm_lib.h"

static uint32_t table[256];
static uint8_t buf[2048];

static uint32_t crc_bitwise(const uint8_t *p, size_t n)
{
  uint32_t c = 0xffffffffu;
  for (size_t i = 0; i < n; i++) {
    c ^= p[i];
    for (int k = 0; k < 8; k++) {
      c = (c >> 1) ^ (0xedb88320u & (0u - (c & 1u)));
    }
  }
  return ~c;
}

static void crc_init(void)
{
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int k = 0; k < 8; k++) {
      c = (c & 1u) ? (c >> 1) ^ 0xedb88320u : c >> 1;
    }
    table[i] = c;
  }
}

static uint32_t crc_table(const uint8_t *p, size_t n)
{
  uint32_t c = 0xffffffffu;
  for (size_t i = 0; i < n; i++) {
    c = table[(c ^ p[i]) & 0xff] ^ (c >> 8);
  }
  return ~c;
}

static uint64_t fnv1a(const uint8_t *p, size_t n)
{
  uint64_t h = 0xcbf29ce484222325ull;
  for (size_t i = 0; i < n; i++) {
    h ^= p[i];
    h *= 0x100000001b3ull;
  }
  return h;
}

int main(void)
{
  static const uint8_t check[] = "123456789";
  crc_init();
  elm_check(crc_bitwise(check, 9) == 0xcbf43926u, 1);
  elm_check(crc_table(check, 9) == 0xcbf43926u, 2);
  elm_check(fnv1a((const uint8_t *)"a", 1) == 0xaf63dc4c8601ec8cull, 3);
  uint32_t s = 1;
  for (size_t i = 0; i < sizeof(buf); i++) {
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    buf[i] = (uint8_t)s;
  }
  elm_check(crc_bitwise(buf, sizeof(buf)) == crc_table(buf, sizeof(buf)), 4);
  uint64_t h1 = fnv1a(buf, sizeof(buf));
  uint64_t h2 = fnv1a(buf, 1000);
  h2 = fnv1a(buf, sizeof(buf));
  elm_check(h1 == h2, 5);
  return 0;
}
