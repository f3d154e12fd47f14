// mmu_tb_ctrl: the control sequencer, in place of commit and the CSR file. Drives mmu_ctrl_t,
// SFENCE.VMA and flush, and changes the page tables as a kernel would:
// - a PTE change (leaf: new translation, permissions, A/D cleared or set, a fault; pointer:
//   made faulting or restored) followed within 25 cycles by an SFENCE.VMA that covers it
//   (vaddr and ASID, vaddr, ASID or all, as the specification requires for the kind of entry);
//   lookups of the changed range wait until the cycle after that SFENCE.VMA;
// - SFENCE.VMA of the four forms at random, of this and of other ASIDs;
// - control changes with a flush (privilege, MPRV/MPP, SUM, MXR, satp mode and ASID), with no
//   lookup in the cycle before and in the flush cycle (those would belong to squashed
//   instructions), so that a lookup and its response see one control state;
// - PMP and hardware A/D update changes once the MMU is idle, PMP followed by SFENCE.VMA of all;
// - flushes, which also squash the requesters' accesses at random.
// It also picks the virtual addresses of new accesses: pages of the current address space at
// both ends and near PMP boundaries, non-canonical and unmapped addresses, bare addresses.
class mmu_tb_ctrl;
  mmu_tb_rng rng;
  mmu_tb_pt pt;
  mmu_tb_model model;
  mmu_tb_port ports[$];
  mmu_tb_ptw ptw;
  mmu_ctrl_t c;
  sfence_req_t sf;
  logic flush;
  int asid_idx;
  bit hold;
  flux_t flux[$];
  u64 bounds[$];
  longint last_sfence;
  longint last_ctrl_change;
  longint last_satp_change;  // last cycle satp (mode, ASID or root) changed
  int unsigned n_satp;  // satp changes
  bit ctrl_pending;
  mmu_ctrl_t next_c;
  int next_asid_idx;
  bit sf_plan;
  longint sf_cycle;
  sfence_req_t sf_req;
  int sf_flux;
  int q_state;  // 0: none, 1: waiting for the MMU to be idle, 2: PMP, until its fence
  int q_kind;  // 0: PMP, 1: A/D update
  longint q_start;
  u64 recent[$];  // pages of recent translated hits (locality)
  int unsigned mod_rate;  // per 10000 cycles
  int unsigned sf_rate;
  int unsigned ctrl_rate;
  int unsigned q_rate;
  int unsigned flush_rate;
  // Statistics
  int unsigned n_mod;
  int unsigned n_sf[4];  // all, asid, vaddr, both
  int unsigned n_ctrl;
  int unsigned n_pmp;
  int unsigned n_adue;
  int unsigned n_flush;
  int unsigned n_pmp_locked;
  int unsigned n_sf_cas;

  function new(mmu_tb_rng r, mmu_tb_pt p, mmu_tb_model m);
    rng        = r;
    pt         = p;
    model      = m;
    mod_rate   = 30;
    sf_rate    = 20;
    ctrl_rate  = 20;
    q_rate     = 5;
    flush_rate = 20;
    c          = '0;
    c.priv     = PrivS;
    c.sv39     = 1'b1;
    c.mpp      = PrivU;
    c.sum      = rng.chance(1, 2);
    c.adue     = 1'b1;
    c          = with_asid(c, 0);
    asid_idx   = 0;
    gen_pmp();
    reset();
  endfunction

  function void reset();
    flux.delete();
    sf           = '0;
    flush        = 1'b0;
    hold         = 1'b0;
    ctrl_pending = 1'b0;
    sf_plan      = 1'b0;
    q_state      = 0;
  endfunction

  function mmu_ctrl_t with_asid(mmu_ctrl_t x, int k);
    x.asid     = pt.asids[k];
    x.root_ppn = pt.roots[k];
    return x;
  endfunction

  function string ctrl_str();
    return $sformatf(
        "priv %s %s asid %h mprv %0d mpp %s sum %0d mxr %0d adue %0d",
        c.priv.name(),
        c.sv39 ? "Sv39" : "Bare",
        c.asid,
        c.mprv,
        c.mpp.name(),
        c.sum,
        c.mxr,
        c.adue
    );
  endfunction

  // ---------------------------------------------------------------------------------------------
  // PMP: a few regions of every mode near the zone of the leaves and the page tables, usually a
  // last region that allows everything, sometimes locked regions.
  // ---------------------------------------------------------------------------------------------
  function u64 pmp_focus();
    unique case (rng.below(
        10
    ))
      0, 1, 2, 3, 4, 5: return ZoneBase + u64'(rng.below(int'(ZoneBytes)));
      6: return rng.chance(1, 2) ? PtPoolBase + u64'(rng.below(32'h2_0000)) : ZoneBase;
      7: return u64'(rng.below(32'h10_0000));
      8: return 64'h8000_0000 + (u64'(rng.below(1024)) << 21);
      default: return rng.next() & 64'h00FF_FFFF_FFFF_FFFF;
    endcase
  endfunction

  // The shared root entries are copies in every root; a global translation walked through one
  // copy serves every ASID. PMP must treat the copies alike, or the outcome of a walk would
  // depend on which address space filled the walk cache.
  function bit pmp_consistent(pmp_csr_t p);
    foreach (pt.sites[i]) begin
      if (pt.sites[i].root_shared) begin
        u64 off = pt.sites[i].addr & 64'hFFF;
        bit ok0 = mmu_tb_pmp::allows(p, (u64'(pt.roots[0]) << 12) + off, 8, AccLoad, PrivS);
        foreach (pt.roots[k]) begin
          if (mmu_tb_pmp::allows(p, (u64'(pt.roots[k]) << 12) + off, 8, AccLoad, PrivS) != ok0)
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function void gen_pmp();
    pmp_csr_t p;
    bit       roots_ok = rng.chance(7, 8);  // mostly, the walker may read the root tables
    for (int t = 0; t < 50; t++) begin
      p = gen_pmp_regions();
      if (pmp_consistent(
              p
          ) && (!roots_ok || mmu_tb_pmp::allows(
              p, u64'(pt.roots[0]) << 12, 8, AccLoad, PrivS
          ))) begin
        break;
      end
    end
    if (!pmp_consistent(p)) begin
      p = '0;
      p.cfg[0].mode = PmpNapot;
      p.addr[0] = '1;
      p.cfg[0].r = 1'b1;
      p.cfg[0].w = 1'b1;
      p.cfg[0].x = 1'b1;
    end
    c.pmp = p;
    bounds.delete();
    for (int i = 0; i < MaxPmpRegions; i++) begin
      u64 lo;
      u64 hi;
      if (p.cfg[i].l && p.cfg[i].mode != PmpOff) n_pmp_locked++;
      mmu_tb_pmp::region_range(p, i, lo, hi);
      if (p.cfg[i].mode == PmpOff || lo >= hi) continue;
      bounds.push_back(lo);
      bounds.push_back(hi);
    end
  endfunction

  function pmp_csr_t gen_pmp_regions();
    pmp_csr_t p = '0;
    int       n = rng.range(0, 8);
    int       last;
    for (int i = 0; i < n; i++) begin
      u64 a = pmp_focus() >> 2;
      unique case (rng.below(
          20
      ))
        0, 1, 2, 3, 4, 5, 6: begin
          // TOR from the previous address: mostly a small range above it; region 0 starts at 0.
          p.cfg[i].mode = PmpTor;
          if (i == 0 && rng.chance(3, 4)) a = u64'(rng.below(32'h4_0000));
          if (i > 0 && rng.chance(4, 5)) a = u64'(p.addr[i-1]) + u64'(rng.range(1, 4096));
        end
        7, 8, 9, 10: p.cfg[i].mode = PmpNa4;
        default: begin
          int t = rng.chance(1, 8) ? rng.range(17, 22) : rng.range(0, 16);
          p.cfg[i].mode = PmpNapot;
          a = (a & ~((u64'(1) << (t + 1)) - 1)) | ((u64'(1) << t) - 1);
        end
      endcase
      p.addr[i]  = a[PmpAddrWidth-1:0];
      p.cfg[i].r = rng.chance(2, 3);
      p.cfg[i].w = p.cfg[i].r && rng.chance(1, 2);
      p.cfg[i].x = rng.chance(1, 2);
      p.cfg[i].l = rng.chance(1, 8);
    end
    // Usually a last region that allows everything (NAPOT of the whole space or TOR to the top).
    if (rng.chance(6, 7)) begin
      last = rng.chance(1, 2) ? 15 : n;
      if (rng.chance(1, 2)) begin
        p.cfg[last].mode = PmpNapot;
        p.addr[last]     = '1;
      end else begin
        p.cfg[last].mode = PmpTor;
        p.addr[last]     = '1;
      end
      p.cfg[last].r = 1'b1;
      p.cfg[last].w = 1'b1;
      p.cfg[last].x = 1'b1;
      p.cfg[last].l = rng.chance(1, 10);
    end
    return p;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Changed ranges
  // ---------------------------------------------------------------------------------------------
  function bit in_flux(u64 va, longint cycle);
    foreach (flux[k]) begin
      if (va >= flux[k].lo && va <= flux[k].hi &&
          (flux[k].done_cycle == 0 || cycle <= flux[k].done_cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A change of the range was visible to a walk accepted at since.
  function bit touched(u64 lo, u64 hi, longint since);
    foreach (flux[k]) begin
      if (lo <= flux[k].hi && hi >= flux[k].lo &&
          (flux[k].done_cycle == 0 || flux[k].done_cycle >= since)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit flux_recent(longint cycle);
    foreach (flux[k]) begin
      if (flux[k].done_cycle == 0 || flux[k].done_cycle + 4000 >= cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Addresses of new accesses
  // ---------------------------------------------------------------------------------------------
  function u64 page_offset(int i);
    u64   bytes = level_bytes(pt.sites[i].level);
    pte_t v = pt.site_value(i);
    int   k = rng.below(100);
    if (k < 25) return u64'(rng.below(64));
    if (k < 50) return bytes - 64 + u64'(rng.below(64));
    if (k < 75 && v[PteV] && (v[PteR] || v[PteX]) && bounds.size() != 0) begin
      u64 base = (u64'(v[53:10]) << 12) & ~(bytes - 1);
      u64 b = bounds[rng.below(bounds.size())];
      if (b >= base && b - base < bytes) begin
        u64 off = b - base + u64'(rng.below(32)) - 16;
        if (off < bytes) return off;
      end
    end
    return rng.next() & (bytes - 1);
  endfunction

  function bit gen_va(tlb_access_e acc, int size, longint cycle, output u64 va);
    priv_e eff = mmu_tb_model::eff_priv(c, acc);
    bit    on = c.sv39 && eff != PrivM;
    for (int t = 0; t < 8; t++) begin
      int k = rng.below(100);
      if (!on) begin
        if (k < 40 && bounds.size() != 0) begin
          va = bounds[rng.below(bounds.size())] + u64'(rng.below(64)) - 32;
        end else if (k < 60) begin
          va = ZoneBase + u64'(rng.below(int'(ZoneBytes)));
        end else if (k < 70) begin
          va = PtPoolBase + u64'(rng.below(32'h10_0000));
        end else if (k < 95) begin
          va = rng.next() & 64'h00FF_FFFF_FFFF_FFFF;
        end else begin
          va = rng.next() | (u64'(1) << (56 + rng.below(8)));
        end
      end else begin
        int i = pt.pick_site(asid_idx);
        if (k < 3) begin
          va = canon(rng.next()) ^ (u64'(1) << (39 + rng.below(25)));
        end else if (k < 6 || i < 0) begin
          va = canon(rng.next());
        end else if (k < 55 && recent.size() != 0) begin
          va = recent[rng.below(recent.size())] | (rng.next() & (PageBytes - 1));
        end else begin
          va = pt.sites[i].va_lo + page_offset(i);
        end
      end
      va &= ~((u64'(1) << size) - 1);
      if (!in_flux(va, cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  // A translated hit: its page is looked up again often (more pages than micro-TLB entries, so
  // that micro-TLB misses hit in the L2 TLB).
  function void note_hit(u64 va);
    u64 pg = va & ~(PageBytes - 1);
    foreach (recent[k]) if (recent[k] == pg) return;
    recent.push_back(pg);
    if (recent.size() > 48) void'(recent.pop_front());
  endfunction

  function bit ports_use(u64 lo, u64 hi);
    foreach (ports[k]) if (ports[k].busy_va(lo, hi)) return 1'b1;
    return 1'b0;
  endfunction

  function void squash_ports();
    foreach (ports[k]) if (rng.chance(1, 2)) ports[k].squash();
  endfunction

  function sfence_req_t make_sfence(logic [1:0] kind, u64 va, asid_t asid);
    sfence_req_t s;
    s.valid  = 1'b1;
    s.rs1_nz = kind[1];
    s.rs2_nz = kind[0];
    s.vaddr  = kind[1] ? va : rng.next();
    s.asid   = kind[0] ? asid : asid_t'(rng.next());
    return s;
  endfunction

  function void modify(longint cycle);
    for (int t = 0; t < 10; t++) begin
      int i = rng.below(pt.sites.size());
      u64 lo = pt.sites[i].va_lo;
      u64 hi = pt.site_hi(i);
      int kinds[$];
      int kind;
      pte_t v;
      if (ports_use(lo, hi)) continue;
      v = pt.mutate(i);
      pt.write_site(i, v);
      flux.push_back('{lo, hi, cycle, 0});
      // Forms that cover the change (kind bit 1: rs1, bit 0: rs2).
      kinds.push_back(0);
      if (!pt.sites[i].ptr_role) kinds.push_back(2);
      if (!pt.sites[i].shared) kinds.push_back(1);
      if (!pt.sites[i].ptr_role && !pt.sites[i].shared) kinds.push_back(3);
      kind = kinds[rng.below(kinds.size())];
      sf_req = make_sfence(2'(kind), lo + (rng.next() & (hi - lo)), pt.asids[pt.sites[i].asid_idx]);
      sf_plan = 1'b1;
      sf_cycle = cycle + longint'(rng.range(1, 25));
      sf_flux = flux.size() - 1;
      n_mod++;
      return;
    end
  endfunction

  function void random_ctrl();
    next_c        = c;
    next_asid_idx = asid_idx;
    for (int n = rng.range(1, 3); n > 0; n--) begin
      unique case (rng.below(
          5
      ))
        0: begin
          // User mode mostly in the user address spaces (even ASID index).
          int k = rng.below(100);
          int u = (next_asid_idx % 2 == 0) ? 70 : 25;
          next_c.priv = k < u ? PrivU : (k < 93 ? PrivS : PrivM);
        end
        1: begin
          int k = rng.below(3);
          next_c.mprv = rng.chance(1, 4);
          next_c.mpp  = k == 0 ? PrivU : (k == 1 ? PrivS : PrivM);
        end
        2: next_c.sum = !next_c.sum;
        3: next_c.mxr = !next_c.mxr;
        default: begin
          next_c.sv39   = rng.chance(19, 20);
          next_asid_idx = rng.below(pt.num_asids);
          next_c        = with_asid(next_c, next_asid_idx);
        end
      endcase
    end
  endfunction

  // Negedge, before the requesters: this cycle's control state, SFENCE.VMA, flush and hold.
  function void step(longint cycle, bit mmu_idle);
    sf    = '0;
    flush = 1'b0;
    hold  = 1'b0;
    if (!sf_plan) begin
      while (flux.size() != 0 && flux[0].done_cycle != 0 && flux[0].done_cycle + 8000 < cycle) begin
        void'(flux.pop_front());
      end
    end
    if (ctrl_pending) begin
      if (next_c.sv39 != c.sv39 || next_c.asid != c.asid || next_c.root_ppn != c.root_ppn) begin
        last_satp_change = cycle;
        n_satp++;
      end
      c                = next_c;
      asid_idx         = next_asid_idx;
      flush            = 1'b1;
      ctrl_pending     = 1'b0;
      last_ctrl_change = cycle;
      hold             = 1'b1;
      n_ctrl++;
      squash_ports();
    end
    if (sf_plan && cycle >= sf_cycle) begin
      sf      = sf_req;
      sf_plan = 1'b0;
      if (sf_flux >= 0) flux[sf_flux].done_cycle = cycle;
    end
    if (q_state == 2 && !sf_plan && !sf.valid) q_state = 0;
    if (q_state == 1) begin
      if (mmu_idle && cycle >= q_start + 3 && !ctrl_pending && !sf_plan) begin
        flush            = 1'b1;
        last_ctrl_change = cycle;
        if (q_kind == 0) begin
          gen_pmp();
          n_pmp++;
          if (trace_vpn != '1) $display("trace cyc %0d PMP change", cycle);
          sf_req   = make_sfence(0, 0, 0);
          sf_plan  = 1'b1;
          sf_cycle = cycle + longint'(rng.range(1, 3));
          sf_flux  = -1;
          q_state  = 2;
        end else begin
          c.adue = !c.adue || rng.chance(1, 2);
          n_adue++;
          q_state = 0;
        end
        hold = 1'b1;
      end else if (cycle - q_start > 6000) begin
        tb_fail($sformatf("cyc %0d: MMU not idle 6000 cycles after the requesters stopped", cycle));
      end
    end
    if (q_state != 0) begin
      hold = 1'b1;
    end else if (!sf_plan && !ctrl_pending && !sf.valid) begin
      int r = rng.below(10000);
      if (ptw != null && ptw.cas_pending() && sf_rate != 0 && rng.chance(1, 6)) begin
        // SFENCE.VMA during an A/D update: the walk must end with Retry and fill nothing.
        sf = make_sfence(
            2'(rng.below(
                4
            )),
            pt.sites[rng.below(
                pt.sites.size()
            )].va_lo,
            pt.asids[rng.below(
                pt.num_asids)]
        );
        n_sf_cas++;
      end else if (r < int'(mod_rate)) begin
        modify(cycle);
      end else if (r < int'(mod_rate + sf_rate)) begin
        int i = rng.below(pt.sites.size());
        int kind = rng.below(4);
        u64 va = rng.chance(
            3, 4
        ) ? pt.sites[i].va_lo + (rng.next() & (level_bytes(
            pt.sites[i].level
        ) - 1)) : canon(
            rng.next()
        );
        asid_t a = rng.chance(4, 5) ? pt.asids[rng.below(pt.num_asids)] : asid_t'(rng.next());
        sf = make_sfence(2'(kind), va, a);
      end else if (r < int'(mod_rate + sf_rate + ctrl_rate)) begin
        random_ctrl();
        ctrl_pending = 1'b1;
        hold         = 1'b1;
      end else if (r < int'(mod_rate + sf_rate + ctrl_rate + q_rate)) begin
        q_state = 1;
        q_kind  = rng.chance(2, 3) ? 0 : 1;
        q_start = cycle;
        hold    = 1'b1;
      end else if (r < int'(mod_rate + sf_rate + ctrl_rate + q_rate + flush_rate)) begin
        flush = 1'b1;
        n_flush++;
        squash_ports();
      end
    end
    if (flush && trace_vpn != '1) $display("trace cyc %0d flush (%s)", cycle, ctrl_str());
    if (sf.valid) begin
      if (trace_vpn != '1) begin
        $display("trace cyc %0d SFENCE.VMA rs1 %0d rs2 %0d vaddr %h asid %h", cycle, sf.rs1_nz,
                 sf.rs2_nz, sf.vaddr, sf.asid);
      end
      last_sfence = cycle;
      n_sf[{sf.rs1_nz, sf.rs2_nz}]++;
    end
  endfunction
endclass
