// Lost page-walk read. The page tables of one translation sit in the
// image at FAULT_AREA (root, level 1, level 0, data page: 0x8010_0000..0x8010_3fff), so the
// walker's read of the root PTE line is the first read of FAULT_AREA on the bus; the testbench
// drops its response (+axi_drop_read=80100000). Machine mode with MPRV = 1 and MPP = S loads
// VA_DATA through Sv39: with msafebto = BUS_TIMEOUT the load becomes a load access fault (an
// access fault during the walk is reported as an access fault of the access type, mtval = the
// virtual address), the testbench measures the cycles from the dropped read to the trap on the
// trace (+fault_timeout, +fault_cause), a bus-timeout record is logged,
// and the retried load walks again and returns the data. On Spike the load completes.
#include "elm_fault.h"

#define VA_DATA 0x3008ull  // VPN[2] = 0, VPN[1] = 0, VPN[0] = 3
#define ASID 9
#define PT_PTR(pa) ((((pa) >> 12) << 10) | 1)
#define PT_LEAF(pa) ((((pa) >> 12) << 10) | 0xc3)  // V, R, A, D

// The tables are placed by alignment in a section of their own: the code before them is
// smaller than 1 MiB.
#define STR2(x) #x
#define STR(x) STR2(x)
__asm__(
    ".pushsection .text.fault_tables, \"a\", @progbits\n"
    ".balign 0x100000\n"
    "fault_tables:\n"
    "  .dword " STR(PT_PTR(0x80101000)) "\n"
    "  .balign 4096\n"
    "  .dword " STR(PT_PTR(0x80102000)) "\n"
    "  .balign 4096\n"
    "  .dword 0, 0, 0, " STR(PT_LEAF(0x80103000)) "\n"
    "  .balign 4096\n"
    "  .dword 0, 0xfeedf00d\n"
    "  .balign 4096\n"
    ".popsection\n");
extern uint8_t fault_tables[];

// Load through MPRV with MPP = S; the faulting instruction is 4 bytes.
static uint64_t mprv_ld(uint64_t addr)
{
  uint64_t v = 0;
  CSRC(mstatus, MSTATUS_MPP);
  CSRS(mstatus, MSTATUS_MPP_S);
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "csrs mstatus, %2\n"
      "ld %0, 0(%1)\n"
      "csrc mstatus, %2\n"
      ".option pop\n"
      : "+&r"(v)
      : "r"(addr), "r"(MSTATUS_MPRV)
      : "memory");
  return v;
}

int main(void)
{
  int spike = on_spike();
  elm_check((uint64_t)(uintptr_t)fault_tables == FAULT_AREA, 1);
  vm_pmp_all();
  fault_trap_setup(fault_load_fixup);
  fault_set_timeout(spike, 2);
  CSRW(satp, VM_SATP(ASID, FAULT_AREA));
  __asm__ volatile("sfence.vma" ::: "memory");
  vm_clear_trap();
  uint64_t v = mprv_ld(VA_DATA);
  if (spike) {
    elm_check(vm_traps == 0 && v == 0xfeedf00d, 3);
  } else {
    elm_check(vm_traps == 1 && vm_last_cause == CAUSE_LOAD_ACCESS, 4);
    elm_check(vm_last_tval == VA_DATA, 5);
    elm_check(mprv_ld(VA_DATA) == 0xfeedf00d && vm_traps == 1, 8);
    elm_check(CSRR_X(ELM_CSR_MSAFESTAT) & 0xff, 9);
    CSRW_X(ELM_CSR_MSAFESEL, 0);
    uint64_t info = CSRR_X(ELM_CSR_MSAFEINFO);
    elm_check((info & 1) && ((info >> 8) & 0x1f) == SRC_BUS_TIMEOUT, 10);
  }
  CSRW(satp, 0);
  return 0;
}
