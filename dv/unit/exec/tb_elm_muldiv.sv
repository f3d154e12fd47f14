// Unit test of the multiplier and divider of elm_exec, driven through alu_issue_i as elm_issue
// drives it (doc/units/exec.rst "Write-back arbitration", doc/units/issue.rst "Multiplier and
// divider write port"): a multiply is selected for the last ALU unless div_wb_req_o or
// muldiv_stall_o is high, a divide unless div_busy_o or muldiv_stall_o is high or a divide is in
// register read; single-cycle micro-ops are never held back. Expected values come from md_tb_ref (the
// RISC-V M extension), never from the design.
//
// Phases: corner operands (every pair of a corner list, all thirteen operations), back-to-back
// multiplies (one per cycle, throughput measured), then random operations with independent
// ALU micro-ops beside them, mispredicted and correctly predicted branches on ALU 0 (kills and
// mask clears), flushes and a reset under traffic. Checked every cycle: each write on int_wr_o
// and muldiv_wr_o (port, cycle, register, data), each wakeup on muldiv_wakeup_o (two cycles
// before the write), each completion on int_cpl_o (single-cycle ones the cycle after EX on
// their ALU, multiplies and divides in write order on a free slot), each br_update_o, that
// killed micro-ops write, wake and complete nothing, and that single-cycle micro-ops on the
// last ALU write in the same cycle as a multiply and as a divide.
// Plusargs: +seed=N, +cycles=N (random phase), +corners=0 (skip the corner phase).
// Pass: the last line is PASS; the first mismatch stops the test with $fatal.
module tb_elm_muldiv #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import md_tb_pkg::*;
  import elm_cfg_pkg::MaxCheckpoints;

  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned LastAlu = NumAlus - 1;
  localparam int unsigned NumTags = Cfg.checkpoints;
  localparam int unsigned NumPregs = Cfg.int_pregs;
  localparam int DivTimeout = 48;  // cycles from EX to the divider's write, at most
  localparam int DivSlotWait = 3;  // cycles the divider may wait for its slot
  localparam int CplTimeout = 64;  // cycles from a multiply/divide write to its completion

  typedef enum int {
    KAlu,
    KMul,
    KDiv,
    KBranch
  } kind_e;

  // One micro-op of the test and its progress.
  typedef struct {
    int          id;
    kind_e       kind;
    alu_op_e     aop;
    mul_op_e     mop;
    div_op_e     dop;
    bit          word;
    bit [63:0]   a;
    bit [63:0]   b;
    bit [63:0]   res;
    bit          rd;
    preg_t       pdst;
    rob_idx_t    rob;
    br_mask_t    mask;
    br_tag_t     tag;
    bit          mispredict;
    int unsigned port;
    int          ex;          // EX cycle
    bit          killed;
    int          kill_cyc;
    bit          wrote;       // register write (or, without rd, the divide finished)
    int          wr_cyc;
    bit          cpl_seen;
  } op_t;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  issue_t     [NumAlus-1:0] alu_issue;
  logic                     div_busy;
  logic                     div_wb_req;
  prf_write_t [NumAlus-1:0] int_wr;
  logic                     muldiv_stall;
  prf_write_t               muldiv_wr;
  wakeup_t                  muldiv_wakeup;
  complete_t  [NumAlus-1:0] int_cpl;
  br_update_t               br_update;
  /* verilator lint_off UNUSEDSIGNAL */
  redirect_t                br_redirect;  // branch outputs other than br_update: not checked
  bp_update_t               bp_update;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  csr_req_t                 csr_req;  // the test runs no CSR access
  /* verilator lint_on UNUSEDSIGNAL */
  csr_rsp_t                 csr_rsp;
  logic                     flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_exec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alu_issue_i    (alu_issue),
      .div_busy_o     (div_busy),
      .div_wb_req_o   (div_wb_req),
      .int_wr_o       (int_wr),
      .muldiv_stall_o (muldiv_stall),
      .muldiv_wr_o    (muldiv_wr),
      .muldiv_wakeup_o(muldiv_wakeup),
      .int_cpl_o      (int_cpl),
      .br_update_o    (br_update),
      .br_redirect_o  (br_redirect),
      .bp_update_o    (bp_update),
      .csr_req_o      (csr_req),
      .csr_rsp_i      (csr_rsp),
      .flush_i        (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------------------------
  elm_tb_rng rng;
  md_tb_operands opnd;
  int cycle;
  int next_id;
  op_t ops[int];  // every selected micro-op not yet retired from the check
  int todo_last[$];  // ids waiting for the last ALU, in order
  int todo_other[$];  // ids waiting for ALU 0 (Application)
  op_t pool[int];  // generated, not yet selected
  int sel_q[NumAlus];  // selected this cycle (id or -1): register read next cycle
  int rf_q[NumAlus];  // in register read: EX next cycle
  int ex_q[NumAlus];  // in EX this cycle
  bit mul_sel_1;  // a multiply was selected for the last ALU one cycle ago
  bit mul_sel_2;  // ... two cycles ago
  br_mask_t tag_used;  // checkpoints held by selected, unresolved branches
  int tag_owner[MaxCheckpoints];
  // Measurements and counts
  int n_checked[string];
  int n_killed[string];  // micro-ops killed after EX, by kind
  int div_lat_min, div_lat_max, div_wait_max;
  int div_req_since;  // first cycle of the current div_wb_req_o, or -1
  int div_woke;  // cycle the pending divide took its slot (woke), or -1
  int last_mul_wr;  // cycle of the latest multiply write
  bit in_reset;
  bit allow_flush;
  int kill_pct;  // percent of branches that mispredict
  int gap_pct;  // percent of cycles a port selects nothing

  function automatic string hex(bit [63:0] v);
    return $sformatf("%016h", v);
  endfunction

  function automatic string describe(int id);
    op_t   o = ops.exists(id) ? ops[id] : pool[id];
    string s;
    s = $sformatf(
        "op %0d kind %s mul %s div %s word %0b a %s b %s expected %s",
        id,
        o.kind.name(),
        o.mop.name(),
        o.dop.name(),
        o.word,
        hex(
            o.a
        ),
        hex(
            o.b
        ),
        hex(
            o.res
        )
    );
    return {
      s, $sformatf(" rd %0b pdst %0d rob %0d mask %b ex %0d", o.rd, o.pdst, o.rob, o.mask, o.ex)
    };
  endfunction

  task automatic fail(string msg);
    $display("cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_elm_muldiv: mismatch");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Generation
  // ---------------------------------------------------------------------------------------------
  function automatic int new_op(kind_e k, int kind_sel, bit word, bit [63:0] a, bit [63:0] b);
    op_t o;
    o.id = next_id++;
    o.kind = k;
    o.aop = AluAdd;
    o.mop = MulLow;
    o.dop = DivDiv;
    o.word = word;
    o.a = a;
    o.b = b;
    o.rd = rng.chance(90);
    o.pdst = preg_t'(rng.range(1, NumPregs - 1));
    o.rob = rob_idx_t'(o.id % 128);
    o.mispredict = 0;
    o.tag = '0;
    o.mask = '0;
    o.killed = 0;
    o.wrote = 0;
    o.cpl_seen = 0;
    o.ex = -1;
    unique case (k)
      KMul: begin
        o.mop = mul_op_e'(kind_sel);
        if (word) o.mop = MulLow;
        o.res = md_tb_ref::mul(o.mop, word, a, b);
      end
      KDiv: begin
        o.dop = div_op_e'(kind_sel);
        o.res = md_tb_ref::div(o.dop, word, a, b);
      end
      KBranch: begin
        o.rd = 0;
        o.word = 0;
        o.mispredict = rng.chance(kill_pct);
        // BEQ predicted not taken: equal operands make it taken, a mispredict.
        o.b = o.mispredict ? a : ~a;
        o.res = '0;
      end
      default: begin
        o.aop  = (kind_sel == 0) ? AluAdd : AluXor;
        o.word = 0;
        o.res  = md_tb_ref::alu(o.aop, a, b);
      end
    endcase
    pool[o.id] = o;
    return o.id;
  endfunction

  function automatic issue_t to_issue(op_t o);
    issue_t is = '0;
    is.valid = 1'b1;
    is.uop.pc = 64'h8000_0000 + 64'(o.id) * 4;
    is.uop.insn = 32'h0000_0013;
    is.uop.iq = IqInt;
    is.uop.op1_sel = Op1Rs1;
    is.uop.op2_sel = Op2Rs2;
    is.uop.rs1_type = RegInt;
    is.uop.rs2_type = RegInt;
    is.uop.rs1 = 5'd1;
    is.uop.rs2 = 5'd2;
    is.uop.rd = o.rd ? 5'd3 : 5'd0;
    is.uop.rd_type = o.rd ? RegInt : RegNone;
    is.uop.pdst = o.rd ? o.pdst : '0;
    is.uop.rob_idx = o.rob;
    is.uop.br_mask = o.mask;
    is.uop.is_word = o.word;
    is.rs1_data = o.a;
    is.rs2_data = o.b;
    unique case (o.kind)
      KMul: begin
        is.uop.fu = FuMul;
        is.uop.mul_op = o.mop;
      end
      KDiv: begin
        is.uop.fu = FuDiv;
        is.uop.div_op = o.dop;
      end
      KBranch: begin
        is.uop.fu = FuBranch;
        is.uop.br_op = BrEq;
        is.uop.br_tag = o.tag;
        is.uop.cf_kind = CfCond;
        is.uop.op2_sel = Op2Four;
        is.uop.imm = 32'h40;
        is.uop.insn = 32'h0000_0063;
        is.uop.pred_taken = 1'b0;
        is.uop.pred_target = '0;
      end
      default: begin
        is.uop.fu = FuAlu;
        is.uop.alu_op = o.aop;
      end
    endcase
    return is;
  endfunction

  // Random micro-op for a port.
  function automatic int random_op(bit last_port);
    int r = rng.range(0, 99);
    if (last_port && r < 45) begin
      return new_op(KMul, rng.range(0, 3), rng.chance(25), opnd.pick(), opnd.pick());
    end else if (last_port && r < 70) begin
      return new_op(KDiv, rng.range(0, 3), rng.chance(35), opnd.pick(), opnd.pick());
    end else if ((!last_port || NumAlus == 1) && r >= 85) begin
      return new_op(KBranch, 0, 0, rng.next(), 0);
    end
    return new_op(KAlu, rng.range(0, 1), 0, rng.next(), rng.next());
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Kill and mask update from br_update_o and flush_i of this cycle
  // ---------------------------------------------------------------------------------------------
  function automatic bit killed_now(br_mask_t m);
    return flush || br_killed(m, br_update);
  endfunction

  task automatic free_tag_of(int id);
    if (ops[id].kind == KBranch && tag_used[ops[id].tag] && tag_owner[ops[id].tag] == id) begin
      tag_used[ops[id].tag] = 1'b0;
    end
  endtask

  task automatic apply_kills();
    int ids[$];
    foreach (ops[id]) ids.push_back(id);
    foreach (ids[i]) begin
      int id = ids[i];
      if (!ops[id].killed && killed_now(ops[id].mask)) begin
        ops[id].killed   = 1;
        ops[id].kill_cyc = cycle;
        if (ops[id].ex <= cycle && ops[id].kind == KDiv)
          n_killed[flush?"div by flush" : "div by mispredict"]++;
        if (ops[id].ex <= cycle && ops[id].kind == KMul) n_killed["mul in M1..M3"]++;
        free_tag_of(id);
      end
      ops[id].mask = br_mask_update(ops[id].mask, br_update);
    end
    // The resolving branch frees its checkpoint.
    if (br_update.valid && tag_used[br_update.br_tag]) tag_used[br_update.br_tag] = 1'b0;
    if (flush) tag_used = '0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle (outputs of this cycle, after the inputs are driven)
  // ---------------------------------------------------------------------------------------------
  task automatic check_br_update();
    int exp_id = -1;
    foreach (ops[id]) begin
      if (ops[id].kind == KBranch && ops[id].ex == cycle - 1 &&
          !(ops[id].killed && ops[id].kill_cyc <= cycle - 1))
        exp_id = id;
    end
    if (exp_id < 0) begin
      if (br_update.valid) fail($sformatf("unexpected br_update_o (tag %0d)", br_update.br_tag));
      return;
    end
    if (!br_update.valid || br_update.mispredict != ops[exp_id].mispredict ||
        br_update.br_tag != ops[exp_id].tag || br_update.rob_idx != ops[exp_id].rob) begin
      fail($sformatf(
           "br_update_o valid %0b mispredict %0b tag %0d rob %0d, expected %s tag %0d",
           br_update.valid,
           br_update.mispredict,
           br_update.br_tag,
           br_update.rob_idx,
           describe(
               exp_id
           ),
           ops[exp_id].tag
           ));
    end
    n_checked["branch"]++;
  endtask

  // Single-cycle writer of ALU port p in this cycle (its EX).
  function automatic int fixed_writer(int unsigned p);
    int w = -1;
    foreach (ops[id]) begin
      if (ops[id].port != p || ops[id].killed) continue;
      if ((ops[id].kind == KAlu || ops[id].kind == KBranch) && ops[id].ex == cycle) w = id;
    end
    return w;
  endfunction

  // Multiply in M3 this cycle.
  function automatic int mul_writer();
    int w = -1;
    foreach (ops[id]) begin
      if (ops[id].kind == KMul && !ops[id].killed && ops[id].ex + 2 == cycle) w = id;
    end
    return w;
  endfunction

  function automatic int pending_div();
    foreach (ops[id]) begin
      if (ops[id].kind == KDiv && !ops[id].killed && !ops[id].wrote && ops[id].ex <= cycle)
        return id;
    end
    return -1;
  endfunction

  task automatic check_alu_writes();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int w = fixed_writer(p);
      if (w >= 0 && ops[w].rd) begin
        if (!int_wr[p].valid || int_wr[p].fp || int_wr[p].pdst != ops[w].pdst ||
            int_wr[p].data != ops[w].res)
          fail($sformatf(
               "int_wr_o[%0d] valid %0b pdst %0d data %s, expected %s",
               p,
               int_wr[p].valid,
               int_wr[p].pdst,
               hex(
                   int_wr[p].data
               ),
               describe(
                   w
               )
               ));
      end else if (int_wr[p].valid) begin
        fail($sformatf("int_wr_o[%0d] writes pdst %0d: no single-cycle writer", p, int_wr[p].pdst));
      end
      if (w >= 0) begin
        ops[w].wrote  = 1;
        ops[w].wr_cyc = cycle;
        n_checked["alu"]++;
        if (p == LastAlu && mul_writer() >= 0) n_checked["alu beside mul write"]++;
        if (p == LastAlu && muldiv_wr.valid && mul_writer() < 0)
          n_checked["alu beside div write"]++;
      end
    end
  endtask

  // Multiplier/divider port: a multiply wakes in M1 and writes in M3; the divider wakes and
  // writes two cycles later, in a cycle with no multiply write.
  task automatic check_muldiv_writes();
    int w = mul_writer();
    int d = pending_div();
    int mw = -1;
    if (d < 0) div_woke = -1;  // a divide that woke and was killed before its write
    foreach (ops[id]) begin
      if (ops[id].kind == KMul && ops[id].ex == cycle && !ops[id].killed && ops[id].rd) mw = id;
    end
    if (w >= 0) begin
      if (ops[w].rd) begin
        if (!muldiv_wr.valid || muldiv_wr.fp || muldiv_wr.pdst != ops[w].pdst ||
            muldiv_wr.data != ops[w].res)
          fail($sformatf(
               "muldiv_wr_o valid %0b pdst %0d data %s, expected %s",
               muldiv_wr.valid,
               muldiv_wr.pdst,
               hex(
                   muldiv_wr.data
               ),
               describe(
                   w
               )
               ));
      end else if (muldiv_wr.valid) begin
        fail($sformatf(
             "muldiv_wr_o writes pdst %0d for %s (no destination)", muldiv_wr.pdst, describe(w)));
      end
      ops[w].wrote  = 1;
      ops[w].wr_cyc = cycle;
      n_checked["mul"]++;
      last_mul_wr = cycle;
    end else if (d >= 0 && ops[d].rd && div_woke >= 0 && cycle == div_woke + 2) begin
      // The divide that took its slot two cycles ago writes now.
      if (ops[d].rd) begin
        if (!muldiv_wr.valid || muldiv_wr.fp || muldiv_wr.pdst != ops[d].pdst ||
            muldiv_wr.data != ops[d].res)
          fail($sformatf(
               "muldiv_wr_o valid %0b pdst %0d data %s, expected divide %s",
               muldiv_wr.valid,
               muldiv_wr.pdst,
               hex(
                   muldiv_wr.data
               ),
               describe(
                   d
               )
               ));
      end else if (muldiv_wr.valid) begin
        fail($sformatf(
             "muldiv_wr_o writes pdst %0d for %s (no destination)", muldiv_wr.pdst, describe(d)));
      end
      ops[d].wrote  = 1;
      ops[d].wr_cyc = cycle;
      n_checked["div"]++;
      if (cycle - ops[d].ex < div_lat_min) div_lat_min = cycle - ops[d].ex;
      if (cycle - ops[d].ex > div_lat_max) div_lat_max = cycle - ops[d].ex;
      div_woke = -1;
    end else if (muldiv_wr.valid) begin
      fail($sformatf(
           "muldiv_wr_o pdst %0d data %s: not an expected write%s",
           muldiv_wr.pdst,
           hex(
               muldiv_wr.data
           ),
           d >= 0 ? {"; pending ", describe(
               d
           )} : ""
           ));
    end
    // Wakeups: the multiply in M1, or the divider taking its slot (two cycles ahead).
    if (mw >= 0) begin
      if (!muldiv_wakeup.valid || muldiv_wakeup.fp || muldiv_wakeup.pdst != ops[mw].pdst)
        fail($sformatf(
             "muldiv_wakeup_o valid %0b pdst %0d, expected multiply wakeup of %s",
             muldiv_wakeup.valid,
             muldiv_wakeup.pdst,
             describe(
                 mw
             )
             ));
    end else if (muldiv_wakeup.valid) begin
      if (d < 0 || !ops[d].rd || div_woke >= 0 || muldiv_wakeup.fp ||
          muldiv_wakeup.pdst != ops[d].pdst)
        fail($sformatf(
             "unexpected muldiv_wakeup_o pdst %0d%s",
             muldiv_wakeup.pdst,
             d >= 0 ? {"; pending ", describe(
                 d
             )} : ""
             ));
      if (cycle < ops[d].ex + 1) fail($sformatf("divide woken in its EX cycle: %s", describe(d)));
      if (div_req_since >= 0 && cycle - div_req_since > DivSlotWait)
        fail($sformatf("divider waited %0d cycles for its slot", cycle - div_req_since));
      if (div_req_since >= 0 && cycle - div_req_since > div_wait_max)
        div_wait_max = cycle - div_req_since;
      div_woke = cycle;
    end
    if (d >= 0 && cycle - ops[d].ex > DivTimeout)
      fail($sformatf("divide not written after %0d cycles: %s", DivTimeout, describe(d)));
  endtask

  // Single-cycle completion expected on port p this cycle (the cycle after EX).
  function automatic int fixed_cpl(int unsigned p);
    int c = -1;
    foreach (ops[id]) begin
      if (ops[id].port != p || ops[id].cpl_seen) continue;
      if (ops[id].killed && ops[id].kill_cyc < cycle) continue;
      if ((ops[id].kind == KAlu || ops[id].kind == KBranch) && ops[id].ex == cycle - 1) c = id;
    end
    return c;
  endfunction

  // A multiply or divide completion on an ALU completion slot: the oldest written one not yet
  // completed (the buffer is in write order); a divide without destination may also be the
  // one pending.
  function automatic int muldiv_cpl_match(rob_idx_t rob);
    int best = -1;
    foreach (ops[id]) begin
      if (ops[id].kind != KMul && ops[id].kind != KDiv) continue;
      if (ops[id].cpl_seen || (ops[id].killed && ops[id].kill_cyc < cycle)) continue;
      if (ops[id].wrote && ops[id].wr_cyc < cycle) begin
        if (best < 0 || ops[id].wr_cyc < ops[best].wr_cyc) best = id;
      end
    end
    if (best >= 0 && ops[best].rob == rob) return best;
    foreach (ops[id]) begin
      if (ops[id].kind == KDiv && !ops[id].rd && !ops[id].cpl_seen && ops[id].rob == rob &&
          !(ops[id].killed && ops[id].kill_cyc < cycle))
        return id;
    end
    return -1;
  endfunction

  task automatic check_completions();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int c = fixed_cpl(p);
      if (c >= 0) begin
        // A micro-op killed in the completion cycle itself may or may not complete.
        bit optional = ops[c].killed && ops[c].kill_cyc == cycle;
        if (int_cpl[p].valid) begin
          if (int_cpl[p].rob_idx != ops[c].rob || int_cpl[p].exc_valid ||
              (ops[c].rd && int_cpl[p].wdata != ops[c].res))
            fail($sformatf(
                 "int_cpl_o[%0d] rob %0d exc %0b wdata %s, expected %s",
                 p,
                 int_cpl[p].rob_idx,
                 int_cpl[p].exc_valid,
                 hex(
                     int_cpl[p].wdata
                 ),
                 describe(
                     c
                 )
                 ));
          ops[c].cpl_seen = 1;
        end else if (!optional) begin
          fail($sformatf("int_cpl_o[%0d] missing for %s", p, describe(c)));
        end else begin
          ops[c].cpl_seen = 1;
        end
      end else if (int_cpl[p].valid) begin
        int m = muldiv_cpl_match(int_cpl[p].rob_idx);
        if (m < 0)
          fail($sformatf(
               "unexpected int_cpl_o[%0d] rob %0d (no multiply or divide waiting)",
               p,
               int_cpl[p].rob_idx
               ));
        if (int_cpl[p].exc_valid || (ops[m].rd && int_cpl[p].wdata != ops[m].res))
          fail($sformatf(
               "int_cpl_o[%0d] exc %0b wdata %s, expected %s",
               p,
               int_cpl[p].exc_valid,
               hex(
                   int_cpl[p].wdata
               ),
               describe(
                   m
               )
               ));
        if (!ops[m].wrote) begin
          ops[m].wrote  = 1;
          ops[m].wr_cyc = cycle - 1;
          n_checked["div"]++;
          div_woke = -1;
        end
        ops[m].cpl_seen = 1;
        n_checked[$sformatf("mul/div completion on ALU %0d", p)]++;
      end
    end
    // Every written multiply or divide completes within a bounded time.
    foreach (ops[id]) begin
      if ((ops[id].kind == KMul || ops[id].kind == KDiv) && ops[id].wrote &&
          !ops[id].cpl_seen && !ops[id].killed && cycle - ops[id].wr_cyc > CplTimeout)
        fail($sformatf("no completion %0d cycles after the write: %s", CplTimeout, describe(id)));
    end
  endtask

  // Killed micro-ops write, wake and complete nothing: covered by the checks above, which
  // expect nothing from them; here finished micro-ops leave the table.
  task automatic retire_ops();
    int ids[$];
    foreach (ops[id]) begin
      if (ops[id].cpl_seen) ids.push_back(id);
      else if (ops[id].killed && ops[id].kill_cyc < cycle - 1) ids.push_back(id);
    end
    foreach (ids[i]) ops.delete(ids[i]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Selection for EX two cycles later, with elm_issue's rules for the last ALU
  // ---------------------------------------------------------------------------------------------
  function automatic bit div_in_flight_sel();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      if (rf_q[p] >= 0 && ops.exists(rf_q[p]) && ops[rf_q[p]].kind == KDiv) return 1;
    end
    return 0;
  endfunction

  function automatic br_mask_t open_mask();
    return tag_used;
  endfunction

  // Selection order is free (the program order of the test is the selection order): the first
  // of the waiting micro-ops that the last ALU's rules allow is taken.
  function automatic bit blocked(int unsigned p, op_t o);
    if (p != LastAlu) return 0;
    if ((o.kind == KMul || o.kind == KDiv) && muldiv_stall) return 1;
    if (o.kind == KMul && div_wb_req) return 1;
    if (o.kind == KDiv && (div_busy || div_in_flight_sel())) return 1;
    return 0;
  endfunction

  task automatic select_port(int unsigned p, ref int todo[$]);
    op_t o;
    int  id;
    int  pos = -1;
    sel_q[p] = -1;
    if (todo.size() == 0 || rng.chance(gap_pct)) return;
    for (int i = 0; i < todo.size() && i < 4 && pos < 0; i++) begin
      if (!blocked(p, pool[todo[i]])) pos = i;
    end
    if (pos < 0) return;
    id = todo[pos];
    o  = pool[id];
    if (o.kind == KBranch) begin
      int t = -1;
      for (int i = 0; i < NumTags; i++) if (!tag_used[i] && t < 0) t = i;
      if (t < 0) return;
      o.tag = br_tag_t'(t);
      o.mask = open_mask();
      tag_used[t] = 1'b1;
      tag_owner[t] = id;
    end else begin
      o.mask = open_mask();
    end
    o.port = p;
    o.ex   = cycle + 2;
    todo.delete(pos);
    pool.delete(id);
    ops[id]  = o;
    sel_q[p] = id;
  endtask

  task automatic select_all();
    bit mul_now = 0;
    for (int unsigned p = 0; p < NumAlus; p++) sel_q[p] = -1;
    if (flush || in_reset) begin
      mul_sel_2 = mul_sel_1;
      mul_sel_1 = 0;
      return;
    end
    // ALU 0 is older than ALU 1 in the same cycle: a branch there masks ALU 1's micro-op.
    if (NumAlus > 1) select_port(0, todo_other);
    select_port(LastAlu, todo_last);
    if (sel_q[LastAlu] >= 0 && ops[sel_q[LastAlu]].kind == KMul) mul_now = 1;
    mul_sel_2 = mul_sel_1;
    mul_sel_1 = mul_now;
  endtask

  // Stage movement: issue register (EX) <- register read <- select. Killed micro-ops leave the
  // issue stages in the cycle of the kill, as elm_issue drops them.
  task automatic advance();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      ex_q[p] = rf_q[p];
      if (ex_q[p] >= 0 && (!ops.exists(ex_q[p]) || ops[ex_q[p]].killed)) ex_q[p] = -1;
      rf_q[p] = sel_q[p];
      if (rf_q[p] >= 0 && ops[rf_q[p]].killed) rf_q[p] = -1;
    end
  endtask

  task automatic drive_issue();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      alu_issue[p] = '0;
      alu_issue[p].uop.pdst = preg_t'(rng.next());
      alu_issue[p].rs1_data = rng.next();
      if (ex_q[p] >= 0) begin
        alu_issue[p] = to_issue(ops[ex_q[p]]);
        if (ops[ex_q[p]].ex != cycle) fail("testbench: EX cycle out of step");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------------------------
  task automatic clear_state();
    ops.delete();
    pool.delete();
    todo_last.delete();
    todo_other.delete();
    for (int unsigned p = 0; p < NumAlus; p++) begin
      sel_q[p] = -1;
      rf_q[p]  = -1;
      ex_q[p]  = -1;
    end
    mul_sel_1 = 0;
    mul_sel_2 = 0;
    tag_used = '0;
    div_req_since = -1;
    div_woke = -1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive at the falling edge, check after the outputs settle.
  // ---------------------------------------------------------------------------------------------
  task automatic step(bit do_flush);
    @(negedge clk);
    cycle++;
    drive_issue();
    flush = do_flush && allow_flush;
    #1;
    apply_kills();
    if (!in_reset) begin
      check_br_update();
      check_alu_writes();
      check_muldiv_writes();
      check_completions();
    end else begin
      for (int unsigned p = 0; p < NumAlus; p++) begin
        if (int_wr[p].valid || int_cpl[p].valid) fail("output valid during reset");
      end
      if (br_update.valid || muldiv_wr.valid || muldiv_wakeup.valid)
        fail("output valid during reset");
    end
    if (div_wb_req && div_req_since < 0) div_req_since = cycle;
    if (!div_wb_req) div_req_since = -1;
    select_all();
    advance();
    retire_ops();
  endtask

  task automatic run_until_empty(int limit);
    int n = 0;
    while ((todo_last.size() != 0 || todo_other.size() != 0 || ops.size() != 0) && n < limit) begin
      step(0);
      n++;
    end
    if (n >= limit) fail("micro-ops still pending at the end of a phase");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumCorners = 16;
  localparam bit [63:0] Corners[NumCorners] = '{
      64'd0,
      64'd1,
      '1,
      64'd2,
      64'd3,
      64'd5,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h0000_0000_8000_0000,
      64'hffff_ffff_8000_0000,
      64'h1234_5678_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h0000_0000_7fff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h0000_0000_0000_0007,
      64'hdead_beef_0000_0003
  };

  task automatic phase_corners();
    int n = 0;
    for (int i = 0; i < NumCorners; i++) begin
      for (int j = 0; j < NumCorners; j++) begin
        for (int k = 0; k < 4; k++) todo_last.push_back(new_op(KMul, k, 0, Corners[i], Corners[j]));
        todo_last.push_back(new_op(KMul, 0, 1, Corners[i], Corners[j]));
        for (int k = 0; k < 4; k++) begin
          todo_last.push_back(new_op(KDiv, k, 0, Corners[i], Corners[j]));
          todo_last.push_back(new_op(KDiv, k, 1, Corners[i], Corners[j]));
        end
        n += 13;
      end
      // Keep ALU 0 busy with independent micro-ops (Application).
      if (NumAlus > 1)
        for (int k = 0; k < 40; k++)
        todo_other.push_back(new_op(KAlu, k & 1, 0, rng.next(), rng.next()));
      run_until_empty(200000);
    end
    $display("corner phase: %0d operations on %0d x %0d operand pairs", n, NumCorners, NumCorners);
  endtask

  task automatic phase_back_to_back();
    int first_ex;
    for (int k = 0; k < 64; k++) begin
      int id = new_op(KMul, k % 4, (k % 5) == 4, opnd.pick(), opnd.pick());
      pool[id].rd = 1;
      todo_last.push_back(id);
    end
    first_ex = cycle + 3;  // selected in the next step, EX two cycles later
    run_until_empty(1000);
    // One multiply per cycle: 64 results in 64 consecutive cycles, the first 2 after its EX.
    $display("back-to-back multiplies: 64 results in %0d cycles from the first EX (expected 66)",
             last_mul_wr - first_ex + 1);
    if (last_mul_wr - first_ex + 1 != 66) fail("multiplies did not complete one per cycle");
  endtask

  task automatic phase_random(int cycles, bit with_reset);
    int reset_at = with_reset ? int'(rng.range(cycles / 3, 2 * cycles / 3)) : -1;
    for (int i = 0; i < cycles; i++) begin
      if (todo_last.size() < 4) void'(todo_last.push_back(random_op(1)));
      if (NumAlus > 1 && todo_other.size() < 4) void'(todo_other.push_back(random_op(0)));
      if (i == reset_at) begin
        do_reset();
        continue;
      end
      step(rng.chance(1));
    end
    todo_last.delete();
    todo_other.delete();
    pool.delete();
    run_until_empty(2000);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1;
    clear_state();
    for (int unsigned p = 0; p < NumAlus; p++) alu_issue[p] = '0;
    flush = 1'b0;
    repeat (3) step(0);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  // Every operation kind checked at least once in the test.
  task automatic check_counts();
    foreach (n_checked[k]) $display("checked %-7s %0d", k, n_checked[k]);
    foreach (n_killed[k]) $display("killed %-18s %0d", k, n_killed[k]);
    if (n_checked["mul"] == 0 || n_checked["div"] == 0 || n_checked["alu"] == 0 ||
        n_checked["branch"] == 0 || n_killed["div by flush"] == 0 ||
        (NumAlus > 1 && n_killed["div by mispredict"] == 0) ||
        (NumAlus > 1 && n_checked["alu beside mul write"] == 0) ||
        (NumAlus > 1 && n_checked["alu beside div write"] == 0))
      fail("an operation kind was never checked");
  endtask

  initial begin
    int seed;
    int cycles;
    int corners;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("corners=%d", corners)) corners = 1;
    rng = new(longint'(seed));
    opnd = new(rng);
    cycle = 0;
    next_id = 0;
    div_lat_min = 1 << 30;
    div_lat_max = 0;
    div_wait_max = 0;
    kill_pct = 0;
    gap_pct = 0;
    allow_flush = 0;
    csr_rsp = '0;
    flush = 1'b0;
    clear_state();
    for (int unsigned p = 0; p < NumAlus; p++) alu_issue[p] = '0;
    rst_n = 1'b0;
    in_reset = 1;
    repeat (4) step(0);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    if (corners != 0) phase_corners();
    phase_back_to_back();
    // Random operations, first without kills, then with mispredicts, flushes and a reset.
    gap_pct = 20;
    phase_random(cycles / 4, 0);
    kill_pct = 30;
    allow_flush = 1;
    phase_random(3 * cycles / 4, 1);
    check_counts();
    $display("divide latency EX to write: %0d..%0d cycles; longest wait for the write slot %0d",
             div_lat_min, div_lat_max, div_wait_max);
    $display("PASS");
    $finish;
  end

endmodule
