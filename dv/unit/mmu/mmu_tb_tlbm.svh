// mmu_tb_tlbm: reference model of what one translation structure of the MMU holds (a micro-TLB,
// the L2 TLB or the walk cache), written from doc/units/mmu.rst ("Structures per configuration",
// "Micro-TLB", "L2 TLB, walk cache and walkers", "SFENCE.VMA").
//
// Each entry the structure may hold is kept with its VPN, span level, ASID and global bit, and a
// certainty: held (the specification says the structure holds it) or maybe (a replacement that
// the specification leaves to the implementation may have removed it). A micro-TLB fill first
// invalidates the entries that overlap it; a fill into a set with room (fewer entries, held or
// maybe, than ways) evicts nothing, since the micro-TLBs and the walk cache take the first
// invalid entry and a 4-way L2 TLB set holds four pages; a fill into a full set makes every other
// entry of the set maybe. Observations of the design (a hit, or a walk that did or did not need
// the entry) resolve maybe entries. A hit the model cannot explain, a miss of a held entry, or
// more held entries in a set than it has ways fails the test.
//
// Span level: a leaf's page level (0: 4 KiB, 1: 2 MiB, 2: 1 GiB); a walk-cache pointer's read
// level (2: compares VPN[26:18], 1: compares VPN[26:9]). Only entries of the asked level match.
class mmu_tb_tlbm;
  typedef enum int {
    KindUtlb,  // micro-TLB: fully associative, overlapping entries replaced on a fill
    KindL2,    // L2 TLB: a page of level L in set VPN[9L + S - 1 : 9L]
    KindWalk   // walk cache: fully associative pointers
  } kind_e;

  typedef enum int {
    Absent,  // the structure cannot hold it
    Maybe,   // it may hold it
    Held     // it holds it
  } state_e;

  typedef struct {
    u64    vpn;    // VPN of the page (or of a page below the pointer)
    int    level;  // span level
    asid_t asid;   // address space of the walk that filled it
    bit    g;      // global: matches every ASID
    bit    held;   // certainty (else maybe)
  } ent_t;

  string       name;
  kind_e       kind;
  int unsigned sets;
  int unsigned ways;
  ent_t        ents                                                    [$];
  // Statistics
  int unsigned n_fill;
  int unsigned n_ambiguous;  // fills into a full set
  int unsigned n_resolved;  // maybe entries resolved by an observation
  int unsigned n_cleared;  // entries removed by SFENCE.VMA

  function new(string n, kind_e k, int unsigned entries, int unsigned assoc);
    name = n;
    kind = k;
    ways = assoc;
    sets = entries / assoc;
    if (entries == 0 || assoc == 0 || entries % assoc != 0) tb_fail({n, ": bad geometry"});
  endfunction

  function int set_of(u64 vpn, int level);
    return (kind == KindL2) ? int'((vpn >> (9 * level)) % u64'(sets)) : 0;
  endfunction

  // The entry translates vpn (under its span) for the address space asid.
  static function bit covers(ent_t e, u64 vpn, int level, asid_t asid);
    return e.level == level && ((e.vpn ^ vpn) >> (9 * level)) == 0 && (e.g || e.asid == asid);
  endfunction

  function string ent_str(ent_t e);
    return $sformatf("vpn %h level %0d asid %h g %0d %s", e.vpn, e.level, e.asid, e.g,
                     e.held ? "held" : "maybe");
  endfunction

  function string dump();
    string s = $sformatf("%s (%0d sets x %0d ways):", name, sets, ways);
    foreach (ents[i]) s = {s, "\n    ", ent_str(ents[i])};
    return s;
  endfunction

  function int count_set(int set, bit held_only);
    int n = 0;
    foreach (ents[i]) begin
      if (set_of(ents[i].vpn, ents[i].level) == set && (ents[i].held || !held_only)) n++;
    end
    return n;
  endfunction

  function state_e state(u64 vpn, int level, asid_t asid);
    state_e s = Absent;
    foreach (ents[i]) begin
      if (covers(ents[i], vpn, level, asid)) begin
        if (ents[i].held) return Held;
        s = Maybe;
      end
    end
    return s;
  endfunction

  // The design showed whether the structure holds a translation of vpn for asid.
  function void observe(u64 vpn, int level, asid_t asid, bit present, string what);
    int n_held = 0;
    int n_maybe = 0;
    int last = -1;
    foreach (ents[i]) begin
      if (covers(ents[i], vpn, level, asid)) begin
        if (ents[i].held) n_held++;
        else begin
          n_maybe++;
          last = i;
        end
      end
    end
    if (present) begin
      if (n_held + n_maybe == 0) begin
        tb_fail($sformatf(
                "%s: %s holds vpn %h level %0d asid %h, which it cannot hold; %s",
                what,
                name,
                vpn,
                level,
                asid,
                dump()
                ));
      end
      if (n_held == 0 && n_maybe == 1) begin
        ents[last].held = 1'b1;
        n_resolved++;
      end
      if (count_set(set_of(vpn, level), 1'b1) > int'(ways)) begin
        tb_fail($sformatf(
                "%s: %s holds more than %0d entries in set %0d; %s",
                what,
                name,
                ways,
                set_of(
                    vpn, level
                ),
                dump()
                ));
      end
    end else begin
      if (n_held != 0) begin
        tb_fail($sformatf(
                "%s: %s lost vpn %h level %0d asid %h, which it must hold; %s",
                what,
                name,
                vpn,
                level,
                asid,
                dump()
                ));
      end
      for (int i = ents.size() - 1; i >= 0; i--) begin
        if (covers(ents[i], vpn, level, asid)) begin
          ents.delete(i);
          n_resolved++;
        end
      end
    end
  endfunction

  // A fill (micro-TLB refill, L2 TLB fill after a walk, walk-cache insertion of a pointer).
  function void insert(u64 vpn, int level, asid_t asid, bit g);
    int   set = set_of(vpn, level);
    bit   replaced = 1'b0;
    ent_t e;
    e.vpn   = vpn;
    e.level = level;
    e.asid  = asid;
    e.g     = g;
    e.held  = 1'b1;
    n_fill++;
    for (int i = ents.size() - 1; i >= 0; i--) begin
      ent_t o = ents[i];
      int   span = (o.level > level) ? o.level : level;
      bit   same_space = o.g || g || o.asid == asid;
      bit   overlap = same_space && ((o.vpn ^ vpn) >> (9 * span)) == 0;
      bit   same = o.level == level && overlap;
      // The micro-TLB invalidates every overlapping entry and writes the new one into the first
      // of them; the other structures only replace the same translation.
      if ((kind == KindUtlb && overlap) || same) begin
        if (o.held) replaced = 1'b1;
        ents.delete(i);
      end
    end
    if (!replaced && count_set(set, 1'b0) >= int'(ways)) begin
      n_ambiguous++;
      if (trace_ptw) $display("ambiguous %s fill vpn %h level %0d: %s", name, vpn, level, dump());
      foreach (ents[i]) if (set_of(ents[i].vpn, ents[i].level) == set) ents[i].held = 1'b0;
    end
    ents.push_back(e);
  endfunction

  // SFENCE.VMA in the cycle of sfence_i.valid, by the rules of the structure.
  function void sfence(bit rs1_nz, bit rs2_nz, u64 va_vpn, asid_t asid);
    for (int i = ents.size() - 1; i >= 0; i--) begin
      ent_t e = ents[i];
      bit   addr_m = ((e.vpn ^ va_vpn) >> (9 * e.level)) == 0;
      bit   asid_m = !e.g && e.asid == asid;
      bit   clr;
      if (kind == KindL2 && !rs1_nz) begin
        // The ASID is only in the RAM: rs2 alone clears every non-global entry.
        clr = !rs2_nz || !e.g;
      end else begin
        clr = (!rs1_nz || addr_m) && (!rs2_nz || asid_m);
      end
      if (clr) begin
        ents.delete(i);
        n_cleared++;
      end
    end
  endfunction
endclass
