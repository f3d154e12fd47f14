// Register-file parity error behind a cacheable load at the ROB head whose refill is answered
// 600 cycles late, timers on (timeout 1024 cycles): the waiting head load is interruptible, so
// exactly one hardware-error exception is taken before it (safety_hwerr_head.h, HWERR_MODE 2).
#define HWERR_MODE 2
#define HWERR_TIMEOUT 1024
#include "safety_hwerr_head.h"
