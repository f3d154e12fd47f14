// Message passing against the second coherent agent, variant LRSC (litmus_mp.h).
#define LITMUS_VARIANT LITMUS_LRSC
#define LITMUS_NAME "litmus_mp_lrsc"
#include "litmus_mp.h"
