// lsu_tb_issue: model of the memory issue queue (doc/units/issue.rst, "Memory queue"): entries
// present from the cycle after dispatch; an entry is ready once its operands are (a random
// delay per instruction), an at_head micro-op only while the ROB head with the permission;
// nothing younger than an unissued FENCE or at_head micro-op is ready; a FENCE only as the
// oldest present entry (micro-ops in RF count), selected alone; nothing is selected while a
// FENCE or at_head micro-op is in RF. agu_ready of the select cycle decides the ports: port 0
// takes the oldest ready entry and port 1 the second, or port 1 the oldest when pipe 0 is not
// ready. A selected micro-op reaches AG two cycles later (RF, then mem_issue_i). Mispredicts
// and flushes kill entries in the queue, in select and in RF; a micro-op in AG is killed by
// the LSU. Resolved branch bits are cleared in every stage (the core model's masks).
class lsu_tb_issue;
  tb_cfg_t    c;
  elm_tb_rng  rng;
  lsu_tb_core core;
  lsu_tb_rec  q         [       $];
  lsu_tb_rec  sel       [MaxPipes];
  lsu_tb_rec  rf        [MaxPipes];
  lsu_tb_rec  ag        [MaxPipes];
  int         stall_pct;
  int         n_issued;

  function new(tb_cfg_t c, elm_tb_rng rng, lsu_tb_core core);
    this.c = c;
    this.rng = rng;
    this.core = core;
    stall_pct = 10;
    clear();
  endfunction

  function void clear();
    q.delete();
    for (int p = 0; p < MaxPipes; p++) begin
      sel[p] = null;
      rf[p]  = null;
      ag[p]  = null;
    end
  endfunction

  function void add(lsu_tb_rec r);
    q.push_back(r);
  endfunction

  function int room();
    int n;
    n = c.mem_iq_entries - q.size();
    for (int p = 0; p < MaxPipes; p++) if (rf[p] != null) n--;
    return n;
  endfunction

  // mem_issue_i of this cycle: the micro-ops selected two cycles ago (one killed in this cycle
  // still arrives; the LSU drops it).
  function void drive(output issue_t mi[MaxPipes]);
    for (int p = 0; p < MaxPipes; p++) begin
      mi[p] = '0;
      if (ag[p] == null) continue;
      if (ag[p].killed && ag[p].kill_cycle < core.cycle) continue;
      mi[p].valid = 1'b1;
      mi[p].uop = core.make_uop(ag[p]);
      mi[p].rs1_data = ag[p].op.base;
      mi[p].rs2_data = ag[p].op.data;
      n_issued++;
    end
  endfunction

  function bit barrier(lsu_tb_rec r);
    return r.kind_is(KFence) || r.at_head();
  endfunction

  // Select of this cycle with agu_ready of this cycle.
  function void select(logic [MaxPipes-1:0] agu_ready);
    lsu_tb_rec ready[$];
    bit rf_busy, rf_barrier;
    int sel_idx[$];
    int older;
    for (int p = 0; p < MaxPipes; p++) sel[p] = null;
    rf_busy = 0;
    rf_barrier = 0;
    for (int p = 0; p < MaxPipes; p++) begin
      if (rf[p] != null && !rf[p].killed) begin
        rf_busy = 1;
        if (barrier(rf[p])) rf_barrier = 1;
      end
    end
    if (rf_barrier || rng.chance(stall_pct)) return;
    older = 0;
    foreach (q[i]) begin
      lsu_tb_rec r;
      r = q[i];
      if (r.killed) continue;
      if (r.disp_cycle < core.cycle && r.ready_cycle <= core.cycle) begin
        bit ok;
        ok = 1;
        if (r.at_head() && !(core.head_valid && core.head_idx == r.rob)) ok = 0;
        if (r.kind_is(KFence) && (older != 0 || rf_busy)) ok = 0;
        if (ok) begin
          ready.push_back(r);
          sel_idx.push_back(i);
        end
      end
      if (barrier(r)) break;  // nothing younger is ready
      older++;
    end
    if (ready.size() == 0) return;
    if (agu_ready[0]) begin
      sel[0] = ready[0];
      if (c.num_agus > 1 && agu_ready[1] && ready.size() > 1 && !ready[0].kind_is(KFence))
        sel[1] = ready[1];
    end else if (c.num_agus > 1 && agu_ready[1]) begin
      sel[1] = ready[0];
    end
    for (int p = MaxPipes - 1; p >= 0; p--) begin
      if (sel[p] == null) continue;
      for (int i = 0; i < q.size(); i++) begin
        if (q[i] == sel[p]) begin
          q.delete(i);
          break;
        end
      end
      sel[p].issued = 1;
    end
  endfunction

  // End of a cycle: kills of this cycle, then the stages move.
  function void end_cycle();
    for (int i = q.size() - 1; i >= 0; i--) if (q[i].killed) q.delete(i);
    for (int p = 0; p < MaxPipes; p++) begin
      ag[p]  = (rf[p] != null && !rf[p].killed) ? rf[p] : null;
      rf[p]  = (sel[p] != null && !sel[p].killed) ? sel[p] : null;
      sel[p] = null;
    end
  endfunction
endclass
