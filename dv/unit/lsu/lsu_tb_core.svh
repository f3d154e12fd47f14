// lsu_tb_core: the core around the LSU as the LSU's specification sees it: rename (ROB index,
// LQ/SQ positions with phase, branch masks and checkpoints, doc/units/decode_rename.rst),
// branch resolution (one per cycle, mispredicts kill every younger instance and restore the
// tails), and commit (doc/units/commit.rst: in-order retirement of up to retire_width per
// cycle with at most one store, ld_count/st_valid, registered head permission, flush on an
// exception or refetch at the head, interrupts at interruptible heads with the head hold,
// FENCE.I's clean request). It holds the reference memory, updated in program order at
// retirement, and the checks:
// * every retiring load's value equals the reference memory with every older store applied
//   (cacheable) or the one device access made for it (device); every exception is the one the
//   page map, the device and the alignment rules give; a load marked for refetch never
//   retires;
// * every performed D-cache write is the oldest committed store not yet written, with its
//   bytes, exactly once, or a write of the ROB head's AMO, SC or crossing store;
// * every device access is made for the ROB head with the permission, once;
// * no load returns data while an older FENCE has not completed, and a FENCE completes only
//   with every older store written and every older load completed;
// * LR/SC/AMO results from the reference memory and the D-cache model's reservation;
// * the LSU's tails and free counts equal the queue occupancy of this model.
class lsu_tb_core;
  tb_cfg_t c;
  elm_tb_rng rng;
  lsu_tb_prog prog;
  lsu_tb_mem refm;
  string error;
  int cycle;

  // Reorder buffer and rename state
  lsu_tb_rec rob[$];
  lsu_tb_rec by_rob[int];
  int kill_at[int];  // ROB index -> cycle its last instance was squashed
  int next_rob;
  int next_seq;
  int next_pc;
  bit wrong_path;
  qpos_t lq_head, lq_tail, sq_head, sq_cmt, sq_tail;
  bit tag_busy[8];
  int tag_free[$];  // checkpoints freed this cycle: allocatable from the next
  int restart_cycle;  // no dispatch before this cycle
  int dispatch_pct;
  // Committed stores not yet written to the D-cache (program order)
  typedef struct {
    u64  pa;
    be_t be;
    u64  data;
    int  seq;
  } cst_t;
  cst_t cst[$];
  int sq_free_at[$];  // cycles from which a drained store's SQ entry is free
  // Head signals (registered: this cycle's values were computed last cycle)
  bit head_valid, head_valid_next;
  int head_idx, head_idx_next;
  bit hold_next;
  // Interrupts and FENCE.I
  int irq_pm;
  bit irq_pending;
  bit clean_req, clean_req_next;
  bit sq_drained_seen;  // sq_drained_o of the last cycle
  // Expected LSU outputs of this cycle (state as of the last edge)
  int exp_lq_free, exp_sq_free, exp_lq_tail, exp_sq_tail;
  int cst_at_start;  // committed stores not written, at the start of the cycle
  bit trace;
  // Values of the snoop line's doublewords in the order another agent wrote them (the first
  // is the value before the first write), and the newest one a retired load returned.
  u64 ext_hist[int][$];
  int ext_last[int];
  int n_snp_checked;
  bit ecc_on;  // the ecc test: loads of its words raise exceptions
  int n_hwerr;
  int n_poison;
  // Device access in flight
  lsu_tb_rec dev_rec;
  // Counters
  int n_retired, n_loads, n_stores, n_flush, n_refetch, n_exc, n_mispredict, n_irq;
  int n_amo, n_lr, n_sc_ok, n_sc_fail, n_dev_ld, n_dev_st, n_fence, n_fencei;
  int n_drains, n_fwd_checked, n_wrong, n_marks, n_hd_writes, n_cross, n_fwd;

  function new(tb_cfg_t c, elm_tb_rng rng, lsu_tb_prog prog, u64 salt);
    this.c = c;
    this.rng = rng;
    this.prog = prog;
    refm = new(salt);
    dispatch_pct = 80;
    irq_pm = 0;
    next_pc = 0;
    next_rob = 0;
    reset_state();
  endfunction

  // Everything but the program position and the reference memory (the top copies the D-cache
  // image into it on a reset: committed stores that had not drained are lost with the LSU).
  function void reset_state();
    rob.delete();
    by_rob.delete();
    kill_at.delete();
    cst.delete();
    sq_free_at.delete();
    wrong_path = 0;
    lq_head = '0;
    lq_tail = '0;
    sq_head = '0;
    sq_cmt = '0;
    sq_tail = '0;
    next_rob = 0;
    for (int i = 0; i < 8; i++) tag_busy[i] = 0;
    tag_free.delete();
    head_valid = 0;
    head_valid_next = 0;
    head_idx = 0;
    head_idx_next = 0;
    hold_next = 0;
    irq_pending = 0;
    clean_req = 0;
    clean_req_next = 0;
    sq_drained_seen = 0;
    dev_rec = null;
    restart_cycle = cycle + 2;
  endfunction

  function void fail(string msg);
    if (error == "") error = msg;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference values
  // ---------------------------------------------------------------------------------------------
  function bit crosses(lsu_tb_op o);
    return int'(o.va[2:0]) + size_bytes(o.size) > 8;
  endfunction

  function bit misaligned(lsu_tb_op o);
    return (o.va & u64'(size_bytes(o.size)) - 1) != 0;
  endfunction

  function u64 ref_raw(lsu_tb_op o);
    u64 v;
    v = 0;
    for (int b = 0; b < size_bytes(o.size); b++)
    v[8*b+:8] = refm.rd(lsu_tb_tlb::pa_of(o.va + u64'(b)));
    return v;
  endfunction

  // The exception an access raises, by the rules of doc/units/lsu.rst ("Misaligned accesses",
  // "Device accesses", "Head sequencer") and the page map: 0 when none.
  function bit expected_exc(lsu_tb_rec r, output exc_cause_e cause, output u64 tval);
    lsu_tb_op o;
    bit st, dev0, dev1, f0, f1;
    u64 last;
    o = r.op;
    if (!r.uses_lq() && !r.uses_sq()) return 0;
    st   = r.kind_is(KStore) || r.kind_is(KSc) || r.kind_is(KAmo);
    last = o.va + u64'(size_bytes(o.size)) - 1;
    dev0 = lsu_tb_tlb::is_dev(o.va);
    dev1 = lsu_tb_tlb::is_dev(last);
    f0   = lsu_tb_tlb::is_fault(o.va);
    f1   = lsu_tb_tlb::is_fault(last);
    tval = o.va;
    if (r.at_head()) begin
      if (misaligned(o)) begin
        cause = r.kind_is(KLr) ? ExcLoadMisaligned : ExcStoreMisaligned;
        return 1;
      end
      if (f0) begin
        cause = r.kind_is(KLr) ? ExcLoadPageFault : ExcStorePageFault;
        return 1;
      end
      if (dev0) begin
        cause = r.kind_is(KLr) ? ExcLoadAccessFault : ExcStoreAccessFault;
        return 1;
      end
      return 0;
    end
    if (f0) begin
      cause = st ? ExcStorePageFault : ExcLoadPageFault;
      return 1;
    end
    // The ecc test's words: nothing stores there, so a load reads the word (doc/units/lsu.rst,
    // "Uncorrectable data errors"; doc/units/dcache.rst, "poisoned line": a precise access fault).
    if (ecc_on && r.kind_is(KLoad)) begin
      u64 pa;
      pa = lsu_tb_tlb::pa_of(o.va) & ~u64'(7);
      if (pa == EccWord0 || pa == EccWord1) begin
        cause = ExcHardwareError;
        return 1;
      end
      if ((pa & ~u64'(63)) == PoisonLine) begin
        cause = ExcLoadAccessFault;
        return 1;
      end
    end
    if (misaligned(o) && (dev0 || (crosses(o) && dev1))) begin
      cause = st ? ExcStoreMisaligned : ExcLoadMisaligned;
      return 1;
    end
    if (crosses(o) && f1) begin
      cause = st ? ExcStorePageFault : ExcLoadPageFault;
      if ((last >> 12) != (o.va >> 12)) tval = last & ~(PageBytes - 1);
      return 1;
    end
    if (dev0 && ((u64'(lsu_tb_tlb::pa_of(o.va)) & ~(PageBytes - 1)) == DevErrBase)) begin
      cause = st ? ExcStoreAccessFault : ExcLoadAccessFault;
      return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queue occupancy
  // ---------------------------------------------------------------------------------------------
  function int lq_count();
    return int'(pos_count(lq_head, lq_tail, (QIdxWidth + 1)'(c.lq_entries)));
  endfunction

  function int sq_count();
    return int'(pos_count(sq_head, sq_tail, (QIdxWidth + 1)'(c.sq_entries)));
  endfunction

  function qpos_t lq_next(qpos_t p);
    return pos_add(p, (QIdxWidth + 1)'(1), (QIdxWidth + 1)'(c.lq_entries));
  endfunction

  function qpos_t sq_next(qpos_t p);
    return pos_add(p, (QIdxWidth + 1)'(1), (QIdxWidth + 1)'(c.sq_entries));
  endfunction

  // Start of a cycle: SQ entries of drained stores freed at the last edge; the LSU's registered
  // outputs of this cycle must show this state.
  function void begin_cycle();
    foreach (tag_free[i]) tag_busy[tag_free[i]] = 0;
    tag_free.delete();
    while (sq_free_at.size() != 0 && sq_free_at[0] <= cycle) begin
      void'(sq_free_at.pop_front());
      sq_head = sq_next(sq_head);
    end
    exp_lq_free = c.lq_entries - lq_count();
    exp_sq_free = c.sq_entries - sq_count();
    exp_lq_tail = int'(lq_tail[QIdxWidth-1:0]);
    exp_sq_tail = int'(sq_tail[QIdxWidth-1:0]);
    cst_at_start = cst.size();
    head_valid = head_valid_next;
    head_idx = head_idx_next;
    clean_req = clean_req_next;
    foreach (rob[i])
    if (rob[i].kind_is(KAlu) && !rob[i].done && cycle >= rob[i].resolve_cycle) rob[i].done = 1;
    if (head_valid && rob.size() != 0 && rob[0].rob == head_idx) rob[0].granted = 1;
  endfunction

  function void free_sq_at(int when);
    int i;
    i = sq_free_at.size();
    while (i > 0 && sq_free_at[i-1] > when) i--;
    sq_free_at.insert(i, when);
  endfunction

  function void check_outputs(int lq_free, int sq_free, int lq_tail_o, int sq_tail_o);
    if (trace)
      $display(
          "%0d: lq_free %0d/%0d sq_free %0d/%0d lq_tail %0d/%0d sq_tail %0d/%0d",
          cycle,
          lq_free,
          exp_lq_free,
          sq_free,
          exp_sq_free,
          lq_tail_o,
          exp_lq_tail,
          sq_tail_o,
          exp_sq_tail
      );
    if (lq_free != exp_lq_free)
      fail($sformatf("lq_free_o %0d, expected %0d (LQ occupancy)", lq_free, exp_lq_free));
    if (sq_free != exp_sq_free) begin
      string d;
      d = "";
      foreach (rob[i]) if (rob[i].uses_sq()) d = {d, "\n  ", rob[i].describe()};
      foreach (cst[i]) d = {d, $sformatf("\n  committed pa %h", cst[i].pa)};
      foreach (sq_free_at[i]) d = {d, $sformatf("\n  free at %0d", sq_free_at[i])};
      fail($sformatf(
           "sq_free_o %0d, expected %0d (SQ occupancy; head %0h commit %0h tail %0h)%s",
           sq_free,
           exp_sq_free,
           sq_head,
           sq_cmt,
           sq_tail,
           d
           ));
    end
    if (lq_tail_o != exp_lq_tail)
      fail($sformatf("lq_tail_o %0d, expected %0d", lq_tail_o, exp_lq_tail));
    if (sq_tail_o != exp_sq_tail)
      fail($sformatf("sq_tail_o %0d, expected %0d", sq_tail_o, exp_sq_tail));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Kills
  // ---------------------------------------------------------------------------------------------
  function void kill(lsu_tb_rec r);
    r.killed = 1;
    r.kill_cycle = cycle;
    kill_at[r.rob] = cycle;
    if (by_rob.exists(r.rob) && by_rob[r.rob] == r) by_rob.delete(r.rob);
    if (r.kind_is(KBranch)) tag_free.push_back(r.br_tag);
    if (r.pcidx < 0) n_wrong++;
  endfunction

  function void do_flush(int restart_pc);
    if (trace) $display("%0d: flush, restart at %0d", cycle, restart_pc);
    foreach (rob[i]) kill(rob[i]);
    rob.delete();
    lq_tail = lq_head;
    sq_tail = sq_cmt;
    next_pc = restart_pc;
    wrong_path = 0;
    restart_cycle = cycle + int'(rng.range(1, 4));
    n_flush++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------------------------
  function bit interruptible(lsu_tb_rec h);
    if (!h.granted) return 1;
    if (h.at_head()) return 0;
    if (h.uses_sq() && !h.done) return 0;
    if (h.uses_lq() && h.dev_acc != 0) return 0;
    return 1;
  endfunction

  function void check_load(lsu_tb_rec r);
    u64 exp;
    lsu_tb_op o;
    o = r.op;
    if (lsu_tb_tlb::is_dev(o.va)) begin
      if (r.dev_acc != 1 || !r.dev_rsp) begin
        fail($sformatf(
             "device load retires with %0d accesses, response %0d: %s",
             r.dev_acc,
             r.dev_rsp,
             r.describe()
             ));
        return;
      end
      exp = extend(r.dev_rdata >> (8 * o.va[2:0]), o.size, o.sgn, o.fp);
      n_dev_ld++;
    end else if ((lsu_tb_tlb::pa_of(
            o.va
        ) & ~u64'(63)) == SnpLine && ext_hist.exists(
            int'(o.va[5:3])
        )) begin
      // Written by another agent: any value it wrote, and never one older than the value an
      // older load of the doubleword returned (load-load order of one location).
      int d, idx;
      d   = int'(o.va[5:3]);
      idx = -1;
      foreach (ext_hist[d][i]) if (ext_hist[d][i] == r.value) idx = i;
      if (!r.got_value) fail($sformatf("load retires without a result: %s", r.describe()));
      else if (idx < 0)
        fail($sformatf("load value %h was never in the doubleword: %s", r.value, r.describe()));
      else if (ext_last.exists(d) && idx < ext_last[d])
        fail($sformatf(
             "load value %h (write %0d) is older than write %0d an older load returned: %s",
             r.value,
             idx,
             ext_last[d],
             r.describe()
             ));
      else ext_last[d] = idx;
      n_snp_checked++;
      return;
    end else begin
      exp = extend(ref_raw(o), o.size, o.sgn, o.fp);
      if (crosses(o)) n_cross++;
    end
    if (!o.has_rd) return;
    if (!r.got_value) fail($sformatf("load retires without a result: %s", r.describe()));
    else if (r.value != exp)
      fail($sformatf("load value %h, expected %h (reference memory): %s", r.value, exp, r.describe()
           ));
    else if (r.cpl_has_wdata && r.cpl_wdata != exp)
      fail($sformatf("load completion wdata %h, expected %h: %s", r.cpl_wdata, exp, r.describe()));
    n_fwd_checked++;
  endfunction

  function void retire_one(lsu_tb_rec r, ref int n_ld, ref bit st);
    lsu_tb_op o;
    o = r.op;
    if (trace) $display("%0d: retire %s", cycle, r.describe());
    if (r.uses_lq()) begin
      n_ld++;
      lq_head = lq_next(lq_head);
    end
    if (r.uses_sq()) begin
      st = 1;
      sq_cmt = sq_next(sq_cmt);
    end
    case (o.kind)
      KLoad: begin
        check_load(r);
        n_loads++;
      end
      KStore: begin
        n_stores++;
        if (lsu_tb_tlb::is_dev(o.va)) begin
          if (r.dev_acc != 1 || !r.dev_rsp)
            fail($sformatf("device store retires with %0d accesses: %s", r.dev_acc, r.describe()));
          free_sq_at(cycle + 2);  // leaves in the cycle after it retires
          n_dev_st++;
        end else if (crosses(o)) begin
          if (r.hd_bytes_written != size_bytes(o.size))
            fail($sformatf(
                 "crossing store retires with %0d of %0d bytes written: %s",
                 r.hd_bytes_written,
                 size_bytes(
                     o.size
                 ),
                 r.describe()
                 ));
          for (int b = 0; b < size_bytes(o.size); b++)
          refm.wr(lsu_tb_tlb::pa_of(o.va + u64'(b)), o.data[8*b+:8]);
          free_sq_at(cycle + 2);  // leaves in the cycle after it retires
          n_cross++;
        end else begin
          cst_t s;
          u64   pa;
          pa = lsu_tb_tlb::pa_of(o.va);
          s.pa = pa & ~u64'(7);
          s.be = '0;
          s.data = 0;
          for (int b = 0; b < size_bytes(o.size); b++) begin
            s.be[int'(pa[2:0])+b] = 1'b1;
            s.data[8*(int'(pa[2:0])+b)+:8] = o.data[8*b+:8];
            refm.wr(pa + u64'(b), o.data[8*b+:8]);
          end
          s.seq = r.seq;
          cst.push_back(s);
        end
      end
      KAmo: begin
        u64 old, nv;
        old = ref_raw(o);
        if (!r.amo_written) fail($sformatf("AMO retires without its write: %s", r.describe()));
        if (!r.got_value || r.value != extend(old, o.size, 1, 0))
          fail($sformatf(
               "AMO result %h, expected %h: %s", r.value, extend(old, o.size, 1, 0), r.describe()));
        nv = amo_result(o.amo, old, o.data, o.size);
        for (int b = 0; b < size_bytes(o.size); b++)
        refm.wr(lsu_tb_tlb::pa_of(o.va + u64'(b)), nv[8*b+:8]);
        free_sq_at(cycle + 2);  // leaves in the cycle after it retires
        n_amo++;
      end
      KLr: begin
        u64 exp;
        exp = extend(ref_raw(o), o.size, 1, 0);
        if (!r.got_value || r.value != exp)
          fail($sformatf("LR result %h, expected %h: %s", r.value, exp, r.describe()));
        n_lr++;
      end
      KSc: begin
        if (!r.sc_answered) fail($sformatf("SC retires unanswered: %s", r.describe()));
        else if (!r.got_value || r.value != (r.sc_written ? 0 : 1))
          fail($sformatf(
               "SC result %h, the D-cache %0s: %s",
               r.value,
               r.sc_written ? "wrote it" : "failed it",
               r.describe()
               ));
        if (r.sc_written) begin
          for (int b = 0; b < size_bytes(o.size); b++)
          refm.wr(lsu_tb_tlb::pa_of(o.va + u64'(b)), o.data[8*b+:8]);
          n_sc_ok++;
        end else n_sc_fail++;
        free_sq_at(cycle + 2);  // leaves in the cycle after it retires
      end
      KFence:  n_fence++;
      default: ;
    endcase
    if (r.refetch) fail($sformatf("an instance marked for refetch retires: %s", r.describe()));
    if (by_rob.exists(r.rob) && by_rob[r.rob] == r) by_rob.delete(r.rob);
    n_retired++;
  endfunction

  // Commit of this cycle: interrupt, exception or refetch flush, FENCE.I, or retirement.
  function void commit(output commit_lsu_t cm, output bit flush);
    int n_ld;
    bit st;
    cm = '0;
    flush = 0;
    n_ld = 0;
    st = 0;
    if (irq_pm > 0 && !irq_pending && rng.range(0, 999) < irq_pm) irq_pending = 1;
    clean_req_next = 0;
    if (rob.size() == 0) begin
      if (irq_pending) irq_pending = 0;  // taken before the next instruction
      return;
    end
    if (irq_pending && interruptible(rob[0])) begin
      irq_pending = 0;
      n_irq++;
      flush = 1;
      do_flush(rob[0].pcidx);
      return;
    end
    if (!rob[0].done) return;
    if (rob[0].exc) begin
      exc_cause_e cause;
      u64 tval;
      if (!expected_exc(rob[0], cause, tval))
        fail($sformatf(
             "unexpected exception %s tval %h: %s",
             rob[0].cause.name(),
             rob[0].tval,
             rob[0].describe()
             ));
      else if (cause != rob[0].cause || tval != rob[0].tval)
        fail($sformatf(
             "exception %s tval %h, expected %s tval %h: %s",
             rob[0].cause.name(),
             rob[0].tval,
             cause.name(),
             tval,
             rob[0].describe()
             ));
      if (rob[0].cause == ExcHardwareError && rob[0].got_value)
        fail($sformatf("load with an uncorrectable error returned data: %s", rob[0].describe()));
      n_exc++;
      if (rob[0].cause == ExcHardwareError) n_hwerr++;
      if (rob[0].cause == ExcLoadAccessFault && !lsu_tb_tlb::is_dev(rob[0].op.va)) n_poison++;
      flush = 1;
      do_flush(rob[0].pcidx + 1);
      return;
    end
    if (rob[0].refetch) begin
      n_refetch++;
      flush = 1;
      do_flush(rob[0].pcidx);
      return;
    end
    if (rob[0].kind_is(KFenceI)) begin
      clean_req_next = 1;
      if (clean_req && sq_drained_seen) begin
        int nxt;
        nxt = rob[0].pcidx + 1;
        n_fencei++;
        n_retired++;
        clean_req_next = 0;
        flush = 1;
        do_flush(nxt);
      end
      return;
    end
    for (int k = 0; k < c.retire_width && rob.size() != 0; k++) begin
      lsu_tb_rec r;
      exc_cause_e cause;
      u64 tval;
      r = rob[0];
      if (!r.done || r.exc || r.refetch || r.kind_is(KFenceI)) break;
      if (r.uses_sq() && st) break;
      if (expected_exc(r, cause, tval)) begin
        fail($sformatf("completes without the exception %s: %s", cause.name(), r.describe()));
        break;
      end
      retire_one(r, n_ld, st);
      void'(rob.pop_front());
    end
    cm.ld_count = 3'(n_ld);
    cm.st_valid = st;
  endfunction

  // Head permission of the next cycle (after this cycle's retirement, kills and dispatch).
  function void end_commit();
    lsu_tb_rec h;
    if (rob.size() == 0) begin
      head_valid_next = 0;
      head_idx_next   = next_rob;
      return;
    end
    h = rob[0];
    hold_next = irq_pending && !(h.granted && (h.at_head() || (h.uses_sq() && !h.done) ||
                                                (h.uses_lq() && h.dev_acc != 0)));
    head_valid_next = !hold_next;
    head_idx_next = h.rob;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Branch resolution
  // ---------------------------------------------------------------------------------------------
  function br_update_t resolve();
    br_update_t bu;
    lsu_tb_rec  b;
    bu = '0;
    b  = null;
    foreach (rob[i]) begin
      if (rob[i].kind_is(KBranch) && !rob[i].done && rob[i].resolve_cycle <= cycle) begin
        b = rob[i];
        break;
      end
    end
    if (b == null) return bu;
    bu.valid = 1'b1;
    bu.mispredict = b.op.mispredict;
    bu.br_tag = br_tag_t'(b.br_tag);
    bu.rob_idx = rob_idx_t'(b.rob);
    bu.lq_idx = lq_idx_t'(b.lq_pos[QIdxWidth-1:0]);
    bu.sq_idx = sq_idx_t'(b.sq_pos[QIdxWidth-1:0]);
    b.done = 1;
    tag_free.push_back(b.br_tag);
    if (trace) $display("%0d: resolve %s", cycle, b.describe());
    if (b.op.mispredict) begin
      while (rob.size() != 0 && rob[rob.size()-1].seq > b.seq) begin
        kill(rob[rob.size()-1]);
        void'(rob.pop_back());
      end
      lq_tail = b.lq_pos;
      sq_tail = b.sq_pos;
      next_rob = (b.rob + 1) % c.rob_entries;
      next_pc = b.pcidx + 1;
      wrong_path = 0;
      restart_cycle = cycle + int'(rng.range(1, 3));
      n_mispredict++;
    end
    foreach (rob[i]) rob[i].mask = br_mask_update(rob[i].mask, bu);
    return bu;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------------------------
  function lsu_tb_rec new_rec(lsu_tb_op o, int pcidx, br_mask_t mask);
    lsu_tb_rec r;
    r = new();
    r.op = o;
    r.pcidx = pcidx;
    r.seq = next_seq++;
    r.rob = next_rob;
    r.mask = mask;
    r.disp_cycle = cycle;
    r.ready_cycle = cycle + 1 + o.delay;
    r.resolve_cycle = cycle + 1 + o.br_delay;
    r.tval = 0;
    return r;
  endfunction

  function uop_t make_uop(lsu_tb_rec r);
    uop_t u;
    lsu_tb_op o;
    o = r.op;
    u = '0;
    u.pc = o.pc;
    u.rob_idx = rob_idx_t'(r.rob);
    u.lq_idx = lq_idx_t'(r.lq_pos[QIdxWidth-1:0]);
    u.sq_idx = sq_idx_t'(r.sq_pos[QIdxWidth-1:0]);
    u.br_mask = r.mask;
    u.imm = 32'(o.imm);
    u.mem_size = o.size;
    u.mem_signed = o.sgn;
    u.amo_op = o.amo;
    u.pdst = preg_t'(r.rob);
    u.rd_type = o.has_rd ? (o.fp ? RegFp : RegInt) : RegNone;
    u.rs1_type = RegInt;
    u.rs2_type = (o.kind == KStore && o.fp) ? RegFp : RegInt;
    case (o.kind)
      KLoad: begin
        u.iq = IqMem;
        u.fu = FuLoad;
      end
      KStore: begin
        u.iq = IqMem;
        u.fu = FuStore;
      end
      KAmo, KLr, KSc: begin
        u.iq = IqMem;
        u.fu = FuAmo;
        u.at_head = 1'b1;
        u.aq = 1'b1;
        u.rl = 1'b1;
      end
      KFence: begin
        u.iq = IqMem;
        u.fu = FuFence;
        u.is_fence = 1'b1;
      end
      KBranch: begin
        u.iq = IqInt;
        u.fu = FuBranch;
        u.br_tag = br_tag_t'(r.br_tag);
      end
      KFenceI: begin
        u.iq = IqNone;
        u.fu = FuNone;
        u.sys_op = SysFenceI;
      end
      default: begin
        u.iq = IqInt;
        u.fu = FuAlu;
        u.rd_type = RegInt;
      end
    endcase
    return u;
  endfunction

  // One dispatch group; mem_room is the memory issue queue's room, lq_free/sq_free the counts
  // as of the last edge. New memory instances are returned for the issue model.
  function void dispatch(int mem_room, br_update_t bu, output logic [MaxWidthTb-1:0] valid,
                         output uop_t uops[MaxWidthTb], ref lsu_tb_rec mem_new[$]);
    int nlq, nsq, n;
    br_mask_t cur;
    valid = '0;
    for (int s = 0; s < MaxWidthTb; s++) uops[s] = '0;
    if (cycle < restart_cycle || !rng.chance(dispatch_pct)) return;
    nlq = exp_lq_free;
    nsq = exp_sq_free;
    cur = '0;
    foreach (rob[i]) if (rob[i].kind_is(KBranch) && !rob[i].done) cur[rob[i].br_tag] = 1'b1;
    n = int'(rng.range(1, c.decode_width));
    for (int s = 0; s < n; s++) begin
      lsu_tb_op  o;
      lsu_tb_rec r;
      bit lq, sq;
      if (rob.size() >= c.rob_entries) break;
      o  = wrong_path ? prog.wrong_op() : prog.get(next_pc);
      lq = (o.kind == KLoad || o.kind == KLr);
      sq = (o.kind == KStore || o.kind == KSc || o.kind == KAmo);
      if (lq && nlq == 0) break;
      if (sq && nsq == 0) break;
      if ((lq || sq || o.kind == KFence) && mem_room == 0) break;
      if (o.kind == KBranch) begin
        int t;
        t = -1;
        for (int i = 0; i < c.checkpoints; i++) if (!tag_busy[i] && t < 0) t = i;
        if (t < 0) break;
        r = new_rec(o, next_pc, cur);
        r.br_tag = t;
        tag_busy[t] = 1;
      end else begin
        r = new_rec(o, wrong_path ? -1 : next_pc, cur);
      end
      r.lq_pos = lq_tail;
      r.sq_pos = sq_tail;
      if (lq) begin
        lq_tail = lq_next(lq_tail);
        nlq--;
      end
      if (sq) begin
        sq_tail = sq_next(sq_tail);
        nsq--;
      end
      if (lq || sq || o.kind == KFence) begin
        mem_room--;
        mem_new.push_back(r);
      end
      if (o.kind == KFenceI) r.done = 1;
      rob.push_back(r);
      by_rob[r.rob] = r;
      next_rob = (next_rob + 1) % c.rob_entries;
      valid[s] = 1'b1;
      uops[s] = make_uop(r);
      if (trace) $display("%0d: dispatch slot %0d %s mask %b", cycle, s, r.describe(), r.mask);
      if (o.kind == KBranch) begin
        cur[r.br_tag] = 1'b1;
        if (o.mispredict) wrong_path = 1;
      end
      if (!wrong_path || o.kind == KBranch) next_pc++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // LSU outputs of this cycle
  // ---------------------------------------------------------------------------------------------
  function lsu_tb_rec live(int rob_idx, string what);
    if (by_rob.exists(rob_idx)) return by_rob[rob_idx];
    if (kill_at.exists(rob_idx) && kill_at[rob_idx] == cycle) return null;
    fail($sformatf("%s for ROB entry %0d, which holds no live instance", what, rob_idx));
    return null;
  endfunction

  function void completion(complete_t cp, int pipe);
    lsu_tb_rec r;
    if (trace)
      $display(
          "%0d: completion pipe %0d rob %0d refetch %0d exc %0d",
          cycle,
          pipe,
          cp.rob_idx,
          cp.refetch,
          cp.exc_valid
      );
    r = live(int'(cp.rob_idx), $sformatf("completion on pipe %0d", pipe));
    if (r == null) return;
    if (!r.is_mem() && !r.at_head()) begin
      fail($sformatf("completion of a micro-op that is not the LSU's: %s", r.describe()));
      return;
    end
    if (cp.refetch) begin
      if (!r.refetch) n_marks++;
      r.refetch = 1;
    end else begin
      r.n_plain_cpl++;
      if (r.n_plain_cpl > 1) fail($sformatf("completed twice: %s", r.describe()));
    end
    if (cp.exc_valid && !r.exc) begin
      r.exc   = 1;
      r.cause = cp.exc_cause;
      r.tval  = cp.tval;
    end
    if (cp.dev_ld) r.dev_ld = 1;
    if (!cp.refetch && !cp.exc_valid && r.op.has_rd && r.uses_lq()) begin
      r.cpl_wdata = cp.wdata;
      r.cpl_has_wdata = 1;
    end
    if (r.kind_is(KFence) && !cp.refetch) check_fence_done(r);
    r.done = 1;
    r.done_cycle = cycle;
  endfunction

  function void check_fence_done(lsu_tb_rec f);
    if (cst.size() != 0)
      fail($sformatf(
           "FENCE completes with %0d committed stores not written: %s", cst.size(), f.describe()));
    foreach (rob[i]) begin
      if (rob[i].seq >= f.seq) break;
      if (rob[i].uses_sq())
        fail($sformatf("FENCE completes before the older store %s", rob[i].describe()));
      if (rob[i].uses_lq() && !rob[i].done)
        fail($sformatf("FENCE completes before the older load %s", rob[i].describe()));
    end
  endfunction

  function void load_result(load_result_t lr, int pipe);
    lsu_tb_rec r;
    r = live(int'(lr.pdst), $sformatf("load result on pipe %0d", pipe));
    if (r == null) return;
    if (!(r.uses_lq() || r.kind_is(KAmo) || r.kind_is(KSc)) || !r.op.has_rd) begin
      fail($sformatf("load result for an instance without a load destination: %s", r.describe()));
      return;
    end
    if (lr.fp != r.op.fp) fail($sformatf("load result with fp %0d: %s", lr.fp, r.describe()));
    // FENCE: no younger load gets data before an older FENCE has completed.
    foreach (rob[i]) begin
      if (rob[i].seq >= r.seq) break;
      if (rob[i].kind_is(KFence) && !rob[i].done)
        fail($sformatf("load returns data before the older FENCE completed: %s", r.describe()));
      // Acquire: nothing younger is performed before an LR, SC or AMO (doc/units/lsu.rst,
      // "Acquire and release").
      if (rob[i].at_head() && !rob[i].done)
        fail($sformatf(
             "load returns data before the older %s completed: %s",
             rob[i].op.describe(),
             r.describe()
             ));
    end
    if (r.kind_is(KLoad) && !lsu_tb_tlb::is_dev(r.op.va) && older_store_pending(r)) n_fwd++;
    if (trace) $display("%0d: result pipe %0d %h %s", cycle, pipe, lr.data, r.describe());
    r.got_value = 1;
    r.value = lr.data;
    r.value_cycle = cycle;
  endfunction

  // An older store that overlaps the load and is not yet written (its bytes come from the SQ).
  function bit older_store_pending(lsu_tb_rec l);
    for (int i = 0; i < size_bytes(l.op.size); i++) begin
      u64 pa;
      pa = lsu_tb_tlb::pa_of(l.op.va + u64'(i));
      foreach (cst[k]) if ((cst[k].pa >> 3) == (pa >> 3) && cst[k].be[pa[2:0]]) return 1;
      foreach (rob[k]) begin
        if (rob[k].seq >= l.seq) break;
        if (rob[k].kind_is(KStore) && rob[k].issued) begin
          for (int j = 0; j < size_bytes(rob[k].op.size); j++)
          if (lsu_tb_tlb::pa_of(rob[k].op.va + u64'(j)) == pa) return 1;
        end
      end
    end
    return 0;
  endfunction

  // A write of another agent to doubleword d of the snoop line: old is its value before.
  function void ext_record(int d, u64 old, u64 v);
    u64 q[$];
    if (ext_hist.exists(d)) q = ext_hist[d];
    else q.push_back(old);
    q.push_back(v);
    ext_hist[d] = q;
  endfunction

  // A D-cache write performed (DcHit, not killed): the oldest committed store not yet written,
  // or a write of the head's AMO, SC or crossing store.
  function void cache_write(u64 pa, be_t be, u64 data, dc_op_e op);
    lsu_tb_rec h;
    if (cst.size() != 0) begin
      cst_t s;
      s = cst[0];
      if (op != DcOpStore) fail($sformatf("%s write while committed stores wait", op.name()));
      if ((pa >> 3) != (s.pa >> 3) || be != s.be) begin
        fail($sformatf(
             "store drain pa %h be %b, expected the oldest committed store pa %h be %b",
             pa,
             be,
             s.pa,
             s.be
             ));
        return;
      end
      for (int b = 0; b < 8; b++)
      if (be[b] && data[8*b+:8] != s.data[8*b+:8])
        fail($sformatf("store drain pa %h data %h, expected %h (be %b)", pa, data, s.data, be));
      void'(cst.pop_front());
      if (trace) $display("%0d: drain pa %h be %b", cycle, pa, be);
      free_sq_at(cycle + 2);
      n_drains++;
      return;
    end
    if (rob.size() == 0) begin
      fail($sformatf("D-cache write pa %h with no committed store and an empty ROB", pa));
      return;
    end
    h = rob[0];
    n_hd_writes++;
    if (h.kind_is(KAmo) && op == DcOpStore) begin
      u64 nv;
      nv = amo_result(h.op.amo, ref_raw(h.op), h.op.data, h.op.size);
      if (h.amo_written) fail($sformatf("AMO written twice: %s", h.describe()));
      check_bytes(h, pa, be, data, nv, "AMO write");
      h.amo_written = 1;
    end else if (h.kind_is(KSc) && op == DcOpSc) begin
      if (h.sc_written) fail($sformatf("SC written twice: %s", h.describe()));
      check_bytes(h, pa, be, data, h.op.data, "SC write");
      h.sc_written = 1;
    end else if (h.kind_is(KStore) && op == DcOpStore && crosses(h.op)) begin
      check_bytes(h, pa, be, data, h.op.data, "crossing store write");
    end else begin
      fail($sformatf(
           "D-cache %s write pa %h be %b with no committed store; head %s",
           op.name(),
           pa,
           be,
           h.describe()
           ));
    end
  endfunction

  // Every written byte is one of the access's bytes with its value.
  function void check_bytes(lsu_tb_rec h, u64 pa, be_t be, u64 data, u64 value, string what);
    for (int b = 0; b < 8; b++) begin
      bit found;
      if (!be[b]) continue;
      found = 0;
      for (int i = 0; i < size_bytes(h.op.size); i++) begin
        if (lsu_tb_tlb::pa_of(h.op.va + u64'(i)) == ((pa & ~u64'(7)) + u64'(b))) begin
          found = 1;
          if (data[8*b+:8] != value[8*i+:8])
            fail($sformatf(
                 "%s byte %h = %h, expected %h: %s",
                 what,
                 (pa & ~u64'(7)) + u64'(b),
                 data[8*b+:8],
                 value[8*i+:8],
                 h.describe()
                 ));
        end
      end
      if (!found)
        fail($sformatf(
             "%s writes byte %h outside the access: %s",
             what,
             (pa & ~u64'(7)) + u64'(b),
             h.describe()
             ));
      h.hd_bytes_written++;
    end
  endfunction

  // An SC answered DcHit (written or failed).
  function void sc_answer(bit written);
    if (rob.size() == 0 || !rob[0].kind_is(KSc)) begin
      fail("SC answered with no SC at the ROB head");
      return;
    end
    if (rob[0].sc_answered) fail($sformatf("SC answered twice: %s", rob[0].describe()));
    rob[0].sc_answered = 1;
  endfunction

  // Device access (handshake this cycle): only for the ROB head with the permission, once.
  function void dev_access(dc_dev_req_t q);
    lsu_tb_rec h;
    lsu_tb_op  o;
    if (rob.size() == 0 || !head_valid || rob[0].rob != head_idx) begin
      fail($sformatf(
           "device access addr %h we %0d without a ROB head with permission", u64'(q.addr), q.we));
      return;
    end
    h = rob[0];
    o = h.op;
    if (!(h.kind_is(KLoad) || h.kind_is(KStore)) || !lsu_tb_tlb::is_dev(o.va)) begin
      fail($sformatf(
           "device access addr %h for a head that is no device access: %s",
           u64'(q.addr),
           h.describe()
           ));
      return;
    end
    if (cst.size() != 0)
      fail($sformatf("device access with %0d committed stores not written", cst.size()));
    h.dev_acc++;
    if (h.dev_acc > 1) fail($sformatf("second device access for %s", h.describe()));
    if (u64'(q.addr) != lsu_tb_tlb::pa_of(o.va) || q.we != h.kind_is(KStore) || q.size != o.size)
      fail($sformatf(
           "device access addr %h we %0d size %0d for %s", u64'(q.addr), q.we, q.size, h.describe()
           ));
    if (q.we) begin
      for (int b = 0; b < size_bytes(o.size); b++) begin
        if (!q.be[int'(o.va[2:0])+b] || q.wdata[8*(int'(o.va[2:0])+b)+:8] != o.data[8*b+:8])
          fail($sformatf("device store be %b data %h for %s", q.be, q.wdata, h.describe()));
      end
      if ($countones(q.be) != size_bytes(o.size))
        fail($sformatf("device store be %b for %s", q.be, h.describe()));
    end
    dev_rec = h;
  endfunction

  function void dev_response(dc_dev_rsp_t r);
    if (dev_rec == null) return;
    if (!dev_rec.killed) begin
      dev_rec.dev_rsp   = 1;
      dev_rec.dev_rdata = r.rdata;
      dev_rec.dev_err   = r.err;
    end
    dev_rec = null;
  endfunction
endclass
