// iq_tb_alu: model of elm_exec as the issue unit sees it (doc/units/exec.rst, "Write-back
// arbitration" and "Kill"). Consumes alu_issue_o: a single-cycle micro-op writes its result on
// int_wr_i in its EX cycle; a branch sends br_update the cycle after EX (mispredicted or not
// as the generator decided); a multiply on the last ALU wakes on muldiv_wakeup_i in EX (M1)
// and writes on muldiv_wr_i two cycles later; a divide is held for a random latency, then
// raises div_wb_req until it takes a slot in a cycle with no multiply in EX: it wakes then and
// writes two cycles later. div_busy is high while a divide is held or in EX; muldiv_stall is
// raised at random (completion buffer). Results are the reference values of the micro-ops.
// Errors found here: a multiply or divide off the last ALU, a multiply or divide selected in
// a cycle of muldiv_stall, a divide issued while the divider is busy, the divider starved of
// its slot for more than three cycles.
class iq_tb_alu;

  iq_tb_ref   rf;
  elm_tb_rng  rng;
  int         last;
  // Outputs of this cycle
  prf_write_t int_wr                                                       [2];
  prf_write_t muldiv_wr;
  wakeup_t    muldiv_wakeup;
  bit         div_busy;
  bit         div_wb_req;
  bit         muldiv_stall;
  int         stall_pct;
  string      error;
  // State
  int         br_next;  // branch in EX last cycle (-1 none): br_update now
  int         mul_wr[int];  // cycle -> multiply writing then
  int         div_id;  // divide held (-1 none)
  int         div_done;  // cycle its result is ready
  int         div_slot;  // cycle of its write (-1: no slot yet)
  int         div_req_since;
  int         div_wait_max;

  function new(iq_tb_ref r, elm_tb_rng g);
    rf = r;
    rng = g;
    last = r.cfg.num_alus - 1;
    stall_pct = 5;
    clear();
  endfunction

  function void clear();
    br_next = -1;
    mul_wr.delete();
    div_id = -1;
    div_slot = -1;
    div_req_since = -1;
  endfunction

  // The branch resolution of this cycle (from the branch that was in EX last cycle).
  function br_update_t resolve();
    br_update_t u = '0;
    u.br_tag  = br_tag_t'(rng.next());
    u.rob_idx = rob_idx_t'(rng.next());
    if (br_next >= 0) begin
      iq_tb_rec b = rf.recs[br_next];
      u.valid = 1'b1;
      u.mispredict = b.mispredict;
      u.br_tag = b.uop.br_tag;
      u.rob_idx = b.uop.rob_idx;
      u.lq_idx = b.uop.lq_idx;
      u.sq_idx = b.uop.sq_idx;
      b.completed = 1;
    end
    br_next = -1;
    return u;
  endfunction

  function prf_write_t wr_of(iq_tb_rec r);
    prf_write_t w = '0;
    w.valid = 1'b1;
    w.pdst  = r.uop.pdst;
    w.data  = r.value;
    return w;
  endfunction

  // Outputs of this cycle, after the kills of the cycle are applied to the reference.
  function void step(issue_t alu_issue[2]);
    bit m1_mul = 0;
    error = "";
    for (int p = 0; p < 2; p++) begin
      int_wr[p] = '0;
      int_wr[p].pdst = preg_t'(rng.next());
      int_wr[p].data = rng.next();
    end
    muldiv_wr = '0;
    muldiv_wr.pdst = preg_t'(rng.next());
    muldiv_wr.data = rng.next();
    muldiv_wakeup = '0;
    muldiv_wakeup.pdst = preg_t'(rng.next());
    div_busy = 0;
    for (int p = 0; p <= last; p++) begin
      iq_tb_rec r;
      int       id;
      if (!alu_issue[p].valid) continue;
      id = int'((alu_issue[p].uop.pc - 64'h0000_0040_0000_0000) >> 2);
      if (!rf.recs.exists(id)) continue;  // the scoreboard reports it
      r = rf.recs[id];
      if (r.uop.fu == FuMul || r.uop.fu == FuDiv) begin
        if (rf.h_muldiv_stall.exists(rf.cycle - 2) && rf.h_muldiv_stall[rf.cycle-2])
          error = $sformatf("selected during muldiv_stall: %s", r.describe());
      end
      if (r.uop.fu == FuMul) m1_mul = 1;  // occupies M1 even if killed now
      if (r.killed) continue;
      if (r.single_cycle()) begin
        if (r.has_dst) begin
          int_wr[p] = wr_of(r);
          r.written = 1;
        end
        if (r.is_branch) br_next = id;
        else r.completed = 1;
      end else if (r.uop.fu == FuMul) begin
        if (p != last) error = $sformatf("multiply on ALU %0d: %s", p, r.describe());
        if (mul_wr.exists(rf.cycle + 2)) error = "two multiplies in one stage";
        mul_wr[rf.cycle+2] = id;
        if (r.has_dst) begin
          muldiv_wakeup.valid = 1'b1;
          muldiv_wakeup.fp = 1'b0;
          muldiv_wakeup.pdst = r.uop.pdst;
          r.final_wake = rf.cycle;
        end
      end else if (r.uop.fu == FuDiv) begin
        if (p != last) error = $sformatf("divide on ALU %0d: %s", p, r.describe());
        if (div_id >= 0)
          error = $sformatf(
              "divide issued while the divider holds %s: %s",
              rf.recs[div_id].describe(),
              r.describe()
          );
        div_id   = id;
        div_done = rf.cycle + rng.range(3, 36);
        div_slot = -1;
        div_busy = 1;
      end
    end
    // Multiply in M3 writes now.
    if (mul_wr.exists(rf.cycle)) begin
      iq_tb_rec r = rf.recs[mul_wr[rf.cycle]];
      mul_wr.delete(rf.cycle);
      if (!r.killed) begin
        if (r.has_dst) begin
          muldiv_wr = wr_of(r);
          r.written = 1;
        end
        r.completed = 1;
      end
    end
    // Divider: held, finished, takes a slot with no multiply in M1, writes two cycles later.
    div_wb_req = 0;
    if (div_id >= 0 && rf.recs[div_id].killed) begin
      div_id = -1;
      div_slot = -1;
      div_req_since = -1;
    end
    if (div_id >= 0) begin
      iq_tb_rec r = rf.recs[div_id];
      div_busy = 1;
      if (div_slot >= 0 && rf.cycle == div_slot) begin
        if (r.has_dst) begin
          muldiv_wr = wr_of(r);
          r.written = 1;
        end
        r.completed = 1;
        div_id = -1;
        div_slot = -1;
      end else if (div_slot < 0 && rf.cycle >= div_done) begin
        if (div_req_since < 0) div_req_since = rf.cycle;
        if (!m1_mul) begin
          div_slot = rf.cycle + 2;
          if (r.has_dst) begin
            muldiv_wakeup.valid = 1'b1;
            muldiv_wakeup.fp = 1'b0;
            muldiv_wakeup.pdst = r.uop.pdst;
            r.final_wake = rf.cycle;
          end
          if (rf.cycle - div_req_since > div_wait_max) div_wait_max = rf.cycle - div_req_since;
          if (rf.cycle - div_req_since > 3)
            error = $sformatf("divider waited %0d cycles for its slot", rf.cycle - div_req_since);
          div_req_since = -1;
        end else begin
          div_wb_req = 1;
        end
      end
    end
    muldiv_stall = rng.chance(stall_pct);
  endfunction

endclass
