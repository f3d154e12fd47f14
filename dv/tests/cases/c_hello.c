// Console output through HTIF and exit code 0.
#include "elm_lib.h"

int main(void)
{
  elm_puts("hello from elmwood\n");
  return 0;
}
