// mmu_tb_pt: random Sv39 page tables for several ASIDs in the memory model, and the list of
// page-table entries ("sites") that lookups aim at and that the test changes later.
//
// Layout: every ASID has its own root table. Three root indices (one in each half of the VA
// space and a 1 GiB leaf) are shared: every root holds the same entry there, so the global
// pages (G set in the leaf or in a pointer above it) are the same in every address space, as
// the specification requires of global mappings. The private root indices come from a small
// pool, so that different ASIDs map the same virtual pages differently; each ASID also has a
// 1 GiB leaf at one of two further indices. Below the roots: 1 GiB, 2 MiB and 4 KiB leaves,
// pointers, and faulting entries (V = 0, W without R, reserved bits, pointers with D/A/U or at
// level 0, misaligned superpages), pointers outside main memory and poisoned PTEs.
class mmu_tb_pt;
  typedef struct {
    u64   addr;         // PTE address (in root 0 for a shared root entry)
    int   level;        // level of the table holding the entry (2: root)
    u64   va_lo;        // first VA that the entry covers
    bit   shared;       // reachable from every root
    bit   root_shared;  // an entry of every root
    int   asid_idx;     // owner (private entries)
    bit   ptr_role;     // generated as a pointer (changes toggle it between valid and faulting)
    pte_t orig;         // value at generation
  } site_t;

  mmu_tb_rng   rng;
  mmu_tb_mem   mem;
  int unsigned num_asids;
  asid_t       asids      [$];
  ppn_t        roots      [$];
  site_t       sites      [$];
  u64          next_table;
  int unsigned n_tables;

  function new(mmu_tb_rng r, mmu_tb_mem m);
    rng = r;
    mem = m;
    next_table = PtPoolBase;
  endfunction

  function u64 alloc_table();
    u64 a = next_table;
    next_table += PageBytes;
    n_tables++;
    if (next_table > PtPoolBase + 64'h10_0000) tb_fail("page-table pool exhausted");
    return a;
  endfunction

  function pte_t rsw_bits();
    return pte_t'(rng.below(4)) << 8;
  endfunction

  // A leaf of the level: legal permissions, random U, G (shared only), A, D, RSW and PPN.
  function pte_t gen_leaf(int level, bit shared, int asid_idx = 0);
    pte_t p;
    u64 ppn;
    int perm = rng.below(20);
    logic [2:0] xwr;
    if (perm < 3) xwr = 3'b001;  // R
    else if (perm < 9) xwr = 3'b011;  // RW
    else if (perm < 11) xwr = 3'b100;  // X
    else if (perm < 15) xwr = 3'b101;  // RX
    else xwr = 3'b111;  // RWX
    if (level == 0) begin
      ppn = rng.chance(7, 10) ? (ZoneBase >> 12) +
          u64'(rng.below(int'(ZoneBytes >> 12))) : (rng.next() & ((u64'(1) << PtePpnBits) - 1));
    end else begin
      ppn = rng.chance(6, 10) ?
          64'h8_0000 + u64'(rng.below(2048)) * 512 : (rng.next() & ((u64'(1) << PtePpnBits) - 1));
      ppn &= ~((u64'(1) << (9 * level)) - 1);
      if (rng.chance(1, 6)) ppn |= u64'(rng.range(1, (1 << (9 * level)) - 1));
    end
    p = '0;
    p[PteV] = 1'b1;
    p[PteX:PteR] = xwr;
    // User pages mostly in the user address spaces (even ASID index), kernel pages elsewhere.
    p[PteU] = (!shared && asid_idx % 2 == 0) ? rng.chance(5, 6) : rng.chance(1, 6);
    p[PteG] = shared && rng.chance(2, 5);
    p[PteA] = rng.chance(11, 20);
    p[PteD] = rng.chance(9, 20);
    p |= rsw_bits();
    p[53:10] = ppn[43:0];
    return p;
  endfunction

  // An entry that faults when a walk reads it (never a usable pointer).
  function pte_t gen_bad(int level);
    pte_t p = gen_leaf(0, 1'b0);
    unique case (rng.below(
        4
    ))
      0: p[PteV] = 1'b0;
      1: begin
        p[PteR] = 1'b0;
        p[PteW] = 1'b1;
      end
      2: p[54+rng.below(10)] = 1'b1;
      default: begin
        p[PteX:PteR] = 3'b000;
        p[PteU] = 1'b0;
        p[PteA] = 1'b0;
        p[PteD] = 1'b0;
        if (level > 0) begin
          unique case (rng.below(
              3
          ))
            0: p[PteA] = 1'b1;
            1: p[PteD] = 1'b1;
            default: p[PteU] = 1'b1;
          endcase
        end
      end
    endcase
    return p;
  endfunction

  // A shared root entry is copied into every root; the hardware would set A/D in one copy only,
  // so that the copies would differ. Its leaves have A and D set.
  function pte_t root_shared_ad(pte_t p);
    if (p[PteV] && (p[PteR] || p[PteX])) begin
      p[PteA] = 1'b1;
      p[PteD] = 1'b1;
    end
    return p;
  endfunction

  function pte_t gen_ptr(u64 tbl, bit shared);
    pte_t p = '0;
    p[PteV] = 1'b1;
    p[PteG] = shared && rng.chance(1, 6);
    p |= rsw_bits();
    p[53:10] = tbl[55:12];
    return p;
  endfunction

  // Generates the entry at addr (a table of the level) and, for a pointer, its subtree.
  function pte_t gen_entry(int level, u64 addr, u64 va_lo, bit shared, bit root_shared,
                           int asid_idx, bit force_leaf = 1'b0);
    site_t s;
    pte_t  p;
    int    k = force_leaf ? 80 : rng.below(100);
    int    ptr_pct = (level == 2) ? 75 : ((level == 1) ? 62 : 0);
    int    leaf_pct = (level == 2) ? 15 : ((level == 1) ? 28 : 86);
    s.addr        = addr;
    s.level       = level;
    s.va_lo       = va_lo;
    s.shared      = shared;
    s.root_shared = root_shared;
    s.asid_idx    = asid_idx;
    s.ptr_role    = (k < ptr_pct);
    if (s.ptr_role) begin
      if (rng.chance(1, 25)) begin
        // Pointer outside main memory: the next PTE read is an access fault.
        p = gen_ptr(u64'(rng.range(1, 255)) << 20, shared);
      end else begin
        u64 t = alloc_table();
        int n = (level == 2) ? rng.range(3, 5) : rng.range(3, 6);
        int used[int];
        p = gen_ptr(t, shared);
        for (int j = 0; j < n; j++) begin
          int idx = rng.chance(1, 8) ? (rng.chance(1, 2) ? 0 : 511) : rng.below(512);
          u64 sub = t + u64'(idx) * 8;
          u64 sva = va_lo + u64'(idx) * level_bytes(level - 1);
          if (used.exists(idx)) continue;
          used[idx] = 1;
          mem.write(sub, gen_entry(level - 1, sub, sva, shared, 1'b0, asid_idx));
          if (rng.chance(1, 40)) mem.set_poison(sub);
        end
      end
    end else if (k < ptr_pct + leaf_pct) begin
      p = gen_leaf(level, shared, asid_idx);
      if (root_shared) p = root_shared_ad(p);
    end else begin
      p = gen_bad(level);
    end
    s.orig = p;
    sites.push_back(s);
    return p;
  endfunction

  function bit idx_used(int idx, int a[$]);
    foreach (a[k]) if (a[k] == idx) return 1'b1;
    return 1'b0;
  endfunction

  function void build(int unsigned n_asids);
    int shared_idx[3];
    int pool[7];  // [0..4]: private subtrees, [5..6]: private 1 GiB leaves
    int taken[$];
    num_asids = n_asids;
    shared_idx[0] = rng.below(256);
    shared_idx[1] = 256 + rng.below(256);
    taken = '{shared_idx[0], shared_idx[1]};
    do shared_idx[2] = rng.below(512); while (idx_used(shared_idx[2], taken));
    taken.push_back(shared_idx[2]);
    foreach (pool[i]) begin
      do pool[i] = rng.below(512); while (idx_used(pool[i], taken));
      taken.push_back(pool[i]);
    end
    for (int k = 0; k < int'(n_asids); k++) begin
      asid_t a;
      bit    dup;
      do begin
        a   = (k == 0 && rng.chance(1, 2)) ? '0 : asid_t'(rng.next());
        dup = 1'b0;
        foreach (asids[j]) if (asids[j] == a) dup = 1'b1;
      end while (dup);
      asids.push_back(a);
      roots.push_back(ppn_t'(alloc_table() >> 12));
    end
    // Shared root entries: generated once, written into every root (the third a 1 GiB leaf).
    for (int s = 0; s < 3; s++) begin
      u64 off = u64'(shared_idx[s]) * 8;
      pte_t p = gen_entry(
          2, (u64'(roots[0]) << 12) + off, canon(u64'(shared_idx[s]) << 30), 1'b1, 1'b1, 0, s == 2
      );
      foreach (roots[k]) mem.write((u64'(roots[k]) << 12) + off, p);
    end
    // Private entries: three root indices of the pool per ASID and a 1 GiB leaf.
    for (int k = 0; k < int'(n_asids); k++) begin
      int used[int];
      for (int j = 0; j < 4; j++) begin
        int idx = (j == 3) ? pool[5+rng.below(2)] : pool[rng.below(5)];
        u64 a = (u64'(roots[k]) << 12) + u64'(idx) * 8;
        if (used.exists(idx)) continue;
        used[idx] = 1;
        mem.write(a, gen_entry(2, a, canon(u64'(idx) << 30), 1'b0, 1'b0, k, j == 3));
      end
    end
    ensure_gigapage();
    ensure_megapage();
  endfunction

  // Every page size must be present: without a 1 GiB leaf, one private root entry of the first
  // ASID becomes an aligned 1 GiB leaf (its old subtree stays in the list, unreachable).
  function void ensure_gigapage();
    pte_t p;
    foreach (sites[i]) begin
      p = mem.read(sites[i].addr);
      if (sites[i].level == 2 && !sites[i].ptr_role && p[PteV] && (p[PteR] || p[PteX])) return;
    end
    foreach (sites[i]) begin
      if (sites[i].level == 2 && !sites[i].shared && sites[i].asid_idx == 0) begin
        p = gen_leaf(2, 1'b0);
        p[27:10] = '0;
        mem.write(sites[i].addr, p);
        sites[i].ptr_role = 1'b0;
        sites[i].orig     = p;
        return;
      end
    end
  endfunction

  // Every page size must be present: without a reachable 2 MiB leaf, a level-1 entry below a
  // private root pointer of the first ASID becomes an aligned 2 MiB leaf.
  function void ensure_megapage();
    pte_t p;
    foreach (sites[i]) begin
      p = mem.read(sites[i].addr);
      if (sites[i].level == 1 && !sites[i].ptr_role && p[PteV] && (p[PteR] || p[PteX])) return;
    end
    foreach (sites[i]) begin
      if (sites[i].level == 1 && !sites[i].shared && sites[i].asid_idx == 0) begin
        u64   vpn2 = (sites[i].va_lo >> 30) & 64'h1FF;
        pte_t parent = mem.read((u64'(roots[0]) << 12) + vpn2 * 8);
        if (!parent[PteV] || parent[PteX:PteR] != 0 ||
            (u64'(parent[53:10]) << 12) != (sites[i].addr & ~64'hFFF)) begin
          continue;
        end
        p = gen_leaf(1, 1'b0, 0);
        p[18:10] = '0;
        mem.write(sites[i].addr, p);
        sites[i].ptr_role = 1'b0;
        sites[i].orig     = p;
        return;
      end
    end
  endfunction

  function pte_t site_value(int i);
    return mem.read(sites[i].addr);
  endfunction

  function void write_site(int i, pte_t v);
    if (sites[i].root_shared) begin
      u64 off = sites[i].addr & 64'hFFF;
      v = root_shared_ad(v);
      foreach (roots[k]) mem.write((u64'(roots[k]) << 12) + off, v);
    end else begin
      mem.write(sites[i].addr, v);
    end
  endfunction

  function u64 site_hi(int i);
    return sites[i].va_lo + level_bytes(sites[i].level) - 1;
  endfunction

  // A site that the ASID can reach.
  function int pick_site(int asid_idx);
    for (int t = 0; t < 50; t++) begin
      int i = rng.below(sites.size());
      if (sites[i].ptr_role && rng.chance(3, 4)) continue;
      if (sites[i].shared || sites[i].asid_idx == asid_idx) return i;
    end
    return -1;
  endfunction

  // New value for a site: a pointer toggles between its original value and a faulting entry; a
  // leaf position gets its A/D bits toggled, a permission changed, or a new leaf or fault.
  function pte_t mutate(int i);
    pte_t cur = site_value(i);
    pte_t p;
    if (sites[i].ptr_role) begin
      return (cur == sites[i].orig) ? gen_bad(sites[i].level) : sites[i].orig;
    end
    p = cur;
    if (cur[PteV] && (cur[PteR] || cur[PteX]) && rng.chance(1, 2)) begin
      if (rng.chance(1, 2)) begin
        p[PteA] = !p[PteA];
        if (rng.chance(1, 2)) p[PteD] = !p[PteD];
      end else begin
        p[PteR+rng.below(4)] ^= 1'b1;
        if (p[PteW] && !p[PteR]) p[PteR] = 1'b1;
        if (p[PteX:PteR] == 3'b000) p[PteR] = 1'b1;
      end
      return p;
    end
    return rng.chance(
        3, 4
    ) ? gen_leaf(
        sites[i].level, sites[i].shared, sites[i].asid_idx
    ) : gen_bad(
        sites[i].level
    );
  endfunction
endclass
