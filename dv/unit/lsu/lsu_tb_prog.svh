// lsu_tb_prog: the test program, generated in blocks on demand and kept, so that a refetch or an
// exception restarts it at any index with the same operations; and the operations of wrong
// paths (after a branch that resolves as mispredicted), which are never kept.
//
// Tests (+test=NAME): random (every kind of operation, random addresses over a few lines that
// share sets and pages, alias pages, misaligned and page-crossing accesses, device accesses,
// fences, AMOs, LR/SC, branches), fwd (stores followed by loads that overlap them fully,
// partly, from two stores and the cache, from a committed store still draining, and a store
// younger than the load), viol (a store whose operands come late and an overlapping younger
// load that issues first, in a loop, so the store-set predictor trains), dev (device loads and
// stores, with errors, between cacheable traffic), fence (stores, FENCE, loads), amo (every
// AMO in both widths, LR/SC pairs that succeed and fail, misaligned AMOs), snoop (doubleword
// loads of the line another agent writes, an older one whose address comes late before younger
// ones that hit, between other traffic), ecc (loads of doublewords with an uncorrectable error
// and of a poisoned line between other traffic).
class lsu_tb_prog;
  elm_tb_rng rng;
  string     test;
  lsu_tb_op  prog                                         [$];
  int        misal_pct;
  int        dev_pct;
  int        fence_pct;
  int        amo_pct;
  int        branch_pct;
  int        mispredict_pct;
  int        fault_pct;
  int        fencei_pct;
  int        late_pct;  // stores whose operands come late
  int        delay_max;
  int        n_blocks;

  function new(elm_tb_rng rng, string test);
    this.rng = rng;
    this.test = test;
    misal_pct = 4;
    dev_pct = 3;
    fence_pct = 2;
    amo_pct = 3;
    branch_pct = 8;
    mispredict_pct = 30;
    fault_pct = 1;
    fencei_pct = 0;
    late_pct = 15;
    delay_max = 6;
  endfunction

  function lsu_tb_op get(int idx);
    while (prog.size() <= idx) gen_block();
    return prog[idx];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operation builders
  // ---------------------------------------------------------------------------------------------
  function lsu_tb_op mk(kind_e k);
    lsu_tb_op o;
    o = new();
    o.kind = k;
    o.size = SizeDouble;
    o.has_rd = (k == KLoad || k == KAmo || k == KLr || k == KSc);
    o.amo = (k == KLr) ? AmoLr : (k == KSc) ? AmoSc : AmoAdd;
    o.delay = int'(rng.range(0, delay_max));
    o.pc = 64'h8000 + 4 * u64'(unsigned'(prog.size()) % 512);
    o.data = rng.next();
    o.br_delay = int'(rng.range(1, 12));
    return o;
  endfunction

  function lsu_tb_op ld(u64 va, mem_size_e size, bit sgn = 0);
    lsu_tb_op o;
    o = mk(KLoad);
    o.size = size;
    o.sgn = sgn;
    o.set_va(va, int'(rng.range(0, 3)) * 8 - 8);
    return o;
  endfunction

  function lsu_tb_op st(u64 va, mem_size_e size);
    lsu_tb_op o;
    o = mk(KStore);
    o.size = size;
    o.set_va(va, 0);
    return o;
  endfunction

  function lsu_tb_op amo_op(kind_e k, amo_op_e a, u64 va, mem_size_e size);
    lsu_tb_op o;
    o = mk(k);
    if (k == KAmo) o.amo = a;
    o.sgn  = 1;  // decode sign-extends the loaded word of LR, SC and AMOs
    o.size = size;
    o.set_va(va, 0);
    return o;
  endfunction

  // A random address in the pool of lines: a few lines that share sets (one per page), the
  // page-crossing line at the end of page 3 (page 4 faults), alias and D-clean pages.
  function u64 pool_addr(mem_size_e size, bit misal);
    u64 line, a;
    int n;
    n = int'(rng.range(0, 9));
    case (n)
      0, 1:    line = PoolBase;
      2:       line = PoolBase + 64'h40;
      3:       line = PoolBase + 64'h1000;
      4:       line = PoolBase + 64'h2000;
      5:       line = AliasVa;  // PA page 1, the line of case 3
      6:       line = PoolBase + 64'h3fc0;
      7:       line = DcleanVa;  // PA page 2, the line of case 4
      8:       line = PoolBase + 64'h1040;
      default: line = PoolBase + 64'h0fc0;  // end of page 0: crossing into page 1
    endcase
    if (rng.chance(70)) a = line + 8 * u64'(rng.range(0, 1));
    else a = line + 8 * u64'(rng.range(0, 7));
    a = a & ~(u64'(size_bytes(size)) - 1);
    if (misal && size != SizeByte) a = a + u64'(rng.range(1, size_bytes(size) - 1));
    return a;
  endfunction

  function mem_size_e rsize();
    return mem_size_e'(rng.range(0, 3));
  endfunction

  function lsu_tb_op rand_mem_op(bit wrong_path);
    lsu_tb_op o;
    int r;
    mem_size_e sz;
    r  = int'(rng.range(0, 99));
    sz = rsize();
    if (r < dev_pct) begin
      u64 a;
      a = (rng.chance(25) ? DevErrBase : DevBase) + 8 * u64'(rng.range(0, 7));
      a = a & ~(u64'(size_bytes(sz)) - 1);
      if (rng.chance(misal_pct) && sz != SizeByte) a = a + 1;
      if (rng.chance(50)) o = ld(a, sz, rng.chance(50));
      else o = st(a, sz);
      return o;
    end
    if (r < dev_pct + fault_pct) begin
      u64 a;
      a = FaultVa + 8 * u64'(rng.range(0, 7));
      a = a & ~(u64'(size_bytes(sz)) - 1);
      if (rng.chance(50)) return ld(a, sz);
      return st(a, sz);
    end
    if (!wrong_path && r < dev_pct + fault_pct + amo_pct) begin
      kind_e k;
      u64 a;
      k  = rng.chance(60) ? KAmo : (rng.chance(50) ? KLr : KSc);
      sz = rng.chance(50) ? SizeWord : SizeDouble;
      a  = pool_addr(sz, rng.chance(misal_pct));
      return amo_op(k, amo_op_e'(rng.range(0, 8)), a, sz);
    end
    if (!wrong_path && r < dev_pct + fault_pct + amo_pct + fence_pct) return mk(KFence);
    if (rng.chance(55)) begin
      o = ld(pool_addr(sz, rng.chance(misal_pct)), sz, rng.chance(50));
      if (sz >= SizeWord && rng.chance(10)) begin
        o.fp  = 1;
        o.sgn = 0;
      end
      if (rng.chance(5)) o.has_rd = 0;
      return o;
    end
    o = st(pool_addr(sz, rng.chance(misal_pct)), sz);
    if (rng.chance(late_pct)) o.delay = int'(rng.range(8, 30));
    if (sz >= SizeWord && rng.chance(10)) o.fp = 1;
    return o;
  endfunction

  // An operation of a wrong path: loads and stores anywhere in the pool, device accesses and
  // faulting pages included; never performed (nothing of it may reach memory or a device).
  function lsu_tb_op wrong_op();
    lsu_tb_op o;
    if (rng.chance(20)) o = mk(KAlu);
    else o = rand_mem_op(1);
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------------------------
  function void push(lsu_tb_op o);
    prog.push_back(o);
  endfunction

  function void push_branch(int mp_pct);
    lsu_tb_op o;
    o = mk(KBranch);
    o.mispredict = rng.chance(mp_pct);
    push(o);
  endfunction

  function void gen_block();
    n_blocks++;
    case (test)
      "fwd":   gen_fwd();
      "viol":  gen_viol();
      "dev":   gen_dev();
      "fence": gen_fence();
      "amo":   gen_amo();
      "snoop": gen_snoop();
      "ecc":   gen_ecc();
      default: gen_random();
    endcase
  endfunction

  function void gen_random();
    for (int i = 0; i < 16; i++) begin
      int r;
      r = int'(rng.range(0, 99));
      if (r < branch_pct) push_branch(mispredict_pct);
      else if (r < branch_pct + 6) push(mk(KAlu));
      else if (rng.range(0, 999) < fencei_pct * 10) push(mk(KFenceI));
      else push(rand_mem_op(0));
    end
  endfunction

  // Forwarding: full overlap, partial overlap from two stores plus cache bytes, a store that
  // commits and is still draining (its line missing), no forwarding from a younger store.
  function void gen_fwd();
    u64 a;
    lsu_tb_op s0, s1, l0;
    a = PoolBase + 8 * u64'(rng.range(0, 15)) + 64'h40 * u64'(rng.range(0, 3));
    case (rng.range(
        0, 4
    ))
      0: begin  // full overlap, every size
        mem_size_e sz;
        sz = rsize();
        a  = a & ~(u64'(size_bytes(sz)) - 1);
        s0 = st(a, sz);
        push(s0);
        l0 = ld(a, sz, rng.chance(50));
        l0.delay = 0;
        push(l0);
      end
      1: begin  // partial: two stores and cache bytes under one doubleword load
        s0 = st(a + 1, SizeByte);
        s1 = st(a + 4, SizeHalf);
        push(s0);
        push(s1);
        if (rng.chance(50)) push(mk(KAlu));
        l0 = ld(a, SizeDouble);
        l0.delay = 0;
        push(l0);
      end
      2: begin  // a word store overlapped by a doubleword load and by a byte load
        s0 = st(a + 4, SizeWord);
        push(s0);
        push(ld(a, SizeDouble));
        push(ld(a + 6, SizeByte, 1));
        push(ld(a + 2, SizeWord));  // misaligned within the doubleword: bytes 2..5
      end
      3: begin  // overlapping stores, youngest wins per byte
        push(st(a, SizeDouble));
        push(st(a + 2, SizeHalf));
        push(st(a + 3, SizeByte));
        push(ld(a, SizeDouble));
        push(ld(a + 2, SizeWord));
      end
      default: begin  // a younger store must not forward to an older load
        l0 = ld(a, SizeDouble);
        l0.delay = 6;
        push(l0);
        s0 = st(a, SizeDouble);
        s0.delay = 0;
        push(s0);
        push(ld(a, SizeDouble));
      end
    endcase
    if (rng.chance(20)) push_branch(40);
  endfunction

  // Ordering violations: the store's operands come late, the younger overlapping load issues
  // first; the block repeats with the same instruction addresses, so store sets train.
  function void gen_viol();
    u64 a;
    lsu_tb_op s0, l0, l1;
    a = PoolBase + 8 * u64'(rng.range(0, 3));
    s0 = st(a, rng.chance(50) ? SizeDouble : SizeWord);
    s0.delay = int'(rng.range(10, 25));
    s0.pc = 64'h4000;
    push(s0);
    l0 = ld(a, SizeDouble);
    l0.delay = 0;
    l0.pc = 64'h4004;
    push(l0);
    l1 = ld(a + 64'h40, SizeDouble);  // not overlapping: must not be marked
    l1.delay = 0;
    l1.pc = 64'h4008;
    push(l1);
    if (rng.chance(30)) push(ld(a + 4, SizeWord));
    if (rng.chance(20)) push_branch(30);
  endfunction

  function void gen_dev();
    u64 a;
    mem_size_e sz;
    sz = rsize();
    a  = (rng.chance(30) ? DevErrBase : DevBase) + 8 * u64'(rng.range(0, 7));
    a  = a & ~(u64'(size_bytes(sz)) - 1);
    if (rng.chance(8) && sz != SizeByte) a = a + 1;  // misaligned device access: exception
    if (rng.chance(50)) push(ld(a, sz, rng.chance(50)));
    else push(st(a, sz));
    for (int i = 0; i < int'(rng.range(0, 3)); i++) push(rand_mem_op(1));
    if (rng.chance(15)) push_branch(50);
  endfunction

  function void gen_fence();
    u64 a;
    a = PoolBase + 8 * u64'(rng.range(0, 7)) + 64'h1000 * u64'(rng.range(0, 2));
    for (int i = 0; i < int'(rng.range(1, 3)); i++) push(st(a + 8 * u64'(i), SizeDouble));
    if (rng.chance(50)) push(ld(a + 64'h40, SizeDouble));
    push(mk(KFence));
    for (int i = 0; i < int'(rng.range(1, 3)); i++) begin
      lsu_tb_op l;
      l = ld(a + 8 * u64'(rng.range(0, 2)), SizeDouble);
      l.delay = 0;
      push(l);
    end
    if (rng.chance(20)) push_branch(40);
  endfunction

  // Loads of the doublewords with an uncorrectable error and of the poisoned line, aligned,
  // between other traffic (nothing stores there, so nothing forwards).
  function void gen_ecc();
    mem_size_e sz;
    u64 a;
    sz = rsize();
    case (rng.range(
        0, 2
    ))
      0: a = EccWord0;
      1: a = EccWord1;
      default: a = PoisonLine + 8 * u64'(rng.range(0, 7));
    endcase
    a = a + (u64'(rng.range(0, 7)) & ~(u64'(size_bytes(sz)) - 1));
    push(ld(a, sz, rng.chance(50)));
    for (int i = 0; i < int'(rng.range(1, 4)); i++) push(rand_mem_op(1));
    if (rng.chance(15)) push_branch(40);
  endfunction

  function void gen_snoop();
    lsu_tb_op l;
    int d;
    d = int'(rng.range(0, 3));
    l = ld(SnpLine + 8 * u64'(d), SizeDouble);
    l.delay = int'(rng.range(4, 20));  // the older load's address comes late
    push(l);
    for (int i = 0; i < int'(rng.range(1, 3)); i++) begin
      l = ld(SnpLine + 8 * u64'(rng.chance(70) ? d : rng.range(0, 3)), SizeDouble);
      l.delay = 0;
      push(l);
    end
    if (rng.chance(40)) push(rand_mem_op(0));
    if (rng.chance(15)) push_branch(40);
  endfunction

  function void gen_amo();
    u64 a;
    mem_size_e sz;
    sz = rng.chance(50) ? SizeWord : SizeDouble;
    a  = PoolBase + 8 * u64'(rng.range(0, 3)) + 64'h1000 * u64'(rng.range(0, 1));
    a  = a + (sz == SizeWord ? 4 * u64'(rng.range(0, 1)) : 0);
    case (rng.range(
        0, 5
    ))
      0, 1: begin
        push(st(a & ~u64'(7), SizeDouble));
        push(amo_op(KAmo, amo_op_e'(rng.range(0, 8)), a, sz));
        push(ld(a, sz, 1));
      end
      2: begin  // LR/SC pair: succeeds unless the line leaves the cache
        push(amo_op(KLr, AmoLr, a, sz));
        push(amo_op(KSc, AmoSc, a, sz));
        push(ld(a, sz, 1));
      end
      3: begin  // SC to another address than the LR, and SC without a reservation
        push(amo_op(KLr, AmoLr, a, sz));
        push(amo_op(KSc, AmoSc, a ^ 64'h40, sz));
        push(amo_op(KSc, AmoSc, a, sz));
      end
      4: begin  // misaligned LR, SC, AMO: exceptions
        kind_e k;
        k = rng.chance(50) ? KAmo : (rng.chance(50) ? KLr : KSc);
        push(amo_op(k, amo_op_e'(rng.range(0, 8)), a + 2, sz));
      end
      default: begin
        push(amo_op(KAmo, amo_op_e'(rng.range(0, 8)), a, sz));
        push(amo_op(KAmo, amo_op_e'(rng.range(0, 8)), a, sz));
        push(st(a, sz));
        push(ld(a, SizeDouble));
      end
    endcase
    if (rng.chance(15)) push_branch(40);
  endfunction
endclass
