// fe_tb_gen: program-image generator. Random streams of mixed RVC and 32-bit instructions with
// conditional branches, jumps, calls, returns and indirect jumps at any 2-byte alignment; a
// 32-bit instruction is forced across every 4 KiB page boundary, and crossings of 16-byte blocks
// and 64-byte lines occur throughout. Also the directed loops of the measurement test.
class fe_tb_gen;
  fe_tb_image img;
  fe_tb_rng rng;
  addr_t starts[$];  // instruction starts of the random program (trap and indirect targets)
  int unsigned BranchF3[6] = '{0, 1, 4, 5, 6, 7};  // BEQ, BNE, BLT, BGE, BLTU, BGEU

  function new(fe_tb_image img_i, fe_tb_rng rng_i);
    img = img_i;
    rng = rng_i;
  endfunction

  function insn_info_t blank(addr_t pc, int unsigned size, ikind_e kind);
    insn_info_t i;
    i.pc      = pc;
    i.size    = size;
    i.kind    = kind;
    i.rd      = 0;
    i.rs1     = 0;
    i.rs2     = 0;
    i.f3      = 0;
    i.target  = 0;
    i.tgt     = '{0, 0, 0};
    i.num_tgt = 0;
    i.bias    = BiasNever;
    i.prob    = 0;
    i.loop_n  = 0;
    i.bits    = 0;
    return i;
  endfunction

  // A register that is neither x0 nor a link register.
  function int unsigned plain_reg();
    int unsigned r;
    do r = rng.range(2, 31); while (is_link(r));
    return r;
  endfunction

  // Index of an instruction start within +-reach bytes of lay[i] (not i itself).
  function int pick_near(ref addr_t lay[$], input int i, input longint reach);
    int n = lay.size();
    int k = int'(reach / 3);
    if (k > n) k = n;
    if (k < 2) k = 2;
    for (int t = 0; t < 32; t++) begin
      int j = i + int'(rng.below(2 * k + 1)) - k;
      longint d;
      if (j < 0 || j >= n || j == i) continue;
      d = longint'(lay[j]) - longint'(lay[i]);
      if (d >= -reach && d < reach) return j;
    end
    return (i + 1 < n) ? i + 1 : i - 1;
  endfunction

  function void set_bias(ref insn_info_t i, input bit random_only);
    int unsigned r = rng.below(8);
    if (random_only) begin
      i.bias = BiasProb;
      i.prob = rng.range(3, 6);
    end else if (i.target <= i.pc) begin
      if (r < 4) begin
        i.bias   = BiasLoop;
        i.loop_n = rng.range(1, 12);
      end else begin
        i.bias = BiasProb;
        i.prob = (r < 6) ? 1 : rng.range(2, 7);
      end
    end else begin
      unique case (r)
        0, 1: i.bias = BiasNever;
        2, 3: i.bias = BiasAlways;
        default: begin
          i.bias = BiasProb;
          i.prob = rng.range(1, 7);
        end
      endcase
    end
  endfunction

  // Random program of about `bytes` bytes at `base`, closed by a JAL back to base.
  // cond_only: only plain instructions and conditional branches (measurement loop).
  function void gen_random(addr_t base, int unsigned bytes, int unsigned rvc_pct, bit cond_only,
                           ref addr_t lay[$]);
    int unsigned sz       [$];
    addr_t       a = base;
    lay.delete();
    while (a + 8 < base + bytes) begin
      addr_t left = ((a | addr_t'(12'hFFF)) + 1) - a;  // bytes to the page end
      int unsigned s;
      if (left == 4) s = 2;
      else if (left == 2) s = 4;
      else s = rng.chance(rvc_pct, 100) ? 2 : 4;
      lay.push_back(a);
      sz.push_back(s);
      a += s;
    end
    lay.push_back(a);
    sz.push_back(4);
    for (int i = 0; i < lay.size(); i++) begin
      insn_info_t  n;
      int unsigned r = rng.below(100);
      bit          last = (i == lay.size() - 1);
      if (last) begin
        n        = blank(lay[i], 4, KJump);
        n.target = base;
      end else if (sz[i] == 4) begin
        if (cond_only) r = (r < 75) ? 0 : 70;
        if (r < 62) n = blank(lay[i], 4, KPlain);
        else if (r < 78) begin
          n        = blank(lay[i], 4, KCond);
          n.f3     = BranchF3[rng.below(6)];
          n.rs1    = rng.below(32);
          n.rs2    = rng.below(32);
          n.target = lay[pick_near(lay, i, 4096)];
          set_bias(n, cond_only);
        end else if (r < 84) begin
          n        = blank(lay[i], 4, KJump);
          n.rd     = rng.chance(1, 2) ? 0 : plain_reg();
          n.target = lay[pick_near(lay, i, rng.chance(1, 4)?(1<<20) : 4096)];
        end else if (r < 89) begin
          n        = blank(lay[i], 4, KCall);
          n.rd     = rng.chance(3, 4) ? 1 : 5;
          n.target = lay[pick_near(lay, i, 1<<20)];
        end else if (r < 91) begin
          n     = blank(lay[i], 4, KCallInd);
          n.rd  = rng.chance(3, 4) ? 1 : 5;
          n.rs1 = plain_reg();
        end else if (r < 96) begin
          n     = blank(lay[i], 4, KRet);
          n.rs1 = rng.chance(3, 4) ? 1 : 5;
        end else begin
          n     = blank(lay[i], 4, KInd);
          n.rd  = rng.chance(1, 2) ? 0 : plain_reg();
          n.rs1 = plain_reg();
        end
      end else begin
        if (cond_only) r = (r < 75) ? 0 : 70;
        if (r < 62) n = blank(lay[i], 2, KPlain);
        else if (r < 78) begin
          n        = blank(lay[i], 2, KCond);
          n.f3     = rng.chance(1, 2) ? 6 : 7;
          n.rs1    = 8 + rng.below(8);
          n.target = lay[pick_near(lay, i, 256)];
          set_bias(n, cond_only);
        end else if (r < 84) begin
          n        = blank(lay[i], 2, KJump);
          n.target = lay[pick_near(lay, i, 2048)];
        end else if (r < 88) begin
          n     = blank(lay[i], 2, KCallInd);
          n.rs1 = plain_reg();
        end else if (r < 95) begin
          n     = blank(lay[i], 2, KRet);
          n.rs1 = rng.chance(3, 4) ? 1 : 5;
        end else begin
          n     = blank(lay[i], 2, KInd);
          n.rs1 = plain_reg();
        end
      end
      if (n.kind == KCallInd || n.kind == KInd) begin
        n.num_tgt = rng.range(1, 3);
        for (int t = 0; t < n.num_tgt; t++) n.tgt[t] = lay[rng.below(lay.size())];
      end
      img.put(n, rng);
    end
  endfunction

  // Straight-line code at base: n_insn plain instructions (mode 0: 32-bit, 1: RVC, 2: mixed),
  // then a JAL back to base. Returns the PC of the JAL.
  function addr_t gen_straight(addr_t base, int unsigned n_insn, int unsigned mode);
    addr_t      a = base;
    insn_info_t j;
    for (int k = 0; k < n_insn; k++) begin
      int unsigned s = (mode == 0) ? 4 : (mode == 1) ? 2 : (rng.chance(1, 2) ? 2 : 4);
      img.put(blank(a, s, KPlain), rng);
      a += s;
    end
    j        = blank(a, 4, KJump);
    j.target = base;
    img.put(j, rng);
    return a;
  endfunction

  // Taken-jump loop at base: n_grp groups of five plain instructions and a JAL x0 to the next
  // group, which starts 2 to 40 bytes after the jump (any 2-byte alignment), the last group
  // jumping back to base. Mode 0: 32-bit instructions; 2: mixed RVC and 32-bit (the JALs are
  // 32-bit). Returns the PC of the closing JAL.
  function addr_t gen_taken6(addr_t base, int unsigned n_grp, int unsigned mode);
    addr_t      a = base;
    insn_info_t j;
    for (int g = 0; g < n_grp; g++) begin
      for (int k = 0; k < 5; k++) begin
        int unsigned s = (mode == 0) ? 4 : (rng.chance(1, 2) ? 2 : 4);
        img.put(blank(a, s, KPlain), rng);
        a += s;
      end
      j = blank(a, 4, KJump);
      if (g == n_grp - 1) begin
        j.target = base;
        img.put(j, rng);
        return a;
      end
      j.target = a + 4 + 2 * addr_t'(rng.range(1, 20));
      img.put(j, rng);
      a = j.target;
    end
    return a;
  endfunction

  // Call and return loop at base: L: plain x4; JAL x1,F; plain x3; C.JALR x6 (to F);
  // plain x4; JAL x0,L. F: plain x5; JALR x0,0(x1). At most one transfer per fetch block, so
  // that no two share a BTB bank under either reading of the bank rule.
  function void gen_call_return(addr_t base);
    addr_t      a = base;
    addr_t      f = base + 256;
    insn_info_t n;
    for (int k = 0; k < 4; k++) begin
      img.put(blank(a, 4, KPlain), rng);
      a += 4;
    end
    n        = blank(a, 4, KCall);
    n.rd     = 1;
    n.target = f;
    img.put(n, rng);
    a += 4;
    for (int k = 0; k < 3; k++) begin
      img.put(blank(a, 2, KPlain), rng);
      a += 2;
    end
    n         = blank(a, 2, KCallInd);
    n.rs1     = 6;
    n.num_tgt = 1;
    n.tgt[0]  = f;
    img.put(n, rng);
    a += 2;
    for (int k = 0; k < 4; k++) begin
      img.put(blank(a, 4, KPlain), rng);
      a += 4;
    end
    n        = blank(a, 4, KJump);
    n.target = base;
    img.put(n, rng);
    a = f;
    for (int k = 0; k < 5; k++) begin
      img.put(blank(a, (k % 2) ? 2 : 4, KPlain), rng);
      a += (k % 2) ? 2 : 4;
    end
    n     = blank(a, 4, KRet);
    n.rs1 = 1;
    img.put(n, rng);
  endfunction

  // Return-stack repair loop at base (all 32-bit, one transfer per 16-byte block):
  //   L:  plain x3; JAL x1,A; L1: JAL x1,D; plain x3; JAL x0,L
  //   A:  plain x3; JAL x5,B; A1: plain x3; JALR x0,0(x1)
  //   B:  plain x7; BNE (random direction) to X; JALR x0,0(x5); X: plain x3; JALR x0,0(x5)
  //   D:  plain x3; RET
  //   E:  JAL x1,L (the entry: one frame below the loop, never returned to)
  // Both directions of the branch in B return to A1, A1 returns to L1 and L1 calls D. A
  // mispredict of the branch therefore fetches, on the wrong path, a return, a return and a
  // call (pop, pop, push) before the branch resolves; after the repair the correct path returns
  // twice through entries the wrong path's push would overwrite in a stack indexed by depth.
  // The branch ends its 32-byte window, so that its fall-through is never a resumed window
  // (which carries no return prediction, doc/known_issues.rst).
  // With E's frame below them the two pops do not empty the stack, so the push lands on the
  // entry of L1 in a stack indexed by depth. Gives the PCs of the branch and of E.
  function void gen_ras_repair(addr_t base, output addr_t br_pc, output addr_t entry_pc);
    addr_t      l = base;
    addr_t      a = base + 'h100;
    addr_t      b = base + 'h200;
    addr_t      d = base + 'h300;
    addr_t      x;
    insn_info_t n;
    for (int k = 0; k < 3; k++) img.put(blank(l + 4 * k, 4, KPlain), rng);
    n        = blank(l + 12, 4, KCall);
    n.rd     = 1;
    n.target = a;
    img.put(n, rng);
    n        = blank(l + 16, 4, KCall);
    n.rd     = 1;
    n.target = d;
    img.put(n, rng);
    for (int k = 0; k < 3; k++) img.put(blank(l + 20 + 4 * k, 4, KPlain), rng);
    n        = blank(l + 32, 4, KJump);
    n.target = l;
    img.put(n, rng);
    for (int k = 0; k < 3; k++) img.put(blank(a + 4 * k, 4, KPlain), rng);
    n        = blank(a + 12, 4, KCall);
    n.rd     = 5;
    n.target = b;
    img.put(n, rng);
    for (int k = 0; k < 3; k++) img.put(blank(a + 16 + 4 * k, 4, KPlain), rng);
    n     = blank(a + 28, 4, KRet);
    n.rs1 = 1;
    img.put(n, rng);
    x = b + 64;
    for (int k = 0; k < 7; k++) img.put(blank(b + 4 * k, 4, KPlain), rng);
    n        = blank(b + 28, 4, KCond);
    n.f3     = 1;
    n.rs1    = 10;
    n.rs2    = 11;
    n.target = x;
    n.bias   = BiasProb;
    n.prob   = 4;
    img.put(n, rng);
    br_pc = b + 28;
    n     = blank(b + 32, 4, KRet);
    n.rs1 = 5;
    img.put(n, rng);
    for (int k = 0; k < 3; k++) img.put(blank(x + 4 * k, 4, KPlain), rng);
    n     = blank(x + 12, 4, KRet);
    n.rs1 = 5;
    img.put(n, rng);
    for (int k = 0; k < 3; k++) img.put(blank(d + 4 * k, 4, KPlain), rng);
    n     = blank(d + 12, 4, KRet);
    n.rs1 = 1;
    img.put(n, rng);
    entry_pc = base + 'h380;
    n        = blank(entry_pc, 4, KCall);
    n.rd     = 1;
    n.target = l;
    img.put(n, rng);
  endfunction

  // Plain instructions ending with a 32-bit instruction in the last two bytes of the memory
  // region (its second parcel is outside: fault_hi). Returns the first PC.
  function addr_t gen_region_tail();
    addr_t e = img.mem_base + img.mem_size;
    addr_t a = e - 32;
    for (int k = 0; k < 7; k++) begin
      img.put(blank(a, 4, KPlain), rng);
      a += 4;
    end
    img.put(blank(a, 2, KPlain), rng);
    a += 2;
    img.put(blank(a, 4, KPlain), rng);
    return e - 32;
  endfunction

  // Mark n random lines of [lo, hi) as answering with SLVERR or DECERR.
  function void gen_bad_lines(addr_t lo, addr_t hi, int unsigned n);
    for (int k = 0; k < n; k++) begin
      addr_t l = (lo >> 6) + 2 + rng.below(int'(((hi - lo) >> 6) - 2));
      img.bad_line[l] = rng.chance(1, 2) ? AxiRespSlverr : AxiRespDecerr;
    end
  endfunction
endclass
