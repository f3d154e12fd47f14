// Message passing against the second coherent agent, variant AMO (litmus_mp.h).
#define LITMUS_VARIANT LITMUS_AMO
#define LITMUS_NAME "litmus_mp_amo"
#include "litmus_mp.h"
