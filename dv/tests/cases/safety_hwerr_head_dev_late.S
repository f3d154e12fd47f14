// Register-file parity error behind a device load at the ROB head whose read is answered 600
// cycles late, timers on (timeout 1024 cycles): the load retires with its data, then exactly
// one hardware-error exception (safety_hwerr_head.h, HWERR_MODE 1).
#define HWERR_MODE 1
#define HWERR_TIMEOUT 1024
#include "safety_hwerr_head.h"
