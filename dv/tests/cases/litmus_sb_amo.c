// Store buffering against the second coherent agent, variant AMO (litmus_sb.h).
#define LITMUS_VARIANT LITMUS_AMO
#define LITMUS_NAME "litmus_sb_amo"
#include "litmus_sb.h"
