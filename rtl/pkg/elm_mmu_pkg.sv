// elm_mmu_pkg: structs between the MMU (elm_utlb, elm_mmu, elm_pmp) and the units that use it
// (I-cache, LSU, D-cache, commit/CSR), Sv39 and PMP field definitions and shared functions.
//
// The protocols are specified in doc/units/mmu.rst: lookup request in cycle t and response in
// t + 1 (tlb_lookup_req_t / tlb_lookup_rsp_t), miss request valid/ready and one refill per
// accepted request (utlb_miss_req_t / utlb_refill_t), walker port to the D-cache valid/ready
// with a one-cycle response tagged by walker (ptw_req_t / ptw_rsp_t), control levels from the
// CSR file (mmu_ctrl_t) and the SFENCE.VMA pulse from commit (sfence_req_t).
package elm_mmu_pkg;

  import elm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Sv39 widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AsidWidth = 16;  // satp.ASID bits implemented
  localparam int unsigned VpnPartWidth = 9;  // VPN[i] field of Sv39
  localparam int unsigned NumLevels = 3;  // page-table levels of Sv39
  localparam int unsigned VpnWidth = NumLevels * VpnPartWidth;  // 27
  localparam int unsigned PpnWidth = PAddrWidth - PageOffsetWidth;  // 44
  localparam int unsigned PteWidth = 64;  // Sv39 page-table entry
  localparam int unsigned PmpAddrWidth = PAddrWidth - 2;  // pmpaddr bits (address[55:2])
  localparam int unsigned MaxPmpRegions = 16;  // largest Cfg.pmp_regions
  localparam int unsigned MaxTlbSlots = 2;  // largest miss-slot count of a micro-TLB
  localparam int unsigned MaxWalkers = 2;  // largest Cfg.num_walkers
  localparam int unsigned SlotIdxWidth = elm_cfg_pkg::idx_width(MaxTlbSlots);
  localparam int unsigned WalkerIdxWidth = elm_cfg_pkg::idx_width(MaxWalkers);

  typedef logic [AsidWidth-1:0] asid_t;  // address-space identifier
  typedef logic [VpnWidth-1:0] vpn_t;  // virtual page number (VA[38:12])
  typedef logic [PpnWidth-1:0] ppn_t;  // physical page number (PA[55:12])
  typedef logic [PAddrWidth-1:0] pa_t;  // physical address
  typedef logic [PteWidth-1:0] pte_t;  // page-table entry
  typedef logic [SlotIdxWidth-1:0] tlb_slot_t;  // miss slot of a micro-TLB
  typedef logic [WalkerIdxWidth-1:0] ptw_id_t;  // walker number

  // PTE bit positions.
  localparam int unsigned PteV = 0;  // valid
  localparam int unsigned PteR = 1;  // readable
  localparam int unsigned PteW = 2;  // writable
  localparam int unsigned PteX = 3;  // executable
  localparam int unsigned PteU = 4;  // user
  localparam int unsigned PteG = 5;  // global
  localparam int unsigned PteA = 6;  // accessed
  localparam int unsigned PteD = 7;  // dirty
  localparam int unsigned PtePpnLsb = 10;  // PPN in [53:10]
  localparam int unsigned PteHiLsb = 54;  // [63:54]: N, PBMT, reserved (must be zero here)

  // ---------------------------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    AccFetch = 2'd0,  // instruction fetch
    AccLoad  = 2'd1,  // load, LR
    AccStore = 2'd2   // store, SC, AMO
  } tlb_access_e;

  // Page size as the level of the leaf PTE.
  typedef enum logic [1:0] {
    Level4K = 2'd0,  // 4 KiB page
    Level2M = 2'd1,  // 2 MiB megapage
    Level1G = 2'd2   // 1 GiB gigapage
  } page_level_e;

  // pmpcfg.A
  typedef enum logic [1:0] {
    PmpOff   = 2'd0,  // region disabled
    PmpTor   = 2'd1,  // top of range: pmpaddr[i-1] <= a < pmpaddr[i]
    PmpNa4   = 2'd2,  // naturally aligned 4-byte region
    PmpNapot = 2'd3   // naturally aligned power-of-two region, 8 bytes or more
  } pmp_mode_e;

  // ---------------------------------------------------------------------------------------------
  // CSR file -> MMU
  // ---------------------------------------------------------------------------------------------
  // One pmpcfg byte.
  typedef struct packed {
    logic       l;     // locked: also applies to M mode
    logic [1:0] zero;  // reserved, zero
    pmp_mode_e  mode;  // address matching mode
    logic       x;     // fetch allowed
    logic       w;     // store allowed
    logic       r;     // load allowed
  } pmp_cfg_t;

  // PMP registers as the CSR file holds them (after its write rules).
  typedef struct packed {
    pmp_cfg_t [MaxPmpRegions-1:0]               cfg;   // pmpcfg0..15
    logic [MaxPmpRegions-1:0][PmpAddrWidth-1:0] addr;  // pmpaddr0..15, address[55:2]
  } pmp_csr_t;

  // Translation and protection state, levels from CSR registers.
  typedef struct packed {
    priv_e    priv;      // current privilege level
    logic     sv39;      // satp.MODE = Sv39 (0: Bare)
    asid_t    asid;      // satp.ASID
    ppn_t     root_ppn;  // satp.PPN: root page table
    logic     mprv;      // mstatus.MPRV: loads and stores use MPP
    priv_e    mpp;       // mstatus.MPP
    logic     sum;       // mstatus.SUM: S-mode loads and stores may use U pages
    logic     mxr;       // mstatus.MXR: loads may read executable pages
    logic     adue;      // hardware A/D update (menvcfg.ADUE); 0: page fault instead
    pmp_csr_t pmp;       // PMP registers
  } mmu_ctrl_t;

  // SFENCE.VMA, one cycle when it retires.
  typedef struct packed {
    logic  valid;   // SFENCE.VMA retires this cycle
    logic  rs1_nz;  // rs1 != x0: only translations of vaddr
    logic  rs2_nz;  // rs2 != x0: only non-global translations of asid
    xlen_t vaddr;   // rs1 value
    asid_t asid;    // rs2[15:0]
  } sfence_req_t;

  // ---------------------------------------------------------------------------------------------
  // Requester <-> micro-TLB (lookup in cycle t, response in t + 1)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;    // look up this cycle
    xlen_t               vaddr;    // virtual address of the access
    tlb_access_e access;           // access type
    logic [2:0]          size;     // log2 of the bytes (naturally aligned): 0..3, 4 = fetch block
    logic                nonspec;  // the access is at the ROB head (a D update may be made)
  } tlb_lookup_req_t;

  typedef enum logic [2:0] {
    TlbHit      = 3'd0,  // pa valid, access allowed
    TlbMiss     = 3'd1,  // wait until status.slot_busy[slot] is low, then look up again
    TlbMissFull = 3'd2,  // no miss slot: wait until status.slot_free, then look up again
    TlbNeedHead = 3'd3,  // D update or data fault due: look up again with nonspec = 1
    TlbFault    = 3'd4   // exception: cause
  } tlb_status_e;

  typedef struct packed {
    logic        valid;   // answer to a valid lookup of the previous cycle
    tlb_status_e status;  // outcome
    pa_t         pa;      // physical address (TlbHit)
    exc_cause_e  cause;   // page fault or access fault of the access type (TlbFault)
    tlb_slot_t   slot;    // miss slot to wait for (TlbMiss)
  } tlb_lookup_rsp_t;

  // Level status of the miss slots, every cycle.
  typedef struct packed {
    logic [MaxTlbSlots-1:0] slot_busy;  // a walk is requested or running for the slot
    logic                   slot_free;  // a miss can get a slot
  } tlb_status_t;

  // ---------------------------------------------------------------------------------------------
  // Micro-TLB <-> elm_mmu
  // ---------------------------------------------------------------------------------------------
  // A translation (leaf PTE; the A bit is always set).
  typedef struct packed {
    vpn_t        vpn;    // virtual page number (bits below the page size are not compared)
    asid_t       asid;   // address space of the walk
    logic        g;      // global: matches every ASID
    page_level_e level;  // page size
    ppn_t        ppn;    // physical page number (bits below the page size are zero)
    logic        r;      // PTE permissions
    logic        w;
    logic        x;
    logic        u;
    logic        d;      // dirty: stores may use the entry
  } tlb_entry_t;

  // Miss request, valid/ready; payload held until ready.
  typedef struct packed {
    logic                valid;    // a walk is requested
    vpn_t                vpn;      // page to translate
    tlb_access_e access;           // access type that missed (permission check, A/D rule)
    priv_e               priv;     // effective privilege of the access
    logic                nonspec;  // a D update may be made
    logic                stale;    // queued across a satp change: answer Retry, read nothing
    tlb_slot_t           slot;     // miss slot to answer
  } utlb_miss_req_t;

  typedef enum logic [1:0] {
    RefillFill  = 2'd0,  // entry is a translation to write
    RefillFault = 2'd1,  // the access faults with cause
    RefillRetry = 2'd2   // nothing learnt (SFENCE.VMA during the walk): look up again
  } refill_result_e;

  // Answer to an accepted miss request, one cycle.
  typedef struct packed {
    logic           valid;   // answer this cycle
    tlb_slot_t      slot;    // miss slot it belongs to
    refill_result_e result;  // outcome
    exc_cause_e     cause;   // RefillFault: page fault or access fault of the access type
    tlb_entry_t     entry;   // RefillFill: the translation
  } utlb_refill_t;

  // ---------------------------------------------------------------------------------------------
  // Walker port (elm_mmu -> elm_dcache)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic {
    PtwRead = 1'b0,  // read the doubleword at pa
    PtwCas  = 1'b1   // if the doubleword equals cmp_data, write swap_data (one RMW)
  } ptw_op_e;

  // Request, valid/ready; payload held until ready.
  typedef struct packed {
    logic    valid;      // request
    ptw_op_e op;         // read or compare-and-set
    ptw_id_t id;         // walker, returned with the response
    pa_t     pa;         // physical address, doubleword aligned
    pte_t    cmp_data;   // PtwCas: expected value
    pte_t    swap_data;  // PtwCas: value written when equal
  } ptw_req_t;

  // Response, one cycle, any order between walkers.
  typedef struct packed {
    logic    valid;   // response this cycle
    ptw_id_t id;      // walker of the request
    pte_t    rdata;   // the doubleword read (before the write of a PtwCas)
    logic    cas_ok;  // PtwCas: the value was equal and swap_data was written
    logic    err;     // bus error, poisoned line or uncorrectable data error
  } ptw_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------------------------
  // Effective privilege of an access: loads and stores use MPP while MPRV is set.
  function automatic priv_e eff_priv(mmu_ctrl_t ctrl, logic is_fetch);
    return (!is_fetch && ctrl.mprv) ? ctrl.mpp : ctrl.priv;
  endfunction

  // Leaf permission check of the privileged specification (U/S, SUM, MXR).
  function automatic logic pte_allows(tlb_access_e access, priv_e priv, logic r, logic w, logic x,
                                      logic u, logic sum, logic mxr);
    logic user_ok;
    logic type_ok;
    user_ok = (priv == PrivU) ? u : (!u || (sum && (access != AccFetch)));
    unique case (access)
      AccFetch: type_ok = x;
      AccLoad:  type_ok = r || (mxr && x);
      AccStore: type_ok = w;
      default:  type_ok = 1'b0;
    endcase
    return user_ok && type_ok;
  endfunction

  function automatic exc_cause_e page_fault_cause(tlb_access_e access);
    unique case (access)
      AccFetch: return ExcInsnPageFault;
      AccLoad:  return ExcLoadPageFault;
      default:  return ExcStorePageFault;
    endcase
  endfunction

  function automatic exc_cause_e access_fault_cause(tlb_access_e access);
    unique case (access)
      AccFetch: return ExcInsnAccessFault;
      AccLoad:  return ExcLoadAccessFault;
      default:  return ExcStoreAccessFault;
    endcase
  endfunction

  // VPN bits that a page of the given level compares (1 = compared).
  function automatic vpn_t vpn_cmp_mask(page_level_e level);
    unique case (level)
      Level4K: return '1;
      Level2M: return {{(2 * VpnPartWidth) {1'b1}}, {VpnPartWidth{1'b0}}};
      default: return {{VpnPartWidth{1'b1}}, {(2 * VpnPartWidth) {1'b0}}};
    endcase
  endfunction

  // The VPN field that indexes the page table of a level.
  function automatic logic [VpnPartWidth-1:0] vpn_part(vpn_t vpn, logic [1:0] level);
    unique case (level)
      2'd0:    return vpn[0+:VpnPartWidth];
      2'd1:    return vpn[VpnPartWidth+:VpnPartWidth];
      default: return vpn[2*VpnPartWidth+:VpnPartWidth];
    endcase
  endfunction

  // Physical page number of an access: the page's PPN above the page size, the VPN below it.
  function automatic ppn_t merge_ppn(ppn_t ppn, page_level_e level, vpn_t vpn);
    vpn_t below;
    ppn_t low;
    below = ~vpn_cmp_mask(level);
    low   = {{(PpnWidth - VpnWidth) {1'b0}}, below};
    return (ppn & ~low) | (ppn_t'(vpn) & low);
  endfunction

  // The translation maps the page: VPN equal under the page mask, context matches.
  function automatic logic entry_maps(tlb_entry_t e, vpn_t vpn, asid_t asid);
    return (((e.vpn ^ vpn) & vpn_cmp_mask(e.level)) == '0) && (e.g || (e.asid == asid));
  endfunction

endpackage : elm_mmu_pkg
