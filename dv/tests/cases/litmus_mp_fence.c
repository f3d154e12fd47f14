// Message passing against the second coherent agent, variant FENCE (litmus_mp.h).
#define LITMUS_VARIANT LITMUS_FENCE
#define LITMUS_NAME "litmus_mp_fence"
#include "litmus_mp.h"
