// mmu_tb_miss_mon: monitor of one micro-TLB's miss request and refill (the interface between
// elm_utlb and elm_mmu of doc/units/mmu.rst). Records each accepted request with the
// translation context of its acceptance cycle and checks its one refill against the reference
// walk: Fill with the leaf's page size, page number, permissions and global bit, the A bit (and
// D for a store at the ROB head) already in memory; Fault with the cause (or a Fill with D clear
// for a store to a page with D clear while hardware update is off); Retry exactly when an
// SFENCE.VMA came after the acceptance (up to the refill cycle), or translation was off for
// the access at the acceptance (a request queued before satp.MODE became Bare reads no page
// table and fills nothing), or satp (mode, ASID, root) changed while the request was queued
// (after the lookup response that allocated its slot, up to the acceptance; allocations are
// told by the bench from the port responses, note_alloc). A walk accepted before a satp change
// keeps the context of its acceptance. A request whose allocation was not seen (after a reset
// or in the directed sequence) takes either answer (counted).
// Also: valid/ready with the payload held, no acceptance in an SFENCE.VMA cycle, one
// outstanding request per slot.
typedef class mmu_tb_ctrl;

class mmu_tb_miss_mon;
  string side;
  int unsigned num_slots;
  mmu_tb_model model;
  mmu_tb_mem mem;
  mmu_tb_ctrl ctrl;
  walk_req_t out[MaxTlbSlots];
  utlb_miss_req_t held;
  bit held_valid;
  // Statistics
  int unsigned n_acc;
  int unsigned n_fill[3];
  int unsigned n_fault;
  int unsigned n_retry;
  int unsigned n_retry_bare;  // Retry for translation off at the acceptance
  int unsigned n_retry_queued;  // Retry for a satp change while the request was offered
  int unsigned n_unsure;  // allocation not seen and satp changed: either answer
  longint alloc_cyc[MaxTlbSlots];  // response cycle of the allocation of the slot's request
  bit pending[MaxTlbSlots];  // allocated, not yet refilled
  int unsigned n_skipped;
  int unsigned n_nonspec_st;
  longint last_quiet;
  int unsigned n_l2_hit;  // fills without a PTE read during the request
  longint l2_lat_min = 1000;  // last cycle without a slot in Request or Walk

  function new(string s, int unsigned slots, mmu_tb_model md, mmu_tb_mem m, mmu_tb_ctrl c);
    side      = s;
    num_slots = slots;
    model     = md;
    mem       = m;
    ctrl      = c;
    reset();
  endfunction

  function void reset();
    foreach (out[k]) out[k].valid = 1'b0;
    foreach (alloc_cyc[k]) alloc_cyc[k] = -1;
    foreach (pending[k]) pending[k] = 1'b0;
    held_valid = 1'b0;
  endfunction

  function bit busy();
    foreach (out[k]) if (out[k].valid) return 1'b1;
    return 1'b0;
  endfunction

  function string req_str(walk_req_t r);
    string a = $sformatf(
        "%s vpn %h (va %h) %s priv %0d nonspec %0d",
        side,
        r.vpn,
        canon(
            u64'(r.vpn) << 12
        ),
        acc_name(
            r.access
        ),
        r.priv,
        r.nonspec
    );
    return {
      a,
      $sformatf(
          " acc cyc %0d asid %h root %h sum %0d mxr %0d adue %0d",
          r.cycle,
          r.asid,
          r.root_ppn,
          r.sum,
          r.mxr,
          r.adue
      )
    };
  endfunction

  function void check_refill(longint cycle, utlb_refill_t rf, walk_req_t r, mmu_ctrl_t c);
    xlat_t      m;
    tlb_entry_t e = rf.entry;
    u64         va = canon(u64'(r.vpn) << 12);
    bit         sf_stale = ctrl.last_sfence > r.cycle;
    bit         stale = sf_stale || r.bare || r.queued;
    vpn_t       vmask;
    u64         low;
    if (traced(va)) begin
      $display("trace cyc %0d refill slot %0d %s cause %s ppn %h level %0d: %s", cycle, rf.slot,
               rf.result.name(), rf.cause.name(), e.ppn, e.level, req_str(r));
    end
    if (r.unsure && !stale) begin
      n_unsure++;
      if (rf.result == RefillRetry) return;
    end
    if (stale) begin
      if (rf.result != RefillRetry) begin
        tb_fail($sformatf(
                "cyc %0d refill %s (SFENCE.VMA cyc %0d, satp change cyc %0d, bare %0d): %s, got %s",
                cycle,
                req_str(
                    r
                ),
                ctrl.last_sfence,
                ctrl.last_satp_change,
                r.bare,
                "expected Retry",
                rf.result.name()
                ));
      end
      n_retry++;
      if (r.bare) n_retry_bare++;
      else if (r.queued && !sf_stale) n_retry_queued++;
      return;
    end
    if (rf.result == RefillRetry) begin
      tb_fail($sformatf(
              "cyc %0d refill %s: Retry without an SFENCE.VMA, translation off or satp change",
              cycle,
              req_str(
                  r
              )
              ));
    end
    if (ctrl.touched(va, va + PageBytes - 1, r.cycle)) begin
      n_skipped++;
      return;
    end
    m = model.walk(r.vpn, r.root_ppn, r.access, r.priv, r.sum, r.mxr, r.adue, c.pmp, r.nonspec);
    // With hardware update off, an L2 TLB entry (A set) of a store whose PTE has D clear may be
    // refilled with D clear: the micro-TLB then answers the page fault itself.
    if (m.fault && m.reason == RsnNoAdue && m.leaf[PteA] && rf.result == RefillFill && !e.d) begin
      m.fault = 1'b0;
    end
    if (m.fault) begin
      if (rf.result != RefillFault || rf.cause != m.cause) begin
        tb_fail($sformatf(
                "cyc %0d refill %s: expected Fault %s (%s), got %s cause %s ppn %h level %0d",
                cycle,
                req_str(
                    r
                ),
                m.cause.name(),
                m.reason.name(),
                rf.result.name(),
                rf.cause.name(),
                e.ppn,
                e.level
                ));
      end
      n_fault++;
      return;
    end
    if (rf.result != RefillFill) begin
      tb_fail($sformatf(
              "cyc %0d refill %s: expected Fill (leaf %h at %h, level %0d), got %s cause %s",
              cycle,
              req_str(
                  r
              ),
              m.leaf,
              m.leaf_addr,
              m.level,
              rf.result.name(),
              rf.cause.name()
              ));
    end
    vmask = (m.level == 0) ? '1 : ((m.level == 1) ? 27'h7FF_FE00 : 27'h7FC_0000);
    low   = level_bytes(m.level) / PageBytes - 1;
    if (int'(e.level) != m.level || ((e.vpn ^ r.vpn) & vmask) != 0 ||
        (!e.g && e.asid != r.asid) || e.g != m.g ||
        u64'(e.ppn) != (u64'(m.leaf[53:10]) & ~low) ||
        {e.u, e.x, e.w, e.r} != m.leaf[PteU:PteR] || (e.d && !m.leaf[PteD]) ||
        (r.access == AccStore && r.nonspec && r.adue && !e.d) || !m.leaf[PteA]) begin
      tb_fail({
              $sformatf(
                  "cyc %0d refill %s: Fill vpn %h asid %h g %0d level %0d ppn %h",
                  cycle,
                  req_str(
                      r
                  ),
                  e.vpn,
                  e.asid,
                  e.g,
                  e.level,
                  e.ppn
              ),
              $sformatf(
                  " uxwr %b d %0d; memory has leaf %h at %h level %0d g %0d",
                  {
                    e.u, e.x, e.w, e.r
                  },
                  e.d,
                  m.leaf,
                  m.leaf_addr,
                  m.level,
                  m.g
              )
              });
    end
    n_fill[m.level]++;
    // No PTE read while the request was open: answered from the L2 TLB.
    if (n_ptw_reads == r.reads) begin
      n_l2_hit++;
      if (cycle - r.cycle < l2_lat_min) l2_lat_min = cycle - r.cycle;
    end
  endfunction

  // A lookup response of this cycle that allocates a miss slot (TlbMiss, not killed, no flush),
  // told before the refills of the cycle: a TlbMiss naming a slot with a request not yet
  // refilled merges into it (a slot refilled in this cycle is not free before the next).
  function void note_alloc(longint cycle, int slot);
    if (slot < 0 || slot >= int'(num_slots) || pending[slot]) return;
    pending[slot]   = 1'b1;
    alloc_cyc[slot] = cycle;
  endfunction

  // Negedge + 1: refill of this cycle, then the request handshake at the coming clock edge.
  function void sample (longint cycle, utlb_miss_req_t req, logic ready, utlb_refill_t rf,
                        mmu_ctrl_t c, bit sfence_now, bit slots_quiet);
    if (rf.valid) begin
      if (int'(rf.slot) >= int'(num_slots) || !out[rf.slot].valid) begin
        tb_fail($sformatf(
                "cyc %0d %s refill for slot %0d without an accepted request", cycle, side, rf.slot
                ));
      end
      check_refill(cycle, rf, out[rf.slot], c);
      out[rf.slot].valid = 1'b0;
      pending[rf.slot]   = 1'b0;
    end
    if (held_valid && (!req.valid || req != held)) begin
      tb_fail($sformatf("cyc %0d %s miss request dropped or changed before ready", cycle, side));
    end
    if (slots_quiet) last_quiet = cycle;
    if (req.valid && !held_valid) begin
      // A new request carries the effective privilege of its access type (checked when the
      // control state has not changed since the slots were last all idle, hence since the
      // lookup that allocated the slot).
      if ((side == "I") != (req.access == AccFetch)) begin
        tb_fail($sformatf(
                "cyc %0d %s miss request with access %s", cycle, side, acc_name(req.access)));
      end
      if (ctrl.last_ctrl_change + 2 < last_quiet && req.priv != mmu_tb_model::eff_priv(
              c, req.access
          )) begin
        tb_fail($sformatf(
                "cyc %0d %s miss request vpn %h: priv %0d, effective privilege %0d",
                cycle,
                side,
                req.vpn,
                req.priv,
                mmu_tb_model::eff_priv(
                    c, req.access
                )
                ));
      end
    end
    held_valid = req.valid && !ready;
    held       = req;
    if (!(req.valid && ready)) return;
    if (sfence_now) begin
      tb_fail($sformatf("cyc %0d %s miss request accepted in the SFENCE.VMA cycle", cycle, side));
    end
    if (int'(req.slot) >= int'(num_slots) || out[req.slot].valid) begin
      tb_fail($sformatf(
              "cyc %0d %s miss request for slot %0d, busy or absent", cycle, side, req.slot));
    end
    out[req.slot] = '{
        1'b1,
        req.vpn,
        req.access,
        req.priv,
        req.nonspec,
        cycle,
        c.asid,
        c.root_ppn,
        c.sum,
        c.mxr,
        c.adue,
        n_ptw_reads,
        !c.sv39 || mmu_tb_model::eff_priv(c, req.access) == PrivM,
        alloc_cyc[req.slot] >= 0 && ctrl.last_satp_change > alloc_cyc[req.slot],
        alloc_cyc[req.slot] < 0 && ctrl.last_satp_change > last_quiet
    };
    alloc_cyc[req.slot] = -1;
    n_acc++;
    if (req.access == AccStore && req.nonspec) n_nonspec_st++;
    if (traced(canon(u64'(req.vpn) << 12))) begin
      $display("trace cyc %0d accepted slot %0d: %s", cycle, req.slot, req_str(out[req.slot]));
    end
  endfunction
endclass
