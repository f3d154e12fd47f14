// Load buffering against the second coherent agent, variant LRSC (litmus_lb.h).
#define LITMUS_VARIANT LITMUS_LRSC
#define LITMUS_NAME "litmus_lb_lrsc"
#include "litmus_lb.h"
