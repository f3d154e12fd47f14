// elm_utlb: fully associative micro-TLB with NumPorts lookup ports and NumSlots miss slots.
//
// Function: Entries translations (4 KiB, 2 MiB, 1 GiB) in flops, tagged with ASID and global
//   bit. A lookup compares the VPN with every entry in cycle t and registers the one-hot match
//   vector and the hit; in t + 1 the matching entry is selected (AND-OR), the mode (Bare or Sv39,
//   privilege, MPRV/MPP on the data side), canonical form, permissions (SUM, MXR), the D bit
//   and PMP (elm_pmp per port) give the status. A miss takes a miss slot (merging misses to one
//   page) which requests a walk from elm_mmu (marked stale if satp changed while queued); the
//   refill writes the entry, a fault or a retry.
//   Fault results stay in their slot as records until a lookup of the page consumes them (on
//   the data side only a lookup at the ROB head, nonspec; others answer TlbNeedHead). A new
//   miss reclaims a record; on the data side only the access at the ROB head, or any access
//   when the record is a load's and no live requester waits for the slot (wait_i).
//   SFENCE.VMA clears entries in one cycle; flush drops fault records. Entries are checked every
//   cycle (elm_utlb_entries): one in error never hits, is invalidated and reported on err_o.
// Latency: response one cycle after the lookup (t + 1), combinational from registers; with
//   CombLookup in the lookup cycle t (compare, select and checks in one path).
// Handshakes: lookup_req_i.valid without back-pressure; lookup_kill_i[p] in the response cycle
//   drops the lookup (no slot allocated, no record consumed); miss_req_o valid/ready, payload
//   held; one refill_i per accepted miss request.
module elm_utlb
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned Entries = 16,  // translation entries, 2..32
    parameter int unsigned NumPorts = 1,  // lookup ports, 1..2
    parameter int unsigned NumSlots = 1,  // miss slots, 1..MaxTlbSlots
    parameter bit IsInsn = 1'b1,  // instruction side (fetch: no MPRV)
    parameter bit CombLookup = 1'b0  // 1: response in the lookup cycle t (no t -> t + 1 register)
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                           clk_i,          // core clock
    input  logic                           rst_ni,         // asynchronous reset, active low
    // ---- Control -------------------------------------------------------------------------------
    input  mmu_ctrl_t                      ctrl_i,         // privilege, satp, mstatus, PMP
    input  logic                           satp_change_i,  // satp differs from last cycle's
    input  logic                           flush_i,        // commit flush: drop fault records
    input  sfence_req_t                    sfence_i,       // SFENCE.VMA retires
    // ---- Lookup ports --------------------------------------------------------------------------
    input  tlb_lookup_req_t [NumPorts-1:0] lookup_req_i,   // cycle t
    input  logic            [NumPorts-1:0] lookup_kill_i,  // cycle t + 1: drop the lookup
    output tlb_lookup_rsp_t [NumPorts-1:0] lookup_rsp_o,   // cycle t + 1
    output tlb_status_t                    status_o,       // miss slot levels
    input  logic            [NumSlots-1:0] wait_i,         // a live requester waits for the slot
    // ---- Miss request and refill (elm_mmu) -----------------------------------------------------
    output utlb_miss_req_t                 miss_req_o,     // walk request
    input  logic                           miss_ready_i,   // walk request accepted
    input  utlb_refill_t                   refill_i,       // answer to an accepted request
    // ---- Fault injection and errors ------------------------------------------------------------
    input  mmu_inj_t                       inj_i,          // injection into the next refill
    output logic                           inj_fire_o,     // the refill is stored corrupted
    output array_err_t                     err_o           // entry found in error
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned VaTopLsb = PageOffsetWidth + VpnWidth - 1;  // VA[63:38] equal (Sv39)

  localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumPorts);

  typedef logic [PortIdxWidth-1:0] port_idx_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [NumSlots-1:0] slot_vec_t;

  typedef enum logic [1:0] {
    SlotIdle    = 2'd0,  // free
    SlotRequest = 2'd1,  // walk request offered to elm_mmu
    SlotWalk    = 2'd2,  // walk accepted, waiting for the refill
    SlotFault   = 2'd3   // holds a fault record (vpn, access, cause)
  } slot_state_e;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  entry_vec_t                     valid_q;
  tlb_entry_t      [ Entries-1:0] entry_q;
  check_t          [ Entries-1:0] check_q;  // stored check bits
  entry_vec_t                     entry_bad;  // valid entry failing its check this cycle
  entry_vec_t                     entry_we;  // entry written this cycle

  slot_state_e     [NumSlots-1:0] slot_state_q;
  slot_state_e     [NumSlots-1:0] slot_state_d;
  slot_vec_t                      slot_orphan_q;  // requester flushed
  slot_vec_t                      slot_orphan_d;
  slot_vec_t                      slot_stale_q;  // queued across a satp change
  slot_vec_t                      slot_stale_d;
  vpn_t            [NumSlots-1:0] slot_vpn_q;
  tlb_access_e     [NumSlots-1:0] slot_access_q;
  priv_e           [NumSlots-1:0] slot_priv_q;
  slot_vec_t                      slot_nonspec_q;
  exc_cause_e      [NumSlots-1:0] slot_cause_q;
  slot_vec_t                      slot_load;  // payload written by an allocation
  port_idx_t       [NumSlots-1:0] slot_load_port;  // port that allocates
  slot_vec_t                      slot_cause_we;  // fault record written

  // Lookup stage t -> t + 1
  logic            [NumPorts-1:0] s1_valid_q;
  tlb_lookup_req_t [NumPorts-1:0] s1_req_q;
  entry_vec_t      [NumPorts-1:0] s1_match_q;
  logic            [NumPorts-1:0] s1_hit_q;  // some entry matches
  entry_vec_t      [NumPorts-1:0] match;
  // What the checks of the response cycle see: the registered lookup, or with CombLookup the
  // lookup of this cycle.
  logic            [NumPorts-1:0] s1_valid;
  tlb_lookup_req_t [NumPorts-1:0] s1_req;
  entry_vec_t      [NumPorts-1:0] s1_match;
  logic            [NumPorts-1:0] s1_hit;

  // ---------------------------------------------------------------------------------------------
  // Cycle t: VPN compare with every entry
  // ---------------------------------------------------------------------------------------------
  entry_vec_t                     ctx_ok;  // ASID equal or global (from registers)
  entry_vec_t                     entry_change;  // valid or content changes at edge
  logic                           refill_fill;  // a Fill is written this cycle

  always_comb begin : context_match
    for (int unsigned e = 0; e < Entries; e++) begin
      ctx_ok[e] = valid_q[e] && !entry_bad[e] && (entry_q[e].g || (entry_q[e].asid == ctrl_i.asid));
    end
  end

  always_comb begin : vpn_match
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        match[p][e] = ctx_ok[e] &&
            (((entry_q[e].vpn ^ lookup_req_i[p].vaddr[PageOffsetWidth+:VpnWidth]) &
              vpn_cmp_mask(entry_q[e].level)) == '0);
      end
    end
  end

  // A lookup in the cycle of a refill of its page matches the entry written at this edge (the
  // registered vector then selects the new entry): without it, a requester that looks up again
  // exactly when the refill arrives would miss and start the same walk once more. An injected
  // refill is not bypassed: its corrupt word is checked before any lookup may select it.
  entry_vec_t [NumPorts-1:0] fill_match;

  always_comb begin : refill_bypass
    logic ctx;
    ctx = refill_i.entry.g || (refill_i.entry.asid == ctrl_i.asid);
    for (int unsigned p = 0; p < NumPorts; p++) begin
      fill_match[p] = '0;
      if (refill_fill && !inj_fire_o && ctx && (((refill_i.entry.vpn ^
                                   lookup_req_i[p].vaddr[PageOffsetWidth+:VpnWidth]) &
                                  vpn_cmp_mask(
              refill_i.entry.level
          )) == '0)) begin
        fill_match[p] = entry_we;
      end
    end
  end

  // A match on an entry rewritten at this edge is dropped (the lookup then misses).
  always_ff @(posedge clk_i or negedge rst_ni) begin : s1_ctrl_regs
    if (!rst_ni) begin
      s1_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        s1_valid_q[p] <= lookup_req_i[p].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin : s1_data_regs
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (lookup_req_i[p].valid) begin
        s1_req_q[p]   <= lookup_req_i[p];
        s1_match_q[p] <= (match[p] & ~entry_change) | fill_match[p];
        s1_hit_q[p]   <= |((match[p] & ~entry_change) | fill_match[p]);
      end
    end
  end

  // With CombLookup the compare, select and checks are one combinational path in cycle t (a
  // refill written at the end of t is seen by the next lookup; nothing is masked).
  if (CombLookup) begin : gen_comb_lookup
    always_comb begin : lookup_now
      for (int unsigned p = 0; p < NumPorts; p++) begin
        s1_valid[p] = lookup_req_i[p].valid;
        s1_req[p]   = lookup_req_i[p];
        s1_match[p] = match[p];
        s1_hit[p]   = |match[p];
      end
    end
    // The registered copy is used by the t + 1 form only.
    logic unused_s1_regs;
    assign unused_s1_regs = ^{s1_valid_q, s1_req_q, s1_match_q, s1_hit_q, entry_change, fill_match};
  end else begin : gen_reg_lookup
    assign s1_valid = s1_valid_q;
    assign s1_req   = s1_req_q;
    assign s1_match = s1_match_q;
    assign s1_hit   = s1_hit_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle t + 1: select, checks, status
  // ---------------------------------------------------------------------------------------------
  priv_e                      priv;  // effective privilege of this side
  logic                       xlate;  // translation on
  pa_t         [NumPorts-1:0] s1_pa;
  logic        [NumPorts-1:0] pmp_ok;
  vpn_t        [NumPorts-1:0] s1_vpn;
  logic        [NumPorts-1:0] want_miss;  // needs a slot (merge or allocate)
  logic        [NumPorts-1:0] miss_nonspec;  // the walk may set D
  slot_vec_t   [NumPorts-1:0] frec_hit;  // fault record matches
  slot_vec_t   [NumPorts-1:0] pend_hit;  // pending slot has the page
  tlb_status_e [NumPorts-1:0] pre_status;  // status unless a miss
  exc_cause_e  [NumPorts-1:0] pre_cause;
  logic        [NumPorts-1:0] consume;  // fault record reported
  tlb_slot_t   [NumPorts-1:0] frec_idx;
  logic        [NumPorts-1:0] alloc_new;  // port allocates a new slot
  logic        [NumPorts-1:0] alloc_ok;  // port has a slot (new or merged)
  tlb_slot_t   [NumPorts-1:0] alloc_slot;

  assign priv  = eff_priv(ctrl_i, IsInsn);
  assign xlate = ctrl_i.sv39 && (priv != PrivM);

  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_port
    tlb_entry_t sel;
    logic       hit;
    logic       canonical;
    logic       perm_ok;

    // A match registered on an entry found in error in this cycle counts as no match.
    assign s1_vpn[gp] = s1_req[gp].vaddr[PageOffsetWidth+:VpnWidth];
    assign hit        = s1_hit[gp] && !(|(s1_match[gp] & entry_bad));

    // AND-OR select: at most one entry matches (refill keeps entries disjoint).
    always_comb begin : select_entry
      sel = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        sel = sel | (entry_q[e] & {$bits(tlb_entry_t) {s1_match[gp][e]}});
      end
    end

    assign canonical = (&s1_req[gp].vaddr[XLen-1:VaTopLsb]) ||
                       !(|s1_req[gp].vaddr[XLen-1:VaTopLsb]);
    assign perm_ok = pte_allows(
        s1_req[gp].access, priv, sel.r, sel.w, sel.x, sel.u, ctrl_i.sum, ctrl_i.mxr
    );
    assign s1_pa[gp] = xlate ? {merge_ppn(
        sel.ppn, sel.level, s1_vpn[gp]
    ), s1_req[gp].vaddr[PageOffsetWidth-1:0]} : s1_req[gp].vaddr[PAddrWidth-1:0];

    elm_pmp #(
        .Cfg(Cfg)
    ) u_pmp (
        .pmp_i    (ctrl_i.pmp),
        .addr_i   (s1_pa[gp]),
        .size_i   (s1_req[gp].size),
        .access_i (s1_req[gp].access),
        .priv_i   (priv),
        .allowed_o(pmp_ok[gp])
    );

    // Fault records and pending walks of this page.
    always_comb begin : slot_compare
      for (int unsigned s = 0; s < NumSlots; s++) begin
        frec_hit[gp][s] = (slot_state_q[s] == SlotFault) && (slot_vpn_q[s] == s1_vpn[gp]) &&
                          (slot_access_q[s] == s1_req[gp].access);
        pend_hit[gp][s] = ((slot_state_q[s] == SlotRequest) || (slot_state_q[s] == SlotWalk)) &&
                          (slot_vpn_q[s] == s1_vpn[gp]);
      end
    end

    always_comb begin : outcome
      pre_status[gp]   = TlbHit;
      pre_cause[gp]    = access_fault_cause(s1_req[gp].access);
      want_miss[gp]    = 1'b0;
      miss_nonspec[gp] = s1_req[gp].nonspec;
      consume[gp]      = 1'b0;
      frec_idx[gp]     = '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (frec_hit[gp][s]) frec_idx[gp] = tlb_slot_t'(s);
      end
      if (!xlate) begin
        // Bare: the physical address is the virtual address, 56 bits.
        if ((|s1_req[gp].vaddr[XLen-1:PAddrWidth]) || !pmp_ok[gp]) begin
          pre_status[gp] = TlbFault;
        end
      end else if (!canonical) begin
        pre_status[gp] = TlbFault;
        pre_cause[gp]  = page_fault_cause(s1_req[gp].access);
      end else if (hit) begin
        if (!perm_ok) begin
          pre_status[gp] = TlbFault;
          pre_cause[gp]  = page_fault_cause(s1_req[gp].access);
        end else if ((s1_req[gp].access == AccStore) && !sel.d) begin
          if (!ctrl_i.adue) begin
            pre_status[gp] = TlbFault;
            pre_cause[gp]  = page_fault_cause(s1_req[gp].access);
          end else if (!s1_req[gp].nonspec) begin
            pre_status[gp] = TlbNeedHead;
          end else if (|frec_hit[gp]) begin
            // The walk that was to set D faulted (the entry stays): its record answers, or
            // the access would walk again for ever.
            pre_status[gp] = TlbFault;
            pre_cause[gp]  = slot_cause_q[frec_idx[gp]];
            consume[gp]    = !lookup_kill_i[gp] && !flush_i && s1_valid[gp];
          end else begin
            want_miss[gp] = 1'b1;  // the walk sets D
          end
        end else if (!pmp_ok[gp]) begin
          pre_status[gp] = TlbFault;
        end
      end else if ((|frec_hit[gp]) && !IsInsn && !s1_req[gp].nonspec) begin
        // Data side: only the access at the ROB head takes the fault. A younger access to the
        // page (it may be squashed) would otherwise consume the record that the head needs.
        pre_status[gp] = TlbNeedHead;
      end else if (|frec_hit[gp]) begin
        pre_status[gp] = TlbFault;
        pre_cause[gp]  = slot_cause_q[frec_idx[gp]];
        consume[gp]    = !lookup_kill_i[gp] && !flush_i && s1_valid[gp];
      end else begin
        want_miss[gp] = 1'b1;
      end
    end
  end

  // A fault record that any lookup may reclaim (the instruction side has no ordering to keep).
  slot_vec_t reclaim_ok;

  always_comb begin : reclaim_rule
    for (int unsigned s = 0; s < NumSlots; s++) begin
      reclaim_ok[s] = IsInsn || (!wait_i[s] && (slot_access_q[s] != AccStore));
    end
  end

  // Miss slots: merge into a pending slot or the slot of an earlier port, else allocate an idle
  // slot, else reclaim a fault record.
  always_comb begin : allocate
    slot_vec_t taken;
    logic      found;
    found      = 1'b0;
    taken      = '0;
    alloc_new  = '0;
    alloc_ok   = '0;
    alloc_slot = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (want_miss[p] && s1_valid[p] && !lookup_kill_i[p] && !flush_i) begin
        found = 1'b0;
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (pend_hit[p][s] && !found) begin
            found         = 1'b1;
            alloc_slot[p] = tlb_slot_t'(s);
          end
        end
        for (int unsigned q = 0; q < p; q++) begin
          if (alloc_new[q] && (s1_vpn[q] == s1_vpn[p]) && !found) begin
            found         = 1'b1;
            alloc_slot[p] = alloc_slot[q];
          end
        end
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if ((slot_state_q[s] == SlotIdle) && !taken[s] && !found) begin
            found         = 1'b1;
            alloc_new[p]  = 1'b1;
            alloc_slot[p] = tlb_slot_t'(s);
            taken[s]      = 1'b1;
          end
        end
        // A fault record is reclaimed on the data side by the access at the ROB head, or by
        // any access when no live requester waits for it (wait_i low: its load was squashed or
        // has left) and it is a load's: a store comes back from the ROB head for its record.
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if ((slot_state_q[s] == SlotFault) && !taken[s] && !found &&
              (s1_req[p].nonspec || reclaim_ok[s])) begin
            found         = 1'b1;
            alloc_new[p]  = 1'b1;
            alloc_slot[p] = tlb_slot_t'(s);
            taken[s]      = 1'b1;
          end
        end
        alloc_ok[p] = found;
      end
    end
  end

  always_comb begin : responses
    for (int unsigned p = 0; p < NumPorts; p++) begin
      lookup_rsp_o[p].valid  = s1_valid[p];
      lookup_rsp_o[p].pa     = s1_pa[p];
      lookup_rsp_o[p].cause  = pre_cause[p];
      // A miss names its slot; a fault record that answers TlbNeedHead names the record's slot
      // (the requester waits there for the ROB head and keeps the record with wait_i).
      lookup_rsp_o[p].slot   = want_miss[p] ? alloc_slot[p] : frec_idx[p];
      lookup_rsp_o[p].status = pre_status[p];
      if (want_miss[p]) begin
        lookup_rsp_o[p].status = alloc_ok[p] ? TlbMiss : TlbMissFull;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Miss request to elm_mmu: lowest slot in Request
  // ---------------------------------------------------------------------------------------------
  // A request offered and not accepted stays selected (payload held until ready), even if a
  // lower slot enters Request meanwhile.
  tlb_slot_t req_slot;
  logic      req_valid;
  logic      req_hold_q;
  tlb_slot_t req_hold_slot_q;

  always_comb begin : request_select
    req_valid = 1'b0;
    req_slot  = '0;
    if (req_hold_q) begin
      req_valid = 1'b1;
      req_slot  = req_hold_slot_q;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if ((slot_state_q[s] == SlotRequest) && !req_valid) begin
          req_valid = 1'b1;
          req_slot  = tlb_slot_t'(s);
        end
      end
    end
    miss_req_o.valid   = req_valid;
    miss_req_o.vpn     = slot_vpn_q[req_slot];
    miss_req_o.access  = slot_access_q[req_slot];
    miss_req_o.priv    = slot_priv_q[req_slot];
    miss_req_o.nonspec = slot_nonspec_q[req_slot];
    miss_req_o.stale   = slot_stale_q[req_slot];
    miss_req_o.slot    = req_slot;
  end

  // Translation context of the queued requests: a request still in SlotRequest when satp (mode,
  // ASID or root) changes (satp_change_i, from elm_mmu) belongs to the old context and is sent
  // marked stale; the walker answers it Retry without reading a page table. The request offered
  // in the cycle of the change keeps its payload (held until ready): elm_mmu_l2 marks it from
  // the change itself.
  always_comb begin : stale_next
    slot_stale_d = slot_stale_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (satp_change_i && (slot_state_q[s] == SlotRequest) &&
          !(req_valid && (req_slot == tlb_slot_t'(s)))) begin
        slot_stale_d[s] = 1'b1;
      end
      if (slot_load[s]) slot_stale_d[s] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : req_hold_regs
    if (!rst_ni) begin
      req_hold_q      <= 1'b0;
      req_hold_slot_q <= '0;
    end else begin
      req_hold_q      <= req_valid && !miss_ready_i;
      req_hold_slot_q <= req_slot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  assign refill_fill = refill_i.valid && (refill_i.result == RefillFill) && !sfence_i.valid;

  always_comb begin : slot_next
    slot_state_d   = slot_state_q;
    slot_orphan_d  = slot_orphan_q;
    slot_load      = '0;
    slot_load_port = '0;
    slot_cause_we  = '0;
    // Refill of an accepted walk.
    if (refill_i.valid) begin
      if ((refill_i.result == RefillFault) && !slot_orphan_q[refill_i.slot]) begin
        slot_state_d[refill_i.slot]  = SlotFault;
        slot_cause_we[refill_i.slot] = 1'b1;
      end else begin
        slot_state_d[refill_i.slot] = SlotIdle;
      end
    end
    // Request accepted.
    if (req_valid && miss_ready_i) begin
      slot_state_d[req_slot] = SlotWalk;
    end
    // Fault records reported.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (consume[p]) slot_state_d[frec_idx[p]] = SlotIdle;
    end
    // New misses (overrides a record consumed or reclaimed in the same cycle).
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (alloc_new[p]) begin
        slot_state_d[alloc_slot[p]]   = SlotRequest;
        slot_orphan_d[alloc_slot[p]]  = 1'b0;
        slot_load[alloc_slot[p]]      = 1'b1;
        slot_load_port[alloc_slot[p]] = port_idx_t'(p);
      end
    end
    // Flush and SFENCE.VMA drop fault records; a flush orphans pending walks.
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if ((flush_i || sfence_i.valid) && (slot_state_d[s] == SlotFault)) begin
        slot_state_d[s] = SlotIdle;
      end
      if (flush_i && ((slot_state_d[s] == SlotRequest) || (slot_state_d[s] == SlotWalk))) begin
        slot_orphan_d[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : slot_ctrl_regs
    if (!rst_ni) begin
      slot_state_q  <= {NumSlots{SlotIdle}};
      slot_orphan_q <= '0;
      slot_stale_q  <= '0;
    end else begin
      slot_state_q  <= slot_state_d;
      slot_orphan_q <= slot_orphan_d;
      slot_stale_q  <= slot_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin : slot_data_regs
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_load[s]) begin
        slot_vpn_q[s]     <= s1_vpn[slot_load_port[s]];
        slot_access_q[s]  <= s1_req[slot_load_port[s]].access;
        slot_priv_q[s]    <= priv;
        slot_nonspec_q[s] <= miss_nonspec[slot_load_port[s]];
      end
      if (slot_cause_we[s]) begin
        slot_cause_q[s] <= refill_i.cause;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entries: refill write, SFENCE.VMA, check and injection
  // ---------------------------------------------------------------------------------------------
  elm_utlb_entries #(
      .Entries(Entries)
  ) u_entries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_i      (refill_fill),
      .fill_entry_i(refill_i.entry),
      .sfence_i    (sfence_i),
      .valid_o     (valid_q),
      .entry_o     (entry_q),
      .check_o     (check_q),
      .bad_o       (entry_bad),
      .we_o        (entry_we),
      .change_o    (entry_change),
      .inj_i       (inj_i),
      .inj_fire_o  (inj_fire_o),
      .err_o       (err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status
    status_o = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      status_o.slot_busy[s] = (slot_state_q[s] == SlotRequest) || (slot_state_q[s] == SlotWalk);
      // Free for any requester: idle, or a record that any lookup may reclaim (the access at
      // the ROB head may also reclaim every other record: a slot that is not busy).
      if ((slot_state_q[s] == SlotIdle) || ((slot_state_q[s] == SlotFault) && reclaim_ok[s])) begin
        status_o.slot_free = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Entries < 2 || Entries > 32) begin : gen_chk_entries
    $fatal(1, "elm_utlb: Entries must be 2..32");
  end
  if (NumPorts < 1 || NumPorts > 2) begin : gen_chk_ports
    $fatal(1, "elm_utlb: NumPorts must be 1..2");
  end
  if (NumSlots < 1 || NumSlots > MaxTlbSlots) begin : gen_chk_slots
    $fatal(1, "elm_utlb: NumSlots must be 1..MaxTlbSlots");
  end

`ifndef SYNTHESIS
  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_port_sva
    a_match_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid[gp] |-> $onehot0(s1_match[gp]))
    else $error("elm_utlb: two entries match one lookup");
    a_rsp_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid[gp] |-> !$isunknown(
        lookup_rsp_o[gp].status
    ))
    else $error("elm_utlb: unknown lookup status");
    // A hit under translation uses a word whose check bits agree with it (computed here from
    // the selected entry and check bits, apart from the array's own check).
    tlb_entry_t sva_sel;
    check_t     sva_chk;
    always_comb begin : sva_select
      sva_sel = '0;
      sva_chk = '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        sva_sel = sva_sel | (entry_q[e] & {$bits(tlb_entry_t) {s1_match[gp][e]}});
        sva_chk = sva_chk | (check_q[e] & {CheckWidth{s1_match[gp][e]}});
      end
    end
    check_t sva_recheck;
    assign sva_recheck = code_check(code_data_t'(sva_sel));
    a_hit_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (s1_valid[gp] && xlate && (lookup_rsp_o[gp].status == TlbHit)) |->
        (sva_chk == sva_recheck))
    else $error("elm_utlb: a lookup hit an entry that fails its check");
  end

  // TlbMissFull only when every slot is busy, held by a record that this lookup may not reclaim,
  // or taken by a lower port in the same cycle.
  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_full_sva
    slot_vec_t sva_taken;
    slot_vec_t sva_usable;
    always_comb begin : sva_full_slots
      sva_taken = '0;
      for (int q = 0; q < int'(gp); q++) begin
        if (alloc_new[q]) sva_taken[alloc_slot[q]] = 1'b1;
      end
      for (int unsigned s = 0; s < NumSlots; s++) begin
        sva_usable[s] = !sva_taken[s] && ((slot_state_q[s] == SlotIdle) ||
            ((slot_state_q[s] == SlotFault) && (s1_req[gp].nonspec || reclaim_ok[s])));
      end
    end
    a_full_no_usable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (s1_valid[gp] && !lookup_kill_i[gp] && !flush_i && (lookup_rsp_o[gp].status == TlbMissFull))
        |-> (sva_usable == '0))
    else $error("elm_utlb: TlbMissFull while a slot could be allocated or reclaimed");
  end

  a_refill_slot_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_i.valid |-> (slot_state_q[refill_i.slot] == SlotWalk))
  else $error("elm_utlb: refill for a slot without an accepted walk");
  a_refill_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_i.valid |-> (32'(refill_i.slot) < NumSlots))
  else $error("elm_utlb: refill slot out of range");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (miss_req_o.valid && !miss_ready_i) |=> ($stable(
      miss_req_o
  ) && miss_req_o.valid))
  else $error("elm_utlb: miss request changed before it was accepted");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {miss_req_o.valid, s1_valid, valid_q, slot_state_q, err_o.valid, inj_fire_o}
  ))
  else $error("elm_utlb: unknown control state");
`endif

endmodule : elm_utlb
