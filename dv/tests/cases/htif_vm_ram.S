// htif_vm_ram: htif_vm with tohost and fromhost in cacheable RAM: the supervisor store to
// tohost through VA 0x2_0000 is a cacheable store reported with its virtual address, which the
// host must translate to recognise tohost.
#define TOHOST_IN_RAM
#include "htif_vm.S"
