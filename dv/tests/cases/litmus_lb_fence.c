// Load buffering against the second coherent agent, variant FENCE (litmus_lb.h).
#define LITMUS_VARIANT LITMUS_FENCE
#define LITMUS_NAME "litmus_lb_fence"
#include "litmus_lb.h"
