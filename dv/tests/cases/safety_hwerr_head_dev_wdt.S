// Register-file parity error behind a device load at the ROB head whose read is lost, with the
// bus response timers off and the commit watchdog on: the load never completes, the fatal fault
// takes the safe state (safety_hwerr_head.h, HWERR_MODE 3).
#define HWERR_MODE 3
#define HWERR_TIMEOUT 0
#include "safety_hwerr_head.h"
