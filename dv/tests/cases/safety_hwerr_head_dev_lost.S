// Register-file parity error behind a device load at the ROB head whose read is lost, with the
// bus response timeout programmed (256 cycles): the load's access fault, then exactly one
// hardware-error exception (safety_hwerr_head.h, HWERR_MODE 0).
#define HWERR_MODE 0
#define HWERR_TIMEOUT 256
#include "safety_hwerr_head.h"
