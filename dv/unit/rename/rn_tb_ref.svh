// rn_tb_ref: reference rename model, written from doc/units/decode_rename.rst ("Rename").
//
// State as the specification describes it, kept as plain sets and copies: speculative and
// architectural maps per file, free lists as sets of physical registers, checkpoints as copies
// of both maps with the checkpoints older than them, the in-flight micro-ops (renamed, not yet
// retired or killed, the dispatch register's group last) and the dispatch register. A register
// popped since a checkpoint is found as the destination of an in-flight micro-op whose br_mask
// holds that checkpoint, instead of an allocated-since vector.
//
// step() takes the inputs of one cycle, returns the outputs expected in that cycle (dec_ready_o,
// dis_valid_o, dis_uops_o) and moves the state to the next cycle. Per file, the free registers
// are a pool and a list of up to decode-width pre-selected registers ("Free list"): the k-th
// destination of the group takes list entry k, the group fits when the list holds enough
// entries, and in every cycle without a mispredict or flush the entries left after the pops are
// followed by the lowest pool registers of the cycle's start (not this cycle's releases) until
// the list is full; a mispredict or flush keeps the list as it is. Checkpoints are taken in
// ascending number; everything the cycle's retirement, resolution and flush change is seen from
// the next cycle on.
class rn_tb_ref;
  // configuration
  int unsigned dw;
  int unsigned rw;
  int unsigned nint;
  int unsigned nfp;
  int unsigned nck;
  int unsigned nrob;
  int unsigned nlq;
  int unsigned nsq;
  // registered state
  int unsigned map_i[32];
  int unsigned map_f[32];
  int unsigned arch_i[32];
  int unsigned arch_f[32];
  bit free_i[MaxIntPregs];  // free: in the pool or in the list
  bit free_f[MaxFpPregs];
  int unsigned list_i[$];  // pre-selected free registers, entry 0 first
  int unsigned list_f[$];
  bit ck_busy[MaxCheckpoints];
  int unsigned ck_map_i[MaxCheckpoints][32];
  int unsigned ck_map_f[MaxCheckpoints][32];
  br_mask_t ck_older[MaxCheckpoints];  // checkpoints older than this one
  rn_tb_op ck_owner[MaxCheckpoints];  // the branch that took it
  rn_tb_op inflight[$];  // program order, oldest first
  int unsigned dreg_n;  // micro-ops in the dispatch register
  longint unsigned grp;  // groups renamed
  // results of the last step
  rn_tb_op dis_ops[$];  // dispatched this cycle, in slot order
  string err;  // testbench inconsistency ("" if none)

  function new(elm_cfg_t cfg);
    dw   = cfg.decode_width;
    rw   = cfg.retire_width;
    nint = cfg.int_pregs;
    nfp  = cfg.fp_pregs;
    nck  = cfg.checkpoints;
    nrob = cfg.rob_entries;
    nlq  = cfg.lq_entries;
    nsq  = cfg.sq_entries;
    grp  = 0;
    reset();
  endfunction

  // Reset: both maps the identity, registers 32 and up free, no checkpoint, nothing in flight.
  function void reset();
    for (int unsigned r = 0; r < 32; r++) begin
      map_i[r]  = r;
      map_f[r]  = r;
      arch_i[r] = r;
      arch_f[r] = r;
    end
    for (int unsigned p = 0; p < MaxIntPregs; p++) free_i[p] = (p >= 32) && (p < nint);
    for (int unsigned p = 0; p < MaxFpPregs; p++) free_f[p] = (p >= 32) && (p < nfp);
    list_i.delete();
    list_f.delete();
    for (int unsigned c = 0; c < MaxCheckpoints; c++) begin
      ck_busy[c]  = 1'b0;
      ck_older[c] = '0;
      ck_owner[c] = null;
    end
    foreach (inflight[i]) inflight[i].killed = 1'b1;
    inflight.delete();
    dreg_n = 0;
    dis_ops.delete();
    err = "";
  endfunction

  function int unsigned count_free_i();
    int unsigned n = 0;
    for (int unsigned p = 0; p < nint; p++) n += free_i[p];
    return n;
  endfunction

  function int unsigned count_free_f();
    int unsigned n = 0;
    for (int unsigned p = 0; p < nfp; p++) n += free_f[p];
    return n;
  endfunction

  function int unsigned count_free_ck();
    int unsigned n = 0;
    for (int unsigned c = 0; c < nck; c++) n += !ck_busy[c];
    return n;
  endfunction

  // Retirement: the oldest in-flight micro-ops leave; each retire slot with a destination makes
  // its mapping architectural (younger slots last, so the youngest wins) and frees stale_pdst.
  function void do_retire(cyc_in_t in, rn_tb_op ret_ops[$]);
    foreach (ret_ops[k]) begin
      rn_tb_op op;
      if (inflight.size() == 0 || inflight[0] != ret_ops[k] || !inflight[0].dispatched) begin
        err = $sformatf("retirement of seq %0d out of order", ret_ops[k].seq);
        return;
      end
      op = inflight.pop_front();
    end
    for (int unsigned k = 0; k < rw; k++) begin
      retire_map_t r = in.ret[k];
      if (!r.valid) continue;
      if (r.rd_type == RegInt) begin
        arch_i[r.rd] = 32'(r.pdst);
        if (free_i[r.stale_pdst]) err = $sformatf("retire frees free x-preg %0d", r.stale_pdst);
        free_i[r.stale_pdst] = 1'b1;
      end else if (r.rd_type == RegFp) begin
        arch_f[r.rd] = 32'(r.pdst);
        if (free_f[r.stale_pdst]) err = $sformatf("retire frees free f-preg %0d", r.stale_pdst);
        free_f[r.stale_pdst] = 1'b1;
      end
    end
  endfunction

  // Source lookup in the maps as updated by the older slots of the group.
  function preg_t lookup(reg_type_e t, areg_t r, int unsigned mi[32], int unsigned mf[32]);
    if (t == RegInt) return preg_t'(mi[r]);
    if (t == RegFp) return preg_t'(mf[r]);
    return '0;
  endfunction

  // Pool registers (free, not in the list) in ascending order.
  function void pool_regs(bit is_int, output int unsigned q[$]);
    bit inl[MaxIntPregs];
    q.delete();
    for (int unsigned p = 0; p < MaxIntPregs; p++) inl[p] = 1'b0;
    if (is_int) begin
      foreach (list_i[k]) inl[list_i[k]] = 1'b1;
      for (int unsigned p = 0; p < nint; p++) if (free_i[p] && !inl[p]) q.push_back(p);
    end else begin
      foreach (list_f[k]) inl[list_f[k]] = 1'b1;
      for (int unsigned p = 0; p < nfp; p++) if (free_f[p] && !inl[p]) q.push_back(p);
    end
  endfunction

  // List refill at the end of a cycle without recovery: pops from the front, then pool
  // registers of the cycle's start until the list holds dw entries.
  function void refill(int unsigned pop_i, int unsigned pop_f, int unsigned pi[$],
                       int unsigned pf[$]);
    repeat (pop_i) void'(list_i.pop_front());
    repeat (pop_f) void'(list_f.pop_front());
    foreach (pi[k]) if (list_i.size() < dw) list_i.push_back(pi[k]);
    foreach (pf[k]) if (list_f.size() < dw) list_f.push_back(pf[k]);
  endfunction

  function void step(cyc_in_t in, rn_tb_op ret_ops[$], output cyc_out_t o);
    bit mis_raw = in.br.valid && in.br.mispredict;
    bit cor = in.br.valid && !in.br.mispredict && !in.flush;
    br_mask_t resbit = cor ? (br_mask_t'(1) << in.br.br_tag) : '0;
    int unsigned fi[$];
    int unsigned ff[$];
    int unsigned fc[$];
    int unsigned n_v = 0;
    int unsigned n_i = 0;
    int unsigned n_f = 0;
    int unsigned n_b = 0;
    int unsigned need_rob = 0;
    int unsigned need_iiq = 0;
    int unsigned need_miq = 0;
    int unsigned need_fiq = 0;
    int unsigned need_lq = 0;
    int unsigned need_sq = 0;
    bit ds_fire;
    bit fit_i;
    bit fit_f;
    bit fit_c;
    int unsigned pi[$];
    int unsigned pf[$];

    o = '{default: 0};
    dis_ops.delete();
    for (int unsigned j = 0; j < rw; j++) begin
      for (int unsigned k = j + 1; k < rw; k++) begin
        if (in.ret[j].valid && in.ret[k].valid && in.ret[j].rd_type != RegNone &&
            in.ret[j].rd_type == in.ret[k].rd_type && in.ret[j].rd == in.ret[k].rd)
          o.ret_same_rd = 1'b1;
      end
    end
    // allocation from the lists, refill candidates from the pools, both of the cycle's start
    fi = list_i;
    ff = list_f;
    pool_regs(1'b1, pi);
    pool_regs(1'b0, pf);
    for (int unsigned c = 0; c < nck; c++) if (!ck_busy[c]) fc.push_back(c);
    o.int_free  = fi.size();
    o.fp_free   = ff.size();
    o.int_empty = (fi.size() == 0);
    o.fp_empty  = (ff.size() == 0);
    o.ckpt_full = (fc.size() == 0);

    // ---- DS: the dispatch register's needs against the free counts of this cycle ----
    for (int unsigned k = inflight.size() - dreg_n; k < inflight.size(); k++) begin
      uop_t u = inflight[k].u;
      need_rob++;
      need_iiq += (u.iq == IqInt);
      need_miq += (u.iq == IqMem);
      need_fiq += (u.iq == IqFp);
      need_lq += inflight[k].lq_user;
      need_sq += inflight[k].sq_user;
    end
    if (dreg_n > 0) begin
      o.blk_rob = in.rob_free < need_rob;
      o.blk_int_iq = in.int_iq_free < need_iiq;
      o.blk_mem_iq = in.mem_iq_free < need_miq;
      o.blk_fp_iq = in.fp_iq_free < need_fiq;
      o.blk_lq = in.lq_free < need_lq;
      o.blk_sq = in.sq_free < need_sq;
    end
    ds_fire = (dreg_n > 0) && !(o.blk_rob || o.blk_int_iq || o.blk_mem_iq || o.blk_fp_iq ||
                                 o.blk_lq || o.blk_sq) && !in.flush && !mis_raw;

    // ---- R: the decode group against free registers, checkpoints and the dispatch register ----
    for (int unsigned s = 0; s < dw; s++) begin
      if (!in.dec.valid[s]) continue;
      n_v++;
      n_i += (in.dec.uops[s].rd_type == RegInt);
      n_f += (in.dec.uops[s].rd_type == RegFp);
      n_b += (in.dec.uops[s].fu == FuBranch);
    end
    fit_i = n_i <= fi.size();
    fit_f = n_f <= ff.size();
    fit_c = n_b <= fc.size();
    o.ready = fit_i && fit_f && fit_c && ((dreg_n == 0) || ds_fire);
    o.check_ready = (n_v > 0) && !in.flush && !mis_raw;
    o.fire = (n_v > 0) && o.ready && !in.flush && !mis_raw;
    if (n_v > 0) begin
      o.blk_int_reg = !fit_i;
      o.blk_fp_reg = !fit_f;
      o.blk_ckpt = !fit_c;
      o.blk_dreg = (dreg_n > 0) && !ds_fire;
    end

    // ---- DS outputs: indices from the tails of this cycle, masks without this resolution ----
    if (ds_fire) begin
      int unsigned pos = 0;
      int unsigned lqn = 0;
      int unsigned sqn = 0;
      for (int unsigned k = inflight.size() - dreg_n; k < inflight.size(); k++) begin
        rn_tb_op op = inflight[k];
        uop_t d;
        if (in.rob_tail + pos >= nrob) o.rob_wrap = 1'b1;
        if (in.lq_tail + lqn >= nlq) o.lq_wrap = 1'b1;
        if (in.sq_tail + sqn >= nsq) o.sq_wrap = 1'b1;
        op.u.rob_idx = rob_idx_t'((in.rob_tail + pos) % nrob);
        op.u.lq_idx  = lq_idx_t'((in.lq_tail + lqn) % nlq);
        op.u.sq_idx  = sq_idx_t'((in.sq_tail + sqn) % nsq);
        pos++;
        lqn += op.lq_user;
        sqn += op.sq_user;
        if ((op.u.br_mask & resbit) != 0) o.cor_dis = 1'b1;
        op.u.br_mask &= ~resbit;
        d = op.u;
        o.dis[op.slot] = d;
        o.dis_valid[op.slot] = 1'b1;
        dis_ops.push_back(op);
      end
    end

    // ---- next state ----
    if (in.flush) begin
      // retirements of this cycle first, then everything from the architectural maps
      o.flush = 1'b1;
      o.flush_mis = mis_raw;
      foreach (ret_ops[k]) o.flush_ret = 1'b1;
      do_retire(in, ret_ops);
      for (int unsigned p = 0; p < MaxIntPregs; p++) free_i[p] = (p < nint) && (p != 0);
      for (int unsigned p = 0; p < MaxFpPregs; p++) free_f[p] = (p < nfp);
      for (int unsigned r = 0; r < 32; r++) begin
        map_i[r] = arch_i[r];
        map_f[r] = arch_f[r];
        free_i[arch_i[r]] = 1'b0;
        free_f[arch_f[r]] = 1'b0;
      end
      for (int unsigned c = 0; c < MaxCheckpoints; c++) ck_busy[c] = 1'b0;
      foreach (inflight[i]) inflight[i].killed = 1'b1;
      inflight.delete();
      dreg_n = 0;
      return;
    end

    do_retire(in, ret_ops);

    if (mis_raw) begin
      // maps from checkpoint t; registers of every micro-op younger than the branch return;
      // t and every checkpoint younger than it are freed; the dispatch register is cleared
      int unsigned t = 32'(in.br.br_tag);
      rn_tb_op keep[$];
      rn_tb_op owner = ck_owner[t];
      o.mis = 1'b1;
      o.mis_dreg = (dreg_n > 0);
      if (t >= nck || !ck_busy[t] || owner == null) begin
        err = $sformatf("mispredict of free checkpoint %0d", t);
        return;
      end
      map_i = ck_map_i[t];
      map_f = ck_map_f[t];
      for (int unsigned k = 0; k < inflight.size(); k++) begin
        rn_tb_op op = inflight[k];
        if (op.u.br_mask[t]) begin
          op.killed = 1'b1;
          if (op.int_dst) free_i[op.u.pdst] = 1'b1;
          if (op.fp_dst) free_f[op.u.pdst] = 1'b1;
          if (op.grp == owner.grp) o.mis_group = 1'b1;
        end else begin
          if (k >= inflight.size() - dreg_n) err = "dispatch register survives a mispredict";
          keep.push_back(op);
        end
      end
      inflight = keep;
      for (int unsigned c = 0; c < nck; c++) begin
        if (ck_busy[c] && c != t && ck_older[c][t]) begin
          ck_busy[c]   = 1'b0;
          o.mis_nested = 1'b1;
        end
      end
      ck_busy[t] = 1'b0;
      dreg_n = 0;
      return;
    end

    if (cor) begin
      int unsigned t = 32'(in.br.br_tag);
      if (t >= nck || !ck_busy[t]) begin
        err = $sformatf("correct resolution of free checkpoint %0d", t);
        return;
      end
      ck_busy[t] = 1'b0;
      for (int unsigned c = 0; c < MaxCheckpoints; c++) ck_older[c][t] = 1'b0;
      foreach (inflight[k]) inflight[k].u.br_mask[t] = 1'b0;
      o.cor_r = o.fire;
    end

    if (ds_fire) begin
      foreach (dis_ops[k]) dis_ops[k].dispatched = 1'b1;
      dreg_n = 0;
    end

    if (o.fire) begin
      int unsigned mi[32] = map_i;
      int unsigned mf[32] = map_f;
      bit wr_i[32];
      bit wr_f[32];
      br_mask_t gmask = '0;
      int unsigned ki = 0;
      int unsigned kf = 0;
      int unsigned kb = 0;
      for (int unsigned c = 0; c < nck; c++) gmask[c] = ck_busy[c];
      for (int r = 0; r < 32; r++) begin
        wr_i[r] = 1'b0;
        wr_f[r] = 1'b0;
      end
      grp++;
      for (int unsigned s = 0; s < dw; s++) begin
        rn_tb_op op;
        uop_t u;
        if (!in.dec.valid[s]) continue;
        u = in.dec.uops[s];
        op = new();
        op.seq = u.pc;
        op.grp = grp;
        op.slot = s;
        if ((u.rs1_type == RegInt && wr_i[u.rs1]) || (u.rs1_type == RegFp && wr_f[u.rs1]) ||
            (u.rs2_type == RegInt && wr_i[u.rs2]) || (u.rs2_type == RegFp && wr_f[u.rs2]))
          o.dep = 1'b1;
        u.prs1 = lookup(u.rs1_type, u.rs1, mi, mf);
        u.prs2 = lookup(u.rs2_type, u.rs2, mi, mf);
        u.prs3 = lookup(u.rs3_type, u.rs3, mi, mf);
        u.rob_idx = '0;
        u.lq_idx = '0;
        u.sq_idx = '0;
        if (u.rd_type == RegInt) begin
          if (u.rd == 0) err = "integer destination x0 generated";
          u.stale_pdst = preg_t'(mi[u.rd]);
          u.pdst = preg_t'(fi[ki]);
          ki++;
          free_i[u.pdst] = 1'b0;
          mi[u.rd] = 32'(u.pdst);
          wr_i[u.rd] = 1'b1;
          op.int_dst = 1'b1;
        end else if (u.rd_type == RegFp) begin
          u.stale_pdst = preg_t'(mf[u.rd]);
          u.pdst = preg_t'(ff[kf]);
          kf++;
          free_f[u.pdst] = 1'b0;
          mf[u.rd] = 32'(u.pdst);
          wr_f[u.rd] = 1'b1;
          op.fp_dst = 1'b1;
        end
        u.br_mask = gmask;
        if (u.fu == FuBranch) begin
          int unsigned t = fc[kb];
          kb++;
          u.br_tag = br_tag_t'(t);
          ck_busy[t] = 1'b1;
          ck_map_i[t] = mi;  // the map after the branch itself
          ck_map_f[t] = mf;
          ck_older[t] = gmask;
          ck_owner[t] = op;
          gmask[t] = 1'b1;
          op.is_br = 1'b1;
          op.tag = t;
        end
        op.u = u;
        op.lq_user = is_lq_user(u);
        op.sq_user = is_sq_user(u);
        inflight.push_back(op);
      end
      map_i  = mi;
      map_f  = mf;
      dreg_n = n_v;
    end
    refill(o.fire ? n_i : 0, o.fire ? n_f : 0, pi, pf);
  endfunction

  // Every physical register exactly once in the free list, the architectural map or the
  // destinations in flight; the speculative map holds no free register. "" when it holds.
  function string conservation();
    int unsigned cnt_i[MaxIntPregs];
    int unsigned cnt_f[ MaxFpPregs];
    for (int unsigned p = 0; p < MaxIntPregs; p++) cnt_i[p] = 32'(free_i[p]);
    for (int unsigned p = 0; p < MaxFpPregs; p++) cnt_f[p] = 32'(free_f[p]);
    for (int unsigned r = 0; r < 32; r++) begin
      cnt_i[arch_i[r]]++;
      cnt_f[arch_f[r]]++;
      if (free_i[map_i[r]]) return $sformatf("x%0d maps to free preg %0d", r, map_i[r]);
      if (free_f[map_f[r]]) return $sformatf("f%0d maps to free preg %0d", r, map_f[r]);
    end
    foreach (list_i[k]) begin
      if (!free_i[list_i[k]]) return $sformatf("x-preg %0d in the list but not free", list_i[k]);
      for (int m = k + 1; m < list_i.size(); m++)
      if (list_i[m] == list_i[k]) return $sformatf("x-preg %0d twice in the list", list_i[k]);
    end
    foreach (list_f[k]) begin
      if (!free_f[list_f[k]]) return $sformatf("f-preg %0d in the list but not free", list_f[k]);
      for (int m = k + 1; m < list_f.size(); m++)
      if (list_f[m] == list_f[k]) return $sformatf("f-preg %0d twice in the list", list_f[k]);
    end
    foreach (inflight[k]) begin
      if (inflight[k].int_dst) cnt_i[inflight[k].u.pdst]++;
      if (inflight[k].fp_dst) cnt_f[inflight[k].u.pdst]++;
    end
    for (int unsigned p = 0; p < MaxIntPregs; p++) begin
      if (cnt_i[p] != ((p < nint) ? 1 : 0))
        return $sformatf("x-preg %0d held %0d times (free %0d)", p, cnt_i[p], free_i[p]);
    end
    for (int unsigned p = 0; p < MaxFpPregs; p++) begin
      if (cnt_f[p] != ((p < nfp) ? 1 : 0))
        return $sformatf("f-preg %0d held %0d times (free %0d)", p, cnt_f[p], free_f[p]);
    end
    return "";
  endfunction

  function string state_str();
    string s;
    string b = "";
    for (int c = int'(nck) - 1; c >= 0; c--) b = {b, ck_busy[c] ? "1" : "0"};
    s = $sformatf(
        "model: free x=%0d f=%0d, busy checkpoints=%s, in flight=%0d, dispatch reg=%0d",
        count_free_i(),
        count_free_f(),
        b,
        inflight.size(),
        dreg_n
    );
    return s;
  endfunction
endclass
