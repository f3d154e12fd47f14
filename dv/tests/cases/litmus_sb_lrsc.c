// Store buffering against the second coherent agent, variant LRSC (litmus_sb.h).
#define LITMUS_VARIANT LITMUS_LRSC
#define LITMUS_NAME "litmus_sb_lrsc"
#include "litmus_sb.h"
