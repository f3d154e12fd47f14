// Load buffering against the second coherent agent, variant AMO (litmus_lb.h).
#define LITMUS_VARIANT LITMUS_AMO
#define LITMUS_NAME "litmus_lb_amo"
#include "litmus_lb.h"
