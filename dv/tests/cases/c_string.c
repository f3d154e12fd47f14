// String and memory routines: length, compare, copy, overlapping move, fill, reverse and
// search, with byte offsets that exercise every alignment of source and destination.
#include "elm_lib.h"

static char s1[128];
static char s2[128];
static uint8_t m[256];

static size_t my_strlen(const char *s)
{
  size_t n = 0;
  while (s[n]) n++;
  return n;
}

static int my_strcmp(const char *a, const char *b)
{
  while (*a && *a == *b) {
    a++;
    b++;
  }
  return (int)(uint8_t)*a - (int)(uint8_t)*b;
}

static void my_memmove(uint8_t *d, const uint8_t *s, size_t n)
{
  if (d < s) {
    for (size_t i = 0; i < n; i++) d[i] = s[i];
  } else {
    for (size_t i = n; i > 0; i--) d[i - 1] = s[i - 1];
  }
}

static void my_strrev(char *s)
{
  size_t n = my_strlen(s);
  for (size_t i = 0; i < n / 2; i++) {
    char t = s[i];
    s[i] = s[n - 1 - i];
    s[n - 1 - i] = t;
  }
}

static const char *my_strchr(const char *s, char c)
{
  for (; *s; s++) {
    if (*s == c) return s;
  }
  return 0;
}

int main(void)
{
  const char *text = "the quick brown fox jumps over the lazy dog";
  memcpy(s1, text, my_strlen(text) + 1);
  elm_check(my_strlen(s1) == 43, 1);
  elm_check(my_strcmp(s1, text) == 0, 2);
  memcpy(s2, s1, 44);
  my_strrev(s2);
  elm_check(my_strcmp(s2, "god yzal eht revo spmuj xof nworb kciuq eht") == 0, 3);
  elm_check(my_strcmp("abc", "abd") < 0, 4);
  elm_check(my_strcmp("abd", "abc") > 0, 5);
  elm_check(my_strchr(s1, 'z') - s1 == 37, 6);
  elm_check(my_strchr(s1, '#') == 0, 7);
  for (int off_s = 0; off_s < 8; off_s++) {
    for (int off_d = 0; off_d < 8; off_d++) {
      for (int i = 0; i < 256; i++) m[i] = (uint8_t)(i * 7 + 3);
      my_memmove(m + 64 + off_d, m + 64 + off_s, 100);
      for (int i = 0; i < 100; i++) {
        elm_check(m[64 + off_d + i] == (uint8_t)((64 + off_s + i) * 7 + 3), 8);
      }
    }
  }
  memset(m, 0x5a, 33);
  for (int i = 0; i < 33; i++) elm_check(m[i] == 0x5a, 9);
  elm_check(m[33] == (uint8_t)(33 * 7 + 3), 10);
  return 0;
}
