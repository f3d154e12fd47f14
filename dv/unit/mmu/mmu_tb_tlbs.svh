// mmu_tb_tlbs: reference model of the MMU's translation structures together (instruction and
// data micro-TLBs, L2 TLB, walk cache; doc/units/mmu.rst) and of what one lookup costs: a hit in
// the micro-TLB of its side (no walker read), or a miss answered by the L2 TLB (no walker read),
// or a walk that starts below the deepest walk-cache pointer of its VPN and reads one PTE per
// level down to the leaf (or to the PTE that faults). The page tables are read from the memory
// model as they are; a walk inserts every pointer it reads into the walk cache (the level-2
// pointer with its own global bit, the level-1 pointer with its global bit ORed with the one
// above), a translation that does not fault fills the L2 TLB and the micro-TLB (global when the
// leaf or a pointer above it is global), and a fault fills neither.
//
// predict() gives the allowed outcomes of a lookup (micro-TLB state, the walker read counts a
// miss may take); observe() checks the outcome the design showed, counts it as exact (one
// allowed outcome) or bounded, and updates the structures.
class mmu_tb_tlbs;
  typedef struct {
    bit   fault;  // the walk ends in a page fault
    int   level;  // level of the leaf, or of the PTE that faults
    bit   g2;     // the level-2 PTE is a pointer with G set
    bit   g1;     // the level-1 PTE is a pointer with G set
    bit   g;      // the leaf or a pointer above it has G set
    pte_t leaf;   // the leaf PTE
  } path_t;

  typedef struct {
    mmu_tb_tlbm::state_e utlb;  // the micro-TLB of the side holds the translation
    bit reads_ok[4];  // walker reads that a miss may take (0: the L2 TLB answers)
    int n_ok;  // number of allowed read counts
    path_t p;
  } pred_t;

  mmu_tb_mem mem;
  mmu_tb_tlbm itlb;
  mmu_tb_tlbm dtlb;
  mmu_tb_tlbm l2;
  mmu_tb_tlbm wc;
  // Statistics
  int unsigned n_exact;  // lookups whose outcome was fixed (one allowed outcome)
  int unsigned n_bound;  // lookups with several allowed outcomes
  int unsigned n_utlb_hit;
  int unsigned n_utlb_miss;
  int unsigned n_l2_hit;
  int unsigned n_l2_miss;
  int unsigned n_wc_start[3];  // walks by start level: 0 after a level-1 pointer, 1, 2 (root)
  int unsigned n_reads;  // walker reads of the observed misses
  int unsigned n_faults;

  function new(mmu_tb_mem m, int unsigned itlb_n, int unsigned dtlb_n, int unsigned l2_n,
               int unsigned l2_ways, int unsigned wc_n);
    mem  = m;
    itlb = new("instruction micro-TLB", mmu_tb_tlbm::KindUtlb, itlb_n, itlb_n);
    dtlb = new("data micro-TLB", mmu_tb_tlbm::KindUtlb, dtlb_n, dtlb_n);
    l2   = new("L2 TLB", mmu_tb_tlbm::KindL2, l2_n, l2_ways);
    wc   = new("walk cache", mmu_tb_tlbm::KindWalk, wc_n, wc_n);
  endfunction

  function void sfence(bit rs1_nz, bit rs2_nz, u64 vaddr, asid_t asid);
    u64 vpn = (vaddr >> 12) & 64'h7FF_FFFF;
    itlb.sfence(rs1_nz, rs2_nz, vpn, asid);
    dtlb.sfence(rs1_nz, rs2_nz, vpn, asid);
    l2.sfence(rs1_nz, rs2_nz, vpn, asid);
    wc.sfence(rs1_nz, rs2_nz, vpn, asid);
  endfunction

  // The Sv39 walk of va from the root, as far as the structures need it.
  function path_t path(u64 va, ppn_t root);
    path_t r;
    u64    a = u64'(root) << 12;
    pte_t  p;
    r = '{default: 0};
    for (int i = 2; i >= 0; i--) begin
      p = mem.read(a + ((va >> (12 + 9 * i)) & 64'h1FF) * 8);
      r.level = i;
      if (!p[PteV] || (!p[PteR] && p[PteW]) || p[63:54] != 0) begin
        r.fault = 1'b1;
        return r;
      end
      if (p[PteR] || p[PteX]) begin
        r.leaf = p;
        r.g    = r.g | p[PteG];
        return r;
      end
      if (i == 0) begin
        r.fault = 1'b1;
        return r;
      end
      if (i == 2) r.g2 = p[PteG];
      else r.g1 = p[PteG];
      r.g = r.g | p[PteG];
      a   = u64'(p[53:10]) << 12;
    end
    return r;
  endfunction

  function pred_t predict(bit insn, u64 va, asid_t asid, ppn_t root);
    pred_t               r;
    u64                  vpn = (va >> 12) & 64'h7FF_FFFF;
    mmu_tb_tlbm          side = insn ? itlb : dtlb;
    mmu_tb_tlbm::state_e l2s;
    mmu_tb_tlbm::state_e k1;
    mmu_tb_tlbm::state_e k2;
    bit                  start                           [3];
    int                  lv;
    r.p = path(va, root);
    lv  = r.p.level;
    foreach (r.reads_ok[i]) r.reads_ok[i] = 1'b0;
    foreach (start[i]) start[i] = 1'b0;
    r.utlb = r.p.fault ? mmu_tb_tlbm::Absent : side.state(vpn, lv, asid);
    l2s = r.p.fault ? mmu_tb_tlbm::Absent : l2.state(vpn, lv, asid);
    if (l2s != mmu_tb_tlbm::Absent) r.reads_ok[0] = 1'b1;
    if (l2s != mmu_tb_tlbm::Held) begin
      k1 = (lv == 0) ? wc.state(vpn, 1, asid) : mmu_tb_tlbm::Absent;
      k2 = (lv <= 1) ? wc.state(vpn, 2, asid) : mmu_tb_tlbm::Absent;
      if (k1 != mmu_tb_tlbm::Absent) start[0] = 1'b1;
      if (k1 != mmu_tb_tlbm::Held) begin
        if (k2 != mmu_tb_tlbm::Absent) start[1] = 1'b1;
        if (k2 != mmu_tb_tlbm::Held) start[2] = 1'b1;
      end
      for (int s = lv; s < 3; s++) if (start[s]) r.reads_ok[s-lv+1] = 1'b1;
    end
    r.n_ok = 0;
    foreach (r.reads_ok[i]) if (r.reads_ok[i]) r.n_ok++;
    return r;
  endfunction

  function string pred_str(pred_t r);
    string s = $sformatf("micro-TLB %s, walker reads allowed:", r.utlb.name());
    foreach (r.reads_ok[i]) if (r.reads_ok[i]) s = {s, $sformatf(" %0d", i)};
    return s;
  endfunction

  // The outcome of one lookup: hit in the micro-TLB, or a miss whose walk took reads walker
  // reads (the refill is a Fill, or a Fault for a page that faults).
  function void observe(bit insn, u64 va, asid_t asid, ppn_t root, bit hit, int reads, string what);
    pred_t      r = predict(insn, va, asid, root);
    u64         vpn = (va >> 12) & 64'h7FF_FFFF;
    mmu_tb_tlbm side = insn ? itlb : dtlb;
    int         lv = r.p.level;
    int         s;
    string      w = $sformatf("%s (%s)", what, pred_str(r));
    if (trace_ptw) $display("trace %s: %s, %0d walker reads", w, hit ? "hit" : "miss", reads);
    if (r.utlb == mmu_tb_tlbm::Maybe || (!hit && r.n_ok > 1)) n_bound++;
    else n_exact++;
    if (hit) begin
      if (reads != 0) tb_fail($sformatf("%s: micro-TLB hit with %0d walker reads", w, reads));
      side.observe(vpn, lv, asid, 1'b1, w);
      n_utlb_hit++;
      return;
    end
    n_utlb_miss++;
    if (!r.p.fault) side.observe(vpn, lv, asid, 1'b0, w);
    if (reads < 0 || reads > 3 || !r.reads_ok[reads]) begin
      tb_fail(
          $sformatf(
          "%s: miss took %0d walker reads; %s; %s; %s", w, reads, l2.dump(), wc.dump(), side.dump()
          ));
    end
    n_reads += reads;
    if (reads == 0) begin
      l2.observe(vpn, lv, asid, 1'b1, w);
      n_l2_hit++;
      side.insert(vpn, lv, asid, r.p.g);
      return;
    end
    n_l2_miss++;
    if (!r.p.fault) l2.observe(vpn, lv, asid, 1'b0, w);
    s = reads + lv - 1;
    n_wc_start[s]++;
    if (lv == 0) wc.observe(vpn, 1, asid, s == 0, w);
    if (lv <= 1 && s >= 1) wc.observe(vpn, 2, asid, s == 1, w);
    if (s == 2 && lv < 2) wc.insert(vpn, 2, asid, r.p.g2);
    if (s >= 1 && lv == 0) wc.insert(vpn, 1, asid, r.p.g2 | r.p.g1);
    if (r.p.fault) begin
      n_faults++;
      return;
    end
    l2.insert(vpn, lv, asid, r.p.g);
    side.insert(vpn, lv, asid, r.p.g);
  endfunction
endclass
