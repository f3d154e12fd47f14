// lsu_tb_tlb: model of the data micro-TLB's lookup ports (doc/units/mmu.rst, "Interfaces and
// timing", "Micro-TLB"): a lookup in cycle t is answered in t + 1; a page not held by the model
// answers TlbMiss with a miss slot (merged by page), which is busy for a random walk time and
// then holds the page; TlbMissFull while every slot is busy. The page map: identity for main
// memory pages 0..3 and the device pages, an alias page, a page that faults (TlbNeedHead for a
// lookup that is not at the ROB head, as a fault record answers, TlbFault at the head), and a
// page whose D bit is clear (a store answers TlbNeedHead until a lookup at the head sets D).
// Every other page faults. Held pages are dropped at random (+tlb_evict).
class lsu_tb_tlb;
  elm_tb_rng rng;
  int np;
  int ns;  // miss slots: one per lookup port (doc/units/mmu.rst)
  int evict_pm;  // held pages dropped per thousand cycles
  int walk_max;  // longest walk
  bit held[u64];  // VPN held (hits)
  bit dirty[u64];  // D set (PgDclean pages)
  bit slot_busy[NumTlbSlots];
  u64 slot_vpn[NumTlbSlots];
  int slot_end[NumTlbSlots];
  tlb_lookup_req_t req[MaxPipes];  // lookups of the last cycle
  tlb_lookup_rsp_t rsp[MaxPipes];  // their answers, this cycle
  int rsp_alloc[MaxPipes];  // slot the answer allocates (-1: none)
  int n_miss;
  int n_full;
  int n_needhead;
  int n_fault;

  function new(elm_tb_rng rng, int np);
    this.rng = rng;
    this.np  = np;
    this.ns  = np;
    evict_pm = 5;
    walk_max = 30;
    clear();
  endfunction

  function void clear();
    held.delete();
    dirty.delete();
    for (int s = 0; s < NumTlbSlots; s++) slot_busy[s] = 0;
    for (int p = 0; p < MaxPipes; p++) begin
      req[p] = '0;
      rsp[p] = '0;
      rsp_alloc[p] = -1;
    end
  endfunction

  // Page kind and physical page of a virtual address (the test's page map).
  static function page_kind_e page(u64 va, output u64 pa_page);
    u64 vp;
    vp = va & ~(PageBytes - 1);
    pa_page = vp;
    if (vp >= PoolBase && vp < PoolBase + 4 * PageBytes) return PgMem;
    if (vp == AliasVa) begin
      pa_page = AliasPa;
      return PgMem;
    end
    if (vp == DcleanVa) begin
      pa_page = DcleanPa;
      return PgDclean;
    end
    if (vp == DevBase || vp == DevErrBase) return PgDev;
    return PgFault;
  endfunction

  static function u64 pa_of(u64 va);
    u64 pp;
    void'(page(va, pp));
    return pp | (va & (PageBytes - 1));
  endfunction

  static function bit is_dev(u64 va);
    u64 pp;
    return page(va, pp) == PgDev;
  endfunction

  static function bit is_fault(u64 va);
    u64 pp;
    return page(va, pp) == PgFault;
  endfunction

  // Answers of this cycle to the lookups of the last one (slot allocations wait for kill).
  function void respond(int cycle);
    for (int p = 0; p < np; p++) begin
      tlb_lookup_req_t q;
      tlb_lookup_rsp_t r;
      u64 pp, vpn;
      page_kind_e k;
      q = req[p];
      r = '0;
      rsp_alloc[p] = -1;
      if (q.valid) begin
        r.valid = 1'b1;
        k = page(q.vaddr, pp);
        vpn = q.vaddr >> 12;
        r.pa = pa_t'(pp | (q.vaddr & (PageBytes - 1)));
        if (k == PgFault) begin
          if (q.nonspec) begin
            r.status = TlbFault;
            r.cause  = page_fault_cause(q.access);
            n_fault++;
          end else begin
            r.status = TlbNeedHead;
            r.slot   = '0;
            n_needhead++;
          end
        end else if (!held.exists(vpn)) begin
          int s;
          s = -1;
          for (int i = 0; i < ns; i++) if (slot_busy[i] && slot_vpn[i] == vpn) s = i;
          // Two ports missing on one page in the same cycle share one slot.
          for (int i = 0; i < p; i++)
          if (rsp_alloc[i] >= 0 && (req[i].vaddr >> 12) == vpn) s = rsp_alloc[i];
          if (s < 0) begin
            for (int i = ns - 1; i >= 0; i--) begin
              bit taken;
              taken = 0;
              for (int j = 0; j < p; j++) if (rsp_alloc[j] == i) taken = 1;
              if (!slot_busy[i] && !taken) s = i;
            end
            if (s >= 0) rsp_alloc[p] = s;
          end
          if (s >= 0) begin
            r.status = TlbMiss;
            r.slot   = tlb_slot_t'(s);
            n_miss++;
          end else begin
            r.status = TlbMissFull;
            n_full++;
          end
        end else if (k == PgDclean && q.access == AccStore && !dirty.exists(vpn)) begin
          if (q.nonspec) begin
            dirty[vpn] = 1;
            r.status   = TlbHit;
          end else begin
            r.status = TlbNeedHead;
            r.slot   = '0;
            n_needhead++;
          end
        end else begin
          r.status = TlbHit;
        end
      end
      rsp[p] = r;
    end
  endfunction

  // DC1 kill of this cycle's lookups: a killed lookup allocates no slot.
  function void commit(logic [MaxPipes-1:0] kill, int cycle);
    for (int p = 0; p < np; p++) begin
      if (rsp_alloc[p] >= 0 && !kill[p] && !slot_busy[rsp_alloc[p]]) begin
        slot_busy[rsp_alloc[p]] = 1;
        slot_vpn[rsp_alloc[p]]  = req[p].vaddr >> 12;
        slot_end[rsp_alloc[p]]  = cycle + int'(rng.range(2, walk_max));
      end
    end
  endfunction

  function tlb_status_t status();
    tlb_status_t st;
    st = '0;
    for (int s = 0; s < ns; s++) begin
      st.slot_busy[s] = slot_busy[s];
      if (!slot_busy[s]) st.slot_free = 1'b1;
    end
    return st;
  endfunction

  // End of a cycle: walks that end fill their page; held pages age out.
  function void tick(int cycle);
    for (int s = 0; s < NumTlbSlots; s++) begin
      if (slot_busy[s] && cycle >= slot_end[s]) begin
        slot_busy[s] = 0;
        held[slot_vpn[s]] = 1;
      end
    end
    if (held.size() != 0 && rng.range(0, 999) < evict_pm) begin
      u64 keys[$];
      u64 k;
      foreach (held[v]) keys.push_back(v);
      k = keys[rng.range(0, keys.size()-1)];
      held.delete(k);
      if (dirty.exists(k)) dirty.delete(k);
    end
  endfunction
endclass
