// Store buffering against the second coherent agent, variant FENCE (litmus_sb.h).
#define LITMUS_VARIANT LITMUS_FENCE
#define LITMUS_NAME "litmus_sb_fence"
#include "litmus_sb.h"
