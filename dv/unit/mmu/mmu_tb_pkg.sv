// mmu_tb_pkg: testbench package of the MMU unit test (elm_mmu with both micro-TLBs).
//
// Holds the shared types and helper functions and includes the testbench classes, one per file:
// the random number generator, the PMP reference checker, the memory model of the page tables,
// the page-table builder, the Sv39 reference model, the walker-port responder, the miss and
// refill monitor, the lookup requester, the control sequencer, and the model of what the
// micro-TLBs, the L2 TLB and the walk cache hold (one structure, and the four together).
// Expected values come from the reference models, written from the RISC-V privileged
// specification (Sv39, A/D update, SFENCE.VMA, MPRV/SUM/MXR, PMP) and doc/units/mmu.rst; nothing
// is read from the design.
package mmu_tb_pkg;

  import elm_pkg::*;
  import elm_mmu_pkg::*;

  typedef longint unsigned u64;

  localparam u64 PageBytes = 64'h1000;
  localparam u64 PtPoolBase = 64'h8020_0000;  // page tables are allocated from here
  localparam u64 ZoneBase = 64'h8040_0000;  // most 4 KiB leaves map into this zone
  localparam u64 ZoneBytes = 64'h0040_0000;
  localparam int unsigned PtePpnBits = 44;

  // Why the reference model decided what it decided (statistics and messages).
  typedef enum int {
    RsnOk,          // translation (or bare access) allowed
    RsnBareHigh,    // translation off, VA[63:56] nonzero
    RsnNonCanon,    // translation on, VA not sign-extended from bit 38
    RsnPtePma,      // PTE address outside main memory
    RsnPtePmp,      // PTE read denied by PMP
    RsnPteErr,      // PTE read answers err
    RsnInvalid,     // V = 0
    RsnWNoR,        // W = 1 with R = 0
    RsnRsvd,        // bits 63..54 set
    RsnPtrBits,     // pointer with D, A or U set
    RsnPtrLeaf0,    // pointer at level 0
    RsnPerm,        // leaf does not grant the access
    RsnMisaligned,  // superpage with nonzero low PPN bits
    RsnNoAdue,      // A or D must be set and hardware update is off
    RsnPmp          // final physical address denied by PMP
  } reason_e;

  // Outcome of the reference model for one access or one walk.
  typedef struct {
    bit         fault;
    exc_cause_e cause;
    reason_e    reason;
    bit         translated;  // Sv39 applies to the access
    bit         walk_fault;  // the fault comes from the walk (not from the final PMP check)
    u64         pa;          // physical address (no fault, or a final PMP fault)
    int         level;       // leaf level
    u64         leaf_addr;   // physical address of the leaf PTE
    pte_t       leaf;        // leaf PTE as memory holds it now
    bit         g;           // global: leaf or a pointer above it
  } xlat_t;

  // A virtual address range whose page-table entry the testbench changed, until the SFENCE.VMA
  // that covers it has retired (lookups of the range wait until then).
  typedef struct {
    u64     lo;          // first byte (canonical VA)
    u64     hi;          // last byte
    longint mod_cycle;   // cycle of the memory change
    longint done_cycle;  // cycle of the covering SFENCE.VMA (0: not yet)
  } flux_t;

  // One accepted walk request, as the monitor saw it cross the micro-TLB / elm_mmu interface.
  typedef struct {
    bit                  valid;
    vpn_t                vpn;
    tlb_access_e access;
    priv_e               priv;
    logic                nonspec;
    longint              cycle;     // acceptance cycle
    asid_t               asid;      // translation context of the acceptance cycle
    ppn_t                root_ppn;
    logic                sum;
    logic                mxr;
    logic                adue;
    longint              reads;     // walker-port reads accepted before the acceptance
    bit                  bare;      // translation off for the access at the acceptance
    bit                  queued;    // satp changed after the slot's allocation (Retry)
    bit                  unsure;    // allocation not seen, satp changed: either answer
  } walk_req_t;

  // +trace_va=HEX: every lookup, walk request and refill of that 4 KiB page (+trace_level=L:
  // of the enclosing 2 MiB or 1 GiB range) is printed.
  u64 trace_vpn = '1;
  int trace_shift = 12;
  bit trace_ptw = 1'b0;  // +trace_ptw: every walker-port request
  longint n_ptw_reads = 0;  // walker-port reads accepted so far

  function automatic bit traced(u64 va);
    return ((va & 64'h7F_FFFF_FFFF) >> trace_shift) == trace_vpn;
  endfunction

  function automatic void tb_fail(string msg);
    $display("FAIL: %s", msg);
    $fatal(1, "mmu unit test failed");
  endfunction

  // 64-bit mixing function (splitmix64 finalizer) for seeding.
  function automatic u64 mix64(u64 x);
    u64 z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Sign extension of a 39-bit virtual address.
  function automatic u64 canon(u64 va);
    return va[38] ? (va | 64'hFFFF_FF80_0000_0000) : (va & 64'h0000_007F_FFFF_FFFF);
  endfunction

  // Bytes covered by one PTE of a level.
  function automatic u64 level_bytes(int level);
    return PageBytes << (9 * level);
  endfunction

  function automatic string acc_name(tlb_access_e a);
    return a == AccFetch ? "fetch" : (a == AccLoad ? "load" : "store");
  endfunction

  `include "mmu_tb_rng.svh"
  `include "mmu_tb_pmp.svh"
  `include "mmu_tb_mem.svh"
  `include "mmu_tb_pt.svh"
  `include "mmu_tb_model.svh"
  `include "mmu_tb_ptw.svh"
  `include "mmu_tb_miss_mon.svh"
  `include "mmu_tb_port.svh"
  `include "mmu_tb_ctrl.svh"
  `include "mmu_tb_tlbm.svh"
  `include "mmu_tb_tlbs.svh"

endpackage : mmu_tb_pkg
