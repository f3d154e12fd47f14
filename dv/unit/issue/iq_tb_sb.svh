// iq_tb_sb: scoreboard of the issue-unit test. For every micro-op on alu_issue_o, mem_issue_o
// and fp_issue_o it checks, against the reference (iq_tb_ref):
//   - it was dispatched, not killed before, and is issued once (payload as dispatched, br_mask
//     with the resolved bits cleared, right queue, ALU 0 for branches and CSR, the last ALU
//     for multiply and divide, any ALU for the other single-cycle micro-ops);
//   - it was selected no earlier than the cycle after its dispatch and after every source's
//     final wakeup, and each operand equals the value of the source's producer (bypass
//     included; integer register 0 reads zero), with the data bits an injection inverted in
//     the stored word when read from the array; FP issue carries the resolved rounding mode;
//   - an integer-queue micro-op that read a word failing its parity carries the hardware-error
//     exception (exc_valid, ExcHardwareError), and every flagged read goes to the expected
//     parity events of the cycle (iq_tb_par);
//   - an at_head micro-op was selected while it was the ROB head;
//   - memory micro-ops never pass an unissued FENCE or ROB-head operation, and a FENCE
//     leaves only as the oldest (strictly age-ordered, out-of-order memory queue);
//   - select order, checked when a micro-op issues, for each earlier cycle in which it was
//     ready and no load cancel, mispredict or flush could hide a select: every ALU that may
//     take it selected something (no idle ALU) older than it (oldest ready first), or, on
//     ALU 0, a branch or CSR access (those first); the FP queue selected an older micro-op;
//   - memory queue select, every clean cycle: exactly the oldest ready entries on the ready
//     pipes, with the barrier rules (check_select_mem);
// and every cycle that the free counts equal the occupancy, and that something issues while
// micro-ops wait (watchdog). It measures the cycles between dependent selects (back to back)
// and from a load's AG to its consumer's EX.
class iq_tb_sb;

  iq_tb_ref rf;
  iq_tb_par par;
  tb_cfg_t  cfg;
  string    error;
  rm_e      frm;
  int       last_issue;
  int       watchdog;
  int       n_issued                                                                [3];
  int       b2b_hist[int];  // select distance of dependent single-cycle pairs
  int       ltu_hist[int];  // load AG to consumer EX
  int       alu_to_load[int];  // ALU select to dependent load select
  int       n_same_cycle_wake;  // dispatched in the cycle of the producer's wakeup
  int       n_group_dep;  // source produced by an older slot of the same group
  int       n_select_checks;
  int       n_mem_select_checks;  // memory select cycles checked with a ready entry
  int       n_fma_bypass;  // FP operands taken from the FMA result bypass
  int       fma_dep_hist[int];  // FMA to dependent FMA: issue distance
  int       max_occ                                                                 [3];

  function new(iq_tb_ref r, iq_tb_par pp, tb_cfg_t c);
    rf = r;
    par = pp;
    cfg = c;
    watchdog = 400;
    last_issue = 0;
  endfunction

  function int id_of(uop_t u);
    return int'((u.pc - 64'h0000_0040_0000_0000) >> 2);
  endfunction

  // Micro-op on an issue port: the PC carries the id on integer and memory issue; FP issue
  // carries no PC, its ROB index and destination name the micro-op.
  function int issued_id(q_e q, uop_t u);
    return (q == QFp) ? rf.id_of_fp(u.rob_idx, u.pdst) : id_of(u);
  endfunction

  // The fields of the dispatched micro-op that an issue port carries (doc/units/issue.rst,
  // per-queue payloads); every other field of issue_t.uop is zero.
  function uop_t carried(q_e q, uop_t d);
    uop_t u = '0;
    u.iq = d.iq;
    u.at_head = d.at_head;
    u.pdst = d.pdst;
    u.rob_idx = d.rob_idx;
    u.br_mask = d.br_mask;
    u.rs1_type = d.rs1_type;
    u.rs2_type = d.rs2_type;
    u.rd_type = d.rd_type;
    u.prs1 = d.prs1;
    u.prs2 = d.prs2;
    unique case (q)
      QInt: begin
        u.pc = d.pc;
        u.insn = d.insn;
        u.is_rvc = d.is_rvc;
        u.fu = d.fu;
        u.alu_op = d.alu_op;
        u.br_op = d.br_op;
        u.mul_op = d.mul_op;
        u.div_op = d.div_op;
        u.is_word = d.is_word;
        u.csr_op = d.csr_op;
        u.csr_imm = d.csr_imm;
        u.sys_op = d.sys_op;
        u.cf_kind = d.cf_kind;
        u.op1_sel = d.op1_sel;
        u.op2_sel = d.op2_sel;
        u.imm = d.imm;
        u.rs1 = d.rs1;
        u.pred_taken = d.pred_taken;
        u.pred_target = d.pred_target;
        u.bp_meta = d.bp_meta;
        u.lq_idx = d.lq_idx;
        u.sq_idx = d.sq_idx;
        u.br_tag = d.br_tag;
      end
      QMem: begin
        u.pc = d.pc;
        u.fu = d.fu;
        u.is_fence = d.is_fence;
        u.mem_size = d.mem_size;
        u.mem_signed = d.mem_signed;
        u.amo_op = d.amo_op;
        u.imm = d.imm;
        u.lq_idx = d.lq_idx;
        u.sq_idx = d.sq_idx;
      end
      default: begin
        u.fu = d.fu;
        u.fp_op = d.fp_op;
        u.fp_fmt = d.fp_fmt;
        u.fp_int_fmt = d.fp_int_fmt;
        u.rm = d.rm;
        u.rs3_type = d.rs3_type;
        u.prs3 = d.prs3;
      end
    endcase
    return u;
  endfunction

  function void fail(string s);
    if (error == "") error = s;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Select history
  // ---------------------------------------------------------------------------------------------
  function int sel_int(int t, int p);
    return rf.h_sel_int.exists(t * 4 + p) ? rf.h_sel_int[t*4+p] : -1;
  endfunction

  function bit sel_is(int t, int p, fu_e fu);
    int x = sel_int(t, p);
    return x >= 0 && rf.recs[x].uop.fu == fu;
  endfunction

  function bit hbit(ref bit h[int], input int t);
    return h.exists(t) ? h[t] : 1'b0;
  endfunction

  // No select of cycle t can have been killed unseen or blocked by a kill.
  function bit clean(int t);
    for (int u = t - 1; u <= t + 1; u++) if (hbit(rf.h_cancel, u)) return 0;
    for (int u = t - 2; u <= t + 1; u++) if (hbit(rf.h_squash, u)) return 0;
    return 1;
  endfunction

  function bit head_ok(iq_tb_rec r, int t);
    if (!r.uop.at_head) return 1;
    return hbit(rf.h_head_valid, t) && rf.h_head_idx.exists(t) && rf.h_head_idx[t] == r.uop.rob_idx;
  endfunction

  // ALU 0 only: branches and CSR accesses (priority there).
  function bit alu0_only(iq_tb_rec r);
    return r.uop.fu == FuBranch || r.uop.fu == FuCsr;
  endfunction

  function bit blocked_int(iq_tb_rec r, int t);
    int last = cfg.num_alus - 1;
    if (!head_ok(r, t)) return 1;
    if ((r.uop.fu == FuMul || r.uop.fu == FuDiv) && hbit(rf.h_muldiv_stall, t)) return 1;
    if (r.uop.fu == FuMul && hbit(rf.h_div_wb_req, t)) return 1;
    if (r.uop.fu == FuDiv && (hbit(rf.h_div_busy, t) || sel_is(t - 1, last, FuDiv))) return 1;
    return 0;
  endfunction

  // Ready in cycle t and not selected: every ALU that may take it selected an older micro-op,
  // or ALU 0 a branch or CSR access (a ready one of those wins ALU 0 at any age).
  function void check_select_int(iq_tb_rec r, int s);
    int w0 = rf.ready_time(r);
    int last = cfg.num_alus - 1;
    if (w0 < s - 64) w0 = s - 64;
    for (int t = w0; t < s; t++) begin
      if (!clean(t) || blocked_int(r, t)) continue;
      n_select_checks++;
      for (int q = 0; q <= last; q++) begin
        int x;
        if (alu0_only(r) && q != 0) continue;
        if ((r.uop.fu == FuMul || r.uop.fu == FuDiv) && q != last) continue;
        x = sel_int(t, q);
        if (x < 0) begin
          fail($sformatf("ALU %0d selected nothing in cycle %0d while ready: %s", q, t, r.describe()
               ));
          return;
        end
        if (q == 0 && alu0_only(r) && !alu0_only(rf.recs[x])) begin
          fail($sformatf(
               "ALU 0 selected %s in cycle %0d over a ready branch or CSR access: %s",
               rf.recs[x].describe(),
               t,
               r.describe()
               ));
          return;
        end
        if (q == 0 && !alu0_only(r) && alu0_only(rf.recs[x])) continue;
        if (x > r.id) begin
          fail($sformatf(
               "ALU %0d selected a younger micro-op in cycle %0d: %s over the ready %s",
               q,
               t,
               rf.recs[x].describe(),
               r.describe()
               ));
          return;
        end
      end
    end
  endfunction

  function void check_select_fp(iq_tb_rec r, int s, ref fpu_ready_t hist[int]);
    int w0 = rf.ready_time(r);
    int pipe = iq_tb_fpu::pipe_of(r.uop.fp_op);
    int fp_port = (pipe == 0) ? 0 : 1;  // FMA pipe on port 0, the others on port 1
    if (w0 < s - 64) w0 = s - 64;
    for (int t = w0; t < s; t++) begin
      fpu_ready_t h;
      int x;
      if (!clean(t) || !hist.exists(t)) continue;
      h = hist[t];
      if ((pipe == 0 && !h.fma) || (pipe == 1 && !h.misc) || (pipe == 2 && !h.divsqrt)) continue;
      n_select_checks++;
      x = rf.h_sel_fp.exists(t * 2 + fp_port) ? rf.h_sel_fp[t*2+fp_port] : -1;
      if (x < 0 || x > r.id) begin
        fail($sformatf(
             "FP queue port %0d selected %s in cycle %0d while ready: %s",
             fp_port,
             x < 0 ? "nothing" : rf.recs[x].describe(),
             t,
             r.describe()
             ));
        return;
      end
    end
  endfunction

  // Memory queue, per select cycle t (doc/units/issue.rst, memory queue): strictly
  // age-ordered, out of order. An entry is present from the cycle after its dispatch until the
  // cycle its micro-op is on the issue output (freed when it leaves RF) or it is killed;
  // unissued until its select cycle. It is ready when its sources are available, an at_head
  // micro-op is the ROB head, no older unissued FENCE or at_head micro-op is present, a FENCE
  // is the oldest present entry, and no FENCE or at_head micro-op (LR, SC, AMO) was selected
  // in t - 1 (it is in RF). Port 0,
  // when its pipe is ready, takes the oldest ready entry and port 1 the next (none after a
  // FENCE); with pipe 0 not ready, port 1 takes the oldest. The selects of t must be exactly
  // these; checked in the cycle they reach the issue output (t + 2), on clean cycles only.
  function bit mem_present(iq_tb_rec x, int t);
    if (x.disp_cyc >= t) return 0;
    if (x.killed && x.kill_cyc <= t) return 0;
    if (x.issued && x.issue_cyc <= t) return 0;
    return 1;
  endfunction

  function bit mem_unissued(iq_tb_rec x, int t);
    return mem_present(x, t) && !(x.issued && x.issue_cyc - 2 < t);
  endfunction

  function bit mem_barrier(iq_tb_rec x);
    return x.uop.fu == FuFence || x.uop.at_head;
  endfunction

  function int sel_mem(int t, int a);
    return rf.h_sel_mem.exists(t * 2 + a) ? rf.h_sel_mem[t*2+a] : -1;
  endfunction

  function string mem_name(int id);
    return id < 0 ? "nothing" : rf.recs[id].describe();
  endfunction

  function void check_select_mem(int t, ref bit [1:0] hist[int]);
    int ready[$];
    bit older_barrier = 0;
    bit older_present = 0;
    bit barrier_in_rf = 0;
    int exp_sel[2];
    int cand1;
    // Memory micro-ops that can no longer be present in cycle t leave the window.
    while (rf.mem_order.size() != 0) begin
      iq_tb_rec x = rf.recs[rf.mem_order[0]];
      if (!((x.killed && x.kill_cyc < t - 4) || (x.issued && x.issue_cyc < t - 4))) break;
      void'(rf.mem_order.pop_front());
    end
    if (!clean(t) || !hist.exists(t)) return;
    for (int a = 0; a < cfg.num_agus; a++) begin
      int x = sel_mem(t - 1, a);
      if (x >= 0 && mem_barrier(rf.recs[x])) barrier_in_rf = 1;
    end
    foreach (rf.mem_order[i]) begin
      iq_tb_rec x = rf.recs[rf.mem_order[i]];
      if (!mem_present(x, t)) continue;
      if (mem_unissued(
              x, t
          ) && !older_barrier && !barrier_in_rf && rf.ready_time(
              x
          ) <= t && head_ok(
              x, t
          ) && (x.uop.fu != FuFence || !older_present))
        ready.push_back(x.id);
      older_present = 1;
      if (mem_unissued(x, t) && mem_barrier(x)) older_barrier = 1;
    end
    cand1   = (ready.size() > 1 && rf.recs[ready[0]].uop.fu != FuFence) ? ready[1] : -1;
    exp_sel = '{-1, -1};
    if (hist[t][0]) begin
      exp_sel[0] = ready.size() > 0 ? ready[0] : -1;
      if (cfg.num_agus > 1 && hist[t][1]) exp_sel[1] = cand1;
    end else if (cfg.num_agus > 1 && hist[t][1]) begin
      exp_sel[1] = ready.size() > 0 ? ready[0] : -1;
    end
    if (ready.size() != 0) n_mem_select_checks++;
    for (int a = 0; a < cfg.num_agus; a++) begin
      int got = sel_mem(t, a);
      if (got != exp_sel[a]) begin
        fail({
             $sformatf(
                 "memory queue selected on pipe %0d in cycle %0d (pipes ready %b, %0d ready): ",
                 a,
                 t,
                 hist[t],
                 ready.size()
             ),
             $sformatf("%s, expected %s", mem_name(got), mem_name(exp_sel[a]))
             });
        return;
      end
    end
  endfunction

  // An FP-queue source whose producer's FMA result is written on FPU port 0 in the issue
  // cycle: the operand comes from the FMA result bypass, the array word read in RF is stale.
  function bit fma_bypassed(iq_tb_rec r, int k);
    iq_tb_rec pr;
    if (r.q != QFp || !r.src_fp[k] || r.src_prod[k] < 0) return 0;
    pr = rf.recs[r.src_prod[k]];
    return pr.fp_res_port == 0 && pr.fp_res_cyc == rf.cycle;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One issued micro-op (called for the issue outputs of this cycle, before the kills of it)
  // ---------------------------------------------------------------------------------------------
  function iq_tb_rec accept(q_e q, int p, issue_t is);
    int              id = issued_id(q, is.uop);
    iq_tb_rec        r;
    uop_t            exp;
    int              s = rf.cycle - 2;
    bit              rf_err = 0;
    bit              flagged;
    bit       [63:0] flip                      [3];
    if (!rf.recs.exists(id)) begin
      fail($sformatf(
           "%s port %0d: unknown micro-op (pc %h rob %0d)", q.name(), p, is.uop.pc, is.uop.rob_idx
           ));
      return null;
    end
    r = rf.recs[id];
    if (r.issued) begin
      fail($sformatf("issued twice (port %0d): %s", p, r.describe()));
      return null;
    end
    if (r.killed) begin
      fail($sformatf("killed micro-op issued on %s port %0d: %s", q.name(), p, r.describe()));
      return null;
    end
    if (r.q != q) fail($sformatf("issued from the wrong queue (%s): %s", q.name(), r.describe()));
    // Register-file parity: each source read from the array in the RF cycle (not integer
    // register 0, not an FP operand taken from the FMA result bypass) returns its stored word;
    // a failing parity marks an integer-queue micro-op with the hardware-error exception.
    for (int k = 0; k < 3; k++) begin
      flip[k] = '0;
      if (!r.src_used[k] || fma_bypassed(r, k)) continue;
      flip[k] = par.source_read(r, p, k, flagged);
      rf_err  = rf_err || flagged;
    end
    exp = r.uop;
    exp.br_mask = r.mask;
    exp = carried(q, exp);
    if (q == QInt && rf_err) begin
      exp.exc_valid = 1'b1;
      exp.exc_cause = ExcHardwareError;
      par.n_alu_exc++;
    end
    if (is.uop != exp) begin
      fail($sformatf(
           "payload differs from the carried fields of the dispatched micro-op: %s\n  got %h\n  exp %h",
           r.describe(),
           is.uop,
           exp
           ));
    end
    if (s < rf.ready_time(r)) begin
      fail($sformatf(
           "selected in cycle %0d before its sources were available (cycle %0d): %s",
           s,
           rf.ready_time(
               r
           ),
           r.describe()
           ));
    end
    for (int k = 0; k < 3; k++) begin
      bit [63:0] d = (k == 0) ? is.rs1_data : (k == 1) ? is.rs2_data : is.rs3_data;
      // FMA to dependent: the operand is the FMA result written on FPU port 0 in this cycle.
      if (q == QFp && is.fp_byp[k]) begin
        iq_tb_rec pr = (r.src_used[k] && r.src_prod[k] >= 0) ? rf.recs[r.src_prod[k]] : null;
        if (pr == null || !r.src_fp[k] || pr.fp_res_port != 0 || pr.fp_res_cyc != rf.cycle)
          fail($sformatf(
               "operand %0d marked for the FMA result bypass, but its producer's result is not on FPU port 0 now: %s",
               k + 1,
               r.describe()
               ));
        else n_fma_bypass++;
        continue;
      end
      if (q != QFp && is.fp_byp != '0)
        fail($sformatf("bypass bits off the FP issue: %s", r.describe()));
      if (r.src_used[k] && d != (r.src_val[k] ^ flip[k])) begin
        string how = "";
        if (r.src_prod[k] >= 0) begin
          iq_tb_rec pr = rf.recs[r.src_prod[k]];
          how = $sformatf(" producer %s woken %0d", pr.describe(), pr.final_wake);
        end
        fail($sformatf(
             "operand %0d is %h, expected %h: %s%s",
             k + 1,
             d,
             r.src_val[k] ^ flip[k],
             r.describe(),
             how
             ));
      end
    end
    if (!head_ok(r, s)) begin
      fail($sformatf(
           "at_head micro-op selected in cycle %0d while the head was %0b/%0d: %s",
           s,
           hbit(
               rf.h_head_valid, s
           ),
           rf.h_head_idx.exists(
               s
           ) ? rf.h_head_idx[s] : -1,
           r.describe()
           ));
    end
    if (q == QFp) begin
      rm_e rm = (r.uop.rm == RmDyn) ? frm : r.uop.rm;
      if (is.rm != rm)
        fail($sformatf("rounding mode %0d, expected %0d: %s", is.rm, rm, r.describe()));
    end
    if (q == QInt) begin
      if ((r.uop.fu == FuBranch || r.uop.fu == FuCsr) && p != 0)
        fail($sformatf("branch or CSR on ALU %0d: %s", p, r.describe()));
      if ((r.uop.fu == FuMul || r.uop.fu == FuDiv) && p != cfg.num_alus - 1)
        fail($sformatf("multiply or divide on ALU %0d: %s", p, r.describe()));
    end
    // Issued: the entry was freed when it left register read.
    r.issued = 1;
    r.issue_cyc = rf.cycle;
    r.port = p;
    for (int k = 0; k < 3; k++) begin
      if (r.src_used[k]) begin
        int f = rf.file_of(r.src_fp[k]);
        int pr = rf.src_preg(r, k);
        rf.readers[f][pr]--;
      end
    end
    if (q == QInt && r.single_cycle() && r.has_dst) r.final_wake = s;
    n_issued[q]++;
    last_issue = rf.cycle;
    return r;
  endfunction

  function void measure(iq_tb_rec r);
    int s = r.issue_cyc - 2;
    int rt = rf.ready_time(r);
    for (int k = 0; k < 3; k++) begin
      iq_tb_rec pr;
      if (!r.src_used[k] || r.src_prod[k] < 0) continue;
      pr = rf.recs[r.src_prod[k]];
      if (pr.final_wake == r.disp_cyc) n_same_cycle_wake++;
      if (pr.disp_cyc == r.disp_cyc) n_group_dep++;
      if (rf.src_ready(r, k) != rt || rt <= r.disp_cyc + 1) continue;
      // This source was the last to become available.
      if (pr.q == QInt && pr.single_cycle() && r.q == QInt && r.single_cycle())
        b2b_hist[s-(pr.issue_cyc-2)]++;
      if (pr.q == QInt && pr.single_cycle() && r.q == QMem) alu_to_load[s-(pr.issue_cyc-2)]++;
      if (pr.q == QMem && pr.ag_cyc >= 0 && r.q == QInt) ltu_hist[r.issue_cyc-pr.ag_cyc]++;
      if (pr.q == QFp && r.q == QFp && pr.fp_res_port == 0 && iq_tb_fpu::pipe_of(r.uop.fp_op) == 0)
        fma_dep_hist[r.issue_cyc-pr.issue_cyc]++;
    end
  endfunction

  // All issue outputs of this cycle.
  function void issue_cycle(issue_t alu[2], issue_t mem[2], issue_t fp[2], ref fpu_ready_t fh[int],
                            ref bit [1:0] ah[int]);
    int       mem_ids          [$];
    int       fp_ids           [2];
    iq_tb_rec r;
    int       s = rf.cycle - 2;
    error = "";
    par.begin_cycle();
    for (int p = 0; p < cfg.num_alus; p++) begin
      if (!alu[p].valid) continue;
      r = accept(QInt, p, alu[p]);
      if (r == null) continue;
      rf.h_sel_int[s*4+p] = r.id;
    end
    // Memory: strictly age-ordered, out of order (doc/units/issue.rst, memory queue): a
    // micro-op never passes an older unissued FENCE or ROB-head operation (AMO, LR, SC, device
    // access), and a FENCE leaves only as the oldest waiting memory micro-op.
    for (int a = 0; a < cfg.num_agus; a++) if (mem[a].valid) mem_ids.push_back(id_of(mem[a].uop));
    foreach (mem_ids[i]) begin
      iq_tb_rec me;
      if (!rf.recs.exists(mem_ids[i]) || rf.recs[mem_ids[i]].issued) continue;
      me = rf.recs[mem_ids[i]];
      foreach (rf.pending[QMem][j]) begin
        iq_tb_rec older;
        if (rf.pending[QMem][j] == mem_ids[i]) break;
        if (!rf.recs.exists(rf.pending[QMem][j])) continue;
        older = rf.recs[rf.pending[QMem][j]];
        if (older.issued || (older.id inside {mem_ids})) continue;
        if (older.uop.fu == FuFence || older.uop.at_head)
          fail($sformatf(
               "memory micro-op passed an unissued barrier: %s; barrier %s",
               me.describe(),
               older.describe()
               ));
        else if (me.uop.fu == FuFence)
          fail($sformatf(
               "FENCE issued before an older memory micro-op: %s; older %s",
               me.describe(),
               older.describe()
               ));
      end
    end
    for (int a = 0; a < cfg.num_agus; a++) begin
      if (!mem[a].valid) continue;
      r = accept(QMem, a, mem[a]);
      if (r == null) continue;
      rf.h_sel_mem[s*2+a] = r.id;
    end
    for (int f = 0; f < 2; f++) begin
      fp_ids[f] = -1;
      rf.fp_issue_id[f] = -1;
      if (!fp[f].valid) continue;
      r = accept(QFp, f, fp[f]);
      if (r == null) continue;
      rf.h_sel_fp[s*2+f] = r.id;
      fp_ids[f] = r.id;
      rf.fp_issue_id[f] = r.id;
    end
    // Remove the issued ones from the waiting lists, then check select order and measure.
    for (int q = 0; q < 3; q++) begin
      int keep[$];
      foreach (rf.pending[q][i])
      if (!rf.recs[rf.pending[q][i]].issued) keep.push_back(rf.pending[q][i]);
      rf.pending[q] = keep;
    end
    for (int p = 0; p < cfg.num_alus; p++) begin
      int id = alu[p].valid ? id_of(alu[p].uop) : -1;
      if (id >= 0 && rf.recs.exists(id) && rf.recs[id].issue_cyc == rf.cycle) begin
        check_select_int(rf.recs[id], s);
        measure(rf.recs[id]);
      end
    end
    foreach (mem_ids[i]) begin
      if (rf.recs.exists(mem_ids[i]) && rf.recs[mem_ids[i]].issue_cyc == rf.cycle)
        measure(rf.recs[mem_ids[i]]);
    end
    check_select_mem(s, ah);
    for (int f = 0; f < 2; f++) begin
      int id = fp[f].valid ? fp_ids[f] : -1;
      if (id >= 0 && rf.recs.exists(id) && rf.recs[id].issue_cyc == rf.cycle) begin
        check_select_fp(rf.recs[id], s, fh);
        measure(rf.recs[id]);
      end
    end
  endfunction

  // Free counts of this cycle against the occupancy.
  function void check_free(int free[3]);
    for (int q = 0; q < 3; q++) begin
      int occ = rf.occupancy(q_e'(q));
      if (occ > max_occ[q]) max_occ[q] = occ;
      if (free[q] != cfg.iq_size[q] - occ)
        fail($sformatf(
             "%s free count %0d, expected %0d (occupancy %0d of %0d)",
             q_e'(q),
             free[q],
             cfg.iq_size[q] - occ,
             occ,
             cfg.iq_size[q]
             ));
    end
  endfunction

  function void check_watchdog();
    int n = rf.pending[0].size() + rf.pending[1].size() + rf.pending[2].size();
    if (n == 0) begin
      last_issue = rf.cycle;
      return;
    end
    if (rf.cycle - last_issue > watchdog) begin
      string s = "";
      for (int q = 0; q < 3; q++) begin
        if (rf.pending[q].size() != 0) begin
          iq_tb_rec r = rf.recs[rf.pending[q][0]];
          s = {
            s, $sformatf("\n  oldest %s: %s ready at %0d", q_e'(q), r.describe(), rf.ready_time(r))
          };
        end
      end
      fail($sformatf(
           "no micro-op issued for %0d cycles with %0d waiting (livelock):%s", watchdog, n, s));
    end
  endfunction

endclass
