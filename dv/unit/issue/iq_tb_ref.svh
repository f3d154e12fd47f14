// iq_tb_ref: reference model of readiness and dataflow of the issue unit.
//
// Holds every dispatched micro-op (iq_tb_rec), the version of each physical register (which
// micro-op produced the value a new reader gets), the set of registers the generator may read,
// the reorder buffer (for the ROB head of at_head micro-ops), the open checkpoints and a per-cycle
// history of the inputs the select rules depend on. A value is available to a consumer selected
// in cycle s when its producer's final wakeup came in a cycle before s (doc/units/issue.rst:
// "a broadcast in cycle c makes the dependent selectable in c + 1"); the final wakeup of an ALU
// micro-op is its select cycle, of a load the AG cycle of the attempt that was not cancelled,
// of the multiplier its M1 cycle, of the divider and the FPU the cycle they broadcast.
class iq_tb_ref;

  tb_cfg_t cfg;
  int cycle;
  iq_tb_rec recs[int];
  int next_id;
  int pending[3][$];  // per queue: dispatched, neither issued nor killed, oldest first
  // Register versions: file 0 integer, 1 FP
  int cur_prod[2][128];  // producer of the current value (-1: initial value)
  bit [63:0] cur_init[2][128];  // initial value (producer -1)
  bit live[2][128];  // the generator may read the register
  int readers[2][128];  // dispatched readers of the current value not yet issued
  bit allocated[2][128];  // holds a value (live or draining); otherwise free
  int drop_cyc[2][128];  // cycle the register stopped being live
  int recent[2][$];  // recently written registers, newest last (dependency bias)
  // Reorder buffer
  int rob[$];  // ids, oldest first
  int rob_next;
  // Checkpoints
  br_mask_t tags_used;
  // History of the select inputs, by cycle
  bit h_head_valid[int];
  rob_idx_t h_head_idx[int];
  bit h_div_busy[int];
  bit h_div_wb_req[int];
  bit h_muldiv_stall[int];
  bit h_cancel[int];  // an ld_cancel_i in the cycle
  bit h_squash[int];  // a mispredict, a flush or a reset in the cycle
  int h_sel_int[int];  // key cycle * 4 + port: id selected (issue cycle - 2)
  int h_sel_mem[int];  // key cycle * 2 + pipe: id selected (issue cycle - 2)
  int mem_order[$];  // memory micro-ops in program order, from the oldest that may be present
  int h_sel_fp[int];
  int fp_issue_id[2];  // FP micro-op on each FP issue port this cycle (-1: none)

  function new(tb_cfg_t c);
    cfg = c;
    next_id = 0;
    cycle = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Values and readiness
  // ---------------------------------------------------------------------------------------------
  function int src_ready(iq_tb_rec r, int k);
    int p = r.src_prod[k];
    if (!r.src_used[k] || p < 0) return 0;
    // An FP-queue entry present at the early FMA wakeup hears it (the busy tables do not).
    if (r.q == QFp && recs[p].early_wake >= 0 && r.disp_cyc < recs[p].early_wake)
      return recs[p].early_wake + 1;
    if (recs[p].final_wake < 0) return Never;
    return recs[p].final_wake + 1;
  endfunction

  // First cycle the micro-op may be selected: the cycle after its dispatch and after the final
  // wakeup of every source.
  function int ready_time(iq_tb_rec r);
    int t = r.disp_cyc + 1;
    for (int k = 0; k < 3; k++) begin
      int s = src_ready(r, k);
      if (s > t) t = s;
    end
    return t;
  endfunction

  // FP issue carries no PC: the micro-op is the oldest waiting FP micro-op with the ROB index and
  // destination of the issued one (-1: none). ROB indices alone may repeat here, since the
  // reference does not move its ROB tail back on a mispredict.
  function int id_of_fp(rob_idx_t idx, preg_t pdst);
    foreach (pending[QFp][i]) begin
      iq_tb_rec r = recs[pending[QFp][i]];
      if (!r.issued && r.uop.rob_idx == idx && r.uop.pdst == pdst) return r.id;
    end
    return -1;
  endfunction

  function int file_of(bit fp);
    return fp ? 1 : 0;
  endfunction

  function int num_pregs(int f);
    return f == 0 ? cfg.int_pregs : cfg.fp_pregs;
  endfunction

  // Value a new reader of register p gets.
  function bit [63:0] cur_value(int f, int p);
    if (f == 0 && p == 0) return '0;
    if (cur_prod[f][p] < 0) return cur_init[f][p];
    return recs[cur_prod[f][p]].value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset and initial state: every register holds a known value written before traffic.
  // ---------------------------------------------------------------------------------------------
  function void reset(elm_tb_rng rng, int live_int, int live_fp);
    foreach (recs[id]) begin
      if (!recs[id].killed && !(recs[id].issued && recs[id].completed)) begin
        recs[id].killed   = 1;
        recs[id].kill_cyc = cycle;
      end
    end
    for (int q = 0; q < 3; q++) pending[q].delete();
    rob.delete();
    rob_next  = 0;
    tags_used = '0;
    for (int f = 0; f < 2; f++) begin
      recent[f].delete();
      for (int p = 0; p < 128; p++) begin
        cur_prod[f][p] = -1;
        cur_init[f][p] = rng.next();
        live[f][p] = 0;
        readers[f][p] = 0;
        allocated[f][p] = 0;
      end
    end
    // Integer register 0 is the constant zero; the others of the initial set are live.
    live[0][0] = 1;
    allocated[0][0] = 1;
    for (int p = 1; p <= live_int; p++) begin
      live[0][p] = 1;
      allocated[0][p] = 1;
    end
    for (int p = 0; p < live_fp; p++) begin
      live[1][p] = 1;
      allocated[1][p] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Kills: a mispredict (br_update) or a flush in this cycle
  // ---------------------------------------------------------------------------------------------
  function void kill_rec(iq_tb_rec r);
    if (r.killed) return;
    r.killed   = 1;
    r.kill_cyc = cycle;
    if (!r.issued) begin
      for (int k = 0; k < 3; k++) begin
        if (r.src_used[k]) readers[file_of(r.src_fp[k])][src_preg(r, k)]--;
      end
    end
    if (r.has_dst) begin
      int f = file_of(r.dst_fp);
      int p = int'(r.uop.pdst);
      if (cur_prod[f][p] == r.id && live[f][p]) begin
        live[f][p] = 0;
        drop_cyc[f][p] = cycle;
      end
    end
    if (r.is_branch) tags_used[r.uop.br_tag] = 1'b0;
  endfunction

  function int src_preg(iq_tb_rec r, int k);
    preg_t p = (k == 0) ? r.uop.prs1 : ((k == 1) ? r.uop.prs2 : r.uop.prs3);
    return int'(p);
  endfunction

  // A correct resolution clears its bit (the mask before it is kept for the cycle).
  function void resolve_rec(iq_tb_rec r, br_update_t upd);
    br_mask_t m = br_mask_update(r.mask, upd);
    if (m == r.mask) return;
    r.mask_pre = r.mask;
    r.mask_clr_cyc = cycle;
    r.mask = m;
  endfunction

  function void apply_squash(br_update_t upd, bit flush);
    int ids[$];
    if (!(flush || (upd.valid && upd.mispredict))) begin
      if (upd.valid) begin
        tags_used[upd.br_tag] = 1'b0;
        foreach (rob[i]) resolve_rec(recs[rob[i]], upd);
        for (int q = 0; q < 3; q++) foreach (pending[q][i]) resolve_rec(recs[pending[q][i]], upd);
      end
      return;
    end
    // Every micro-op still in flight is in the ROB; the killed ones are the younger part.
    foreach (rob[i]) begin
      iq_tb_rec r = recs[rob[i]];
      if (flush || br_killed(r.mask, upd)) kill_rec(r);
    end
    for (int q = 0; q < 3; q++) begin
      int keep[$];
      foreach (pending[q][i]) if (!recs[pending[q][i]].killed) keep.push_back(pending[q][i]);
      pending[q] = keep;
    end
    foreach (rob[i]) if (!recs[rob[i]].killed) ids.push_back(rob[i]);
    rob = ids;
    if (upd.valid && !flush) tags_used[upd.br_tag] = 1'b0;
    if (flush) begin
      tags_used = '0;
      // After a flush only values already in the register file are live.
      for (int f = 0; f < 2; f++) begin
        for (int p = 0; p < num_pregs(f); p++) begin
          if (live[f][p] && cur_prod[f][p] >= 0 && !recs[cur_prod[f][p]].written) begin
            live[f][p] = 0;
            drop_cyc[f][p] = cycle;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register reuse: a register that is no longer live is free again once its value is final
  // (written or its producer killed) and every reader has read it, plus a margin of cycles.
  // ---------------------------------------------------------------------------------------------
  function bit can_free(int f, int p);
    int pr = cur_prod[f][p];
    if (!allocated[f][p] || live[f][p] || (f == 0 && p == 0)) return 0;
    if (readers[f][p] != 0 || cycle < drop_cyc[f][p] + 6) return 0;
    if (pr >= 0 && !recs[pr].written && !recs[pr].killed) return 0;
    return 1;
  endfunction

  function void update_free();
    for (int f = 0; f < 2; f++)
    for (int p = 0; p < num_pregs(f); p++) if (can_free(f, p)) allocated[f][p] = 0;
  endfunction

  function int count_live(int f);
    int n = 0;
    for (int p = 0; p < num_pregs(f); p++) n += live[f][p];
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------------------------
  function int rob_free();
    return cfg.rob_entries - rob.size();
  endfunction

  function commit_lsu_t head();
    commit_lsu_t c = '0;
    c.head_valid = rob.size() != 0;
    c.head_idx   = rob.size() != 0 ? recs[rob[0]].uop.rob_idx : rob_idx_t'(rob_next);
    return c;
  endfunction

  function void retire();
    for (int n = 0; n < cfg.retire_width && rob.size() != 0; n++) begin
      if (!recs[rob[0]].completed) break;
      void'(rob.pop_front());
    end
  endfunction

  // Occupancy of a queue as the registered free count must show it in this cycle: entries
  // written in earlier cycles, neither freed (left register read: on the issue output now or
  // before) nor squashed in earlier cycles.
  function int occupancy(q_e q);
    int n = 0;
    foreach (pending[q][i]) if (recs[pending[q][i]].disp_cyc < cycle) n++;
    return n;
  endfunction

endclass
