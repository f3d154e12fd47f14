// iq_tb_gen: dispatch generator of the issue-unit test. Acts as rename: each cycle it may build
// a group of up to decode_width micro-ops for the integer, memory and FP queues (and a few that
// need no queue), with sources drawn from the live registers (biased to recent destinations, so
// that many depend on micro-ops still in flight, also inside the group), destinations from the
// free registers, ROB indices in order, branches with checkpoints and every micro-op's br_mask
// of the older unresolved branches, and at_head micro-ops (CSR, AMO, device loads, fences). A
// group never exceeds the free counts the issue unit reports, the ROB or the checkpoints.
// Modes: random traffic, or chains (+test=chain): dependent ALU chains and load/ALU chains for
// the back-to-back and load-to-use measurements.
class iq_tb_gen;

  iq_tb_ref rf;
  elm_tb_rng rng;
  tb_cfg_t cfg;
  bit chain_mode;
  int chain_len;  // micro-ops of the current chain
  int chain_prev;  // last micro-op of the chain (its destination feeds the next)
  bit chain_loads;  // the chain alternates loads and ALU micro-ops
  bit chain_fma;  // the chain is of FMADD micro-ops (FP queue)
  int live_target[2];
  int disp_pct;  // percent of cycles with a dispatch group
  int mispredict_pct;
  int branch_pct;  // percent of integer-queue micro-ops that are branches
  int hot_pct;  // percent of sources read from a corrupt register (iq_tb_par), if one is live
  iq_tb_par par;
  int q_pct[4];  // queue mix: int, mem, fp, none (cumulative percent)
  bit [63:0] pc_base;

  function new(iq_tb_ref r, iq_tb_par pp, elm_tb_rng g, tb_cfg_t c);
    rf = r;
    par = pp;
    hot_pct = 0;
    rng = g;
    cfg = c;
    pc_base = 64'h0000_0040_0000_0000;
    chain_mode = 0;
    chain_prev = -1;
    disp_pct = 70;
    mispredict_pct = 15;
    branch_pct = 18;
    q_pct = '{50, 80, 95, 100};
    live_target[0] = (c.int_pregs > 64) ? 40 : 12;
    live_target[1] = (c.fp_pregs > 64) ? 32 : 10;
  endfunction

  // Micro-op id from the payload (the pc carries it).
  function int id_of(uop_t u);
    return int'((u.pc - pc_base) >> 2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  function int pick_source(int f);
    int cand[$];
    if (hot_pct > 0 && rng.chance(hot_pct)) begin
      int h = par.hot_source(f);
      if (h >= 0) return h;
    end
    if (f == 0 && rng.chance(5)) return 0;
    if (rng.chance(60)) begin
      for (int i = rf.recent[f].size() - 1; i >= 0 && cand.size() < 6; i--) begin
        if (rf.live[f][rf.recent[f][i]]) cand.push_back(rf.recent[f][i]);
      end
    end
    if (cand.size() == 0) begin
      for (int p = (f == 0) ? 1 : 0; p < rf.num_pregs(f); p++) if (rf.live[f][p]) cand.push_back(p);
    end
    if (cand.size() == 0) return (f == 0) ? 0 : -1;
    return cand[rng.range(0, cand.size()-1)];
  endfunction

  function int alloc_dest(int f);
    int cand[$];
    for (int p = (f == 0) ? 1 : 0; p < rf.num_pregs(f); p++)
    if (!rf.allocated[f][p]) cand.push_back(p);
    if (cand.size() == 0) return -1;
    return cand[rng.range(0, cand.size()-1)];
  endfunction

  // Stop reading some registers so that the live set stays near its target.
  function void age_live();
    for (int f = 0; f < 2; f++) begin
      int n = rf.count_live(f);
      while (n > live_target[f]) begin
        int p = rng.range((f == 0) ? 1 : 0, rf.num_pregs(f) - 1);
        if (rf.live[f][p]) begin
          rf.live[f][p] = 0;
          rf.drop_cyc[f][p] = rf.cycle;
          n--;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One micro-op
  // ---------------------------------------------------------------------------------------------
  function void set_src(iq_tb_rec r, int k, int f, int p);
    r.src_used[k] = 1;
    r.src_fp[k]   = (f == 1);
    r.src_prod[k] = (f == 0 && p == 0) ? -1 : rf.cur_prod[f][p];
    r.src_val[k]  = rf.cur_value(f, p);
    unique case (k)
      0: begin
        r.uop.rs1_type = (f != 0) ? RegFp : RegInt;
        r.uop.prs1 = preg_t'(p);
        r.uop.rs1 = areg_t'(rng.range(0, 31));
      end
      1: begin
        r.uop.rs2_type = (f != 0) ? RegFp : RegInt;
        r.uop.prs2 = preg_t'(p);
        r.uop.rs2 = areg_t'(rng.range(0, 31));
      end
      default: begin
        r.uop.rs3_type = (f != 0) ? RegFp : RegInt;
        r.uop.prs3 = preg_t'(p);
        r.uop.rs3 = areg_t'(rng.range(0, 31));
      end
    endcase
  endfunction

  // Source from the file f unless no register of it is live.
  function bit add_src(iq_tb_rec r, int k, int f);
    int p = pick_source(f);
    if (p < 0) return 0;
    set_src(r, k, f, p);
    return 1;
  endfunction

  // Random payload bits the issue unit must carry unchanged.
  function uop_t base_uop(int id);
    uop_t u = '0;
    u.pc = pc_base + 64'(id) * 4;
    u.insn = 32'(rng.next());
    u.is_rvc = rng.chance(20);
    u.imm = 32'(rng.next());
    u.pred_taken = rng.chance(50);
    u.pred_target = rng.next();
    u.bp_meta.ghist = 12'(rng.next());
    u.bp_meta.ras_alloc = 5'(rng.next());
    u.lq_idx = lq_idx_t'(rng.next());
    u.sq_idx = sq_idx_t'(rng.next());
    u.stale_pdst = preg_t'(rng.next());
    u.alu_op = alu_op_e'(rng.range(0, 10));
    u.op1_sel = op1_sel_e'(rng.range(0, 2));
    u.op2_sel = op2_sel_e'(rng.range(0, 2));
    u.rm = rm_e'(rng.chance(30) ? 7 : rng.range(0, 4));
    u.fp_fmt = fp_fmt_e'(rng.range(0, 1));
    return u;
  endfunction

  // Builds a micro-op of queue q (and, for chains, of a fixed shape); returns null when a
  // resource (register, checkpoint) is missing.
  function iq_tb_rec make(q_e q, br_mask_t mask, int chain_src, bit chain_load);
    iq_tb_rec r = new();
    int       dst_f = -1;
    r.id = rf.next_id;
    r.uop = base_uop(r.id);
    r.q = q;
    r.uop.iq = (q == QInt) ? IqInt : (q == QMem) ? IqMem : (q == QFp) ? IqFp : IqNone;
    r.value = rng.next();
    if (chain_src >= -1 && chain_mode && chain_fma) begin
      // FMA chain element: rs3 (the addend) from the previous element, FP destination.
      r.uop.fu = FuFpu;
      r.uop.fp_op = FpMadd;
      void'(add_src(r, 0, 1));
      void'(add_src(r, 1, 1));
      if (chain_src >= 0) set_src(r, 2, 1, int'(rf.recs[chain_src].uop.pdst));
      else void'(add_src(r, 2, 1));
      dst_f = 1;
    end else if (chain_src >= -1 && chain_mode) begin
      // Chain element: one integer source from the previous element, one integer destination.
      r.uop.fu = chain_load ? FuLoad : FuAlu;
      if (chain_src >= 0) set_src(r, 0, 0, int'(rf.recs[chain_src].uop.pdst));
      else void'(add_src(r, 0, 0));
      dst_f = 0;
    end else begin
      unique case (q)
        QInt: begin
          int k = rng.range(0, 99);
          if (k < 80 - branch_pct) r.uop.fu = FuAlu;
          else if (k < 80) r.uop.fu = FuBranch;
          else if (k < 91) r.uop.fu = FuMul;
          else if (k < 97) r.uop.fu = FuDiv;
          else r.uop.fu = FuCsr;
          if (rng.chance(80)) void'(add_src(r, 0, 0));
          if (r.uop.fu != FuCsr && rng.chance(r.uop.fu == FuAlu ? 50 : 90)) void'(add_src(r, 1, 0));
          if (r.uop.fu == FuBranch ? rng.chance(30) : rng.chance(92)) dst_f = 0;
          r.uop.at_head = (r.uop.fu == FuCsr);
          r.uop.is_word = rng.chance(30);
          r.uop.mul_op  = mul_op_e'(rng.range(0, 3));
          r.uop.div_op  = div_op_e'(rng.range(0, 3));
          r.uop.br_op   = br_op_e'(rng.range(0, 7));
          r.uop.csr_op  = csr_op_e'(rng.range(1, 3));
        end
        QMem: begin
          int k = rng.range(0, 99);
          if (k < 55) r.uop.fu = FuLoad;
          else if (k < 90) r.uop.fu = FuStore;
          else if (k < 96) r.uop.fu = FuAmo;
          else r.uop.fu = FuFence;
          if (r.uop.fu != FuFence) void'(add_src(r, 0, 0));
          if (r.uop.fu == FuStore) begin
            if (!add_src(r, 1, rng.chance(30) ? 1 : 0)) void'(add_src(r, 1, 0));
          end
          if (r.uop.fu == FuAmo) void'(add_src(r, 1, 0));
          if (r.uop.fu == FuLoad) begin
            int k2 = rng.range(0, 99);
            dst_f = (k2 < 70) ? 0 : (k2 < 95) ? 1 : -1;
          end
          if (r.uop.fu == FuAmo) dst_f = 0;
          r.uop.at_head = (r.uop.fu == FuAmo) || (r.uop.fu == FuLoad && rng.chance(4)) ||
              (r.uop.fu == FuFence && rng.chance(50));
          r.uop.is_fence = (r.uop.fu == FuFence);
          r.uop.mem_size = mem_size_e'(rng.range(0, 3));
          r.uop.amo_op = amo_op_e'(rng.range(0, 10));
        end
        QFp: begin
          int k = rng.range(0, 99);
          r.uop.fu = FuFpu;
          if (k < 20) begin  // FMA
            r.uop.fp_op = fp_op_e'(rng.range(0, 3));
            void'(add_src(r, 0, 1));
            void'(add_src(r, 1, 1));
            void'(add_src(r, 2, 1));
            dst_f = 1;
          end else if (k < 40) begin  // add, sub, mul
            r.uop.fp_op = fp_op_e'(rng.range(4, 6));
            void'(add_src(r, 0, 1));
            void'(add_src(r, 1, 1));
            dst_f = 1;
          end else if (k < 50) begin  // divide, square root
            r.uop.fp_op = rng.chance(50) ? FpDiv : FpSqrt;
            void'(add_src(r, 0, 1));
            if (r.uop.fp_op == FpDiv) void'(add_src(r, 1, 1));
            dst_f = 1;
          end else if (k < 65) begin  // sign injection, min, max: FP result
            r.uop.fp_op = fp_op_e'(rng.range(9, 13));
            void'(add_src(r, 0, 1));
            void'(add_src(r, 1, 1));
            dst_f = 1;
          end else if (k < 80) begin  // compares, class, FP to integer: integer result
            r.uop.fp_op = rng.chance(50) ? fp_op_e'(rng.range(14, 16)) :
                (rng.chance(50) ? FpClass : (rng.chance(50) ? FpCvtFI : FpMvFX));
            void'(add_src(r, 0, 1));
            if (r.uop.fp_op inside {FpEq, FpLt, FpLe}) void'(add_src(r, 1, 1));
            dst_f = rng.chance(90) ? 0 : -1;
          end else if (k < 92) begin  // integer to FP
            r.uop.fp_op = rng.chance(50) ? FpCvtIF : FpMvXF;
            void'(add_src(r, 0, 0));
            dst_f = 1;
          end else begin
            r.uop.fp_op = FpCvtFF;
            void'(add_src(r, 0, 1));
            dst_f = 1;
          end
        end
        default: begin
          r.uop.fu = FuNone;
          r.uop.sys_op = sys_op_e'(rng.range(0, 5));
        end
      endcase
    end
    if (r.uop.fu == FuBranch) begin
      int t = -1;
      for (int i = 0; i < cfg.checkpoints; i++)
      if (!rf.tags_used[i] && (t < 0 || rng.chance(30))) t = i;
      if (t < 0) return null;
      r.is_branch  = 1;
      r.uop.br_tag = br_tag_t'(t);
      r.mispredict = rng.chance(mispredict_pct);
    end
    if (dst_f >= 0) begin
      int p = alloc_dest(dst_f);
      if (p < 0) return null;
      r.has_dst = 1;
      r.dst_fp = (dst_f == 1);
      r.uop.pdst = preg_t'(p);
      r.uop.rd_type = (dst_f == 1) ? RegFp : RegInt;
      r.uop.rd = areg_t'(rng.range(1, 31));
    end
    r.uop.rob_idx = rob_idx_t'(rf.rob_next);
    r.uop.br_mask = mask;
    r.mask = mask;
    return r;
  endfunction

  // Registers the micro-op in the reference: readers, versions, ROB, pending list.
  function void commit_rec(iq_tb_rec r);
    rf.recs[r.id] = r;
    rf.next_id++;
    r.disp_cyc = rf.cycle;
    for (int k = 0; k < 3; k++) begin
      if (r.src_used[k]) begin
        int f = rf.file_of(r.src_fp[k]);
        int p = rf.src_preg(r, k);
        rf.readers[f][p]++;
      end
    end
    if (r.has_dst) begin
      int f = rf.file_of(r.dst_fp);
      int p = int'(r.uop.pdst);
      rf.cur_prod[f][p] = r.id;
      rf.live[f][p] = 1;
      rf.allocated[f][p] = 1;
      rf.readers[f][p] = 0;
      rf.recent[f].push_back(p);
      if (rf.recent[f].size() > 16) void'(rf.recent[f].pop_front());
    end
    if (r.is_branch) rf.tags_used[r.uop.br_tag] = 1'b1;
    rf.rob.push_back(r.id);
    rf.rob_next = (rf.rob_next + 1) % cfg.rob_entries;
    if (r.q != QNone) rf.pending[r.q].push_back(r.id);
    else r.completed = 1;
    if (r.q == QMem) rf.mem_order.push_back(r.id);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One dispatch group; free[] are the counts the issue unit reports this cycle.
  // ---------------------------------------------------------------------------------------------
  function void group(input int free[3], input bit enable, output bit valid[4],
                      output uop_t uops[4]);
    int       used                [3] = '{0, 0, 0};
    br_mask_t mask = rf.tags_used;
    for (int s = 0; s < 4; s++) begin
      valid[s] = 0;
      uops[s] = '0;
      uops[s].pdst = preg_t'(rng.next());
      uops[s].pc = rng.next();
    end
    age_live();
    if (!enable || !rng.chance(disp_pct)) return;
    for (int s = 0; s < cfg.decode_width; s++) begin
      iq_tb_rec r;
      q_e       q;
      int       k = rng.range(0, 99);
      bit       ld = 0;
      int       src = -2;
      if (chain_mode) begin
        ld  = chain_loads && (chain_len % 2 == 1);
        q   = chain_fma ? QFp : ld ? QMem : QInt;
        src = (chain_prev >= 0 && rf.recs[chain_prev].has_dst) ? chain_prev : -1;
      end else begin
        q = (k < q_pct[0]) ? QInt : (k < q_pct[1]) ? QMem : (k < q_pct[2]) ? QFp : QNone;
      end
      if (rf.rob_free() == 0) break;
      if (q != QNone && used[q] >= free[q]) break;
      r = make(q, mask, src, ld);
      if (r == null) break;
      commit_rec(r);
      if (r.is_branch) mask[r.uop.br_tag] = 1'b1;
      if (q != QNone) used[q]++;
      valid[s] = 1;
      uops[s]  = r.uop;
      if (chain_mode) begin
        chain_prev = r.id;
        chain_len++;
      end
    end
  endfunction

endclass
