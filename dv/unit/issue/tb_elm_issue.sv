// Unit test of the issue unit (elm_issue: issue queues, busy tables, register files and
// register read with bypass) against the reference model of readiness and dataflow in
// iq_tb_pkg, written from doc/units/issue.rst and doc/architecture.rst. The configuration is
// the parameter Cfg (Application by default; the top tb_elm_issue_mgmt sets Management).
//
// Each cycle, at the falling clock edge: the issue outputs are checked by the scoreboard, the
// generator dispatches a group, mispredicts (br_update from the branch model) and flushes are
// applied to the reference, and the producer models (integer execution, address pipes, FPU)
// drive their writes, wakeups, cancels, ready bits and divider signals for the cycle. Every
// register holds a known value written through the write ports after reset. Reset comes once
// in the middle of traffic (+reset=1) and again at the start, from a random initial state.
//
// Register-file parity (iq_tb_par): the bench raises injection requests on rf_inj_*_i and
// checks rf_inj_fire_o, the operands of corrupted registers, the hardware-error exception of
// integer-queue readers and the parity events (rf_err_o, rf_err_trap_o, rf_err_mask_o).
//
// Plusargs: +seed=N, +cycles=N, +test=random|chain, +reset=0|1, +miss=PCT (load cancels),
// +flush=PERMILLE, +mispredict=PCT, +branch=PCT (share of branches among the integer-queue
// micro-ops, at most 80), +rf_inj=PCT (cycles in which an idle file raises an injection
// request), +rf_hot=PCT (sources read from a corrupt register while one is live). chain:
// dependent ALU chains, then load/ALU chains; the back-to-back and load-to-use distances must
// be 1 and 3 cycles.
// Pass: the last line is PASS; the first mismatch stops the test with $fatal.
module tb_elm_issue #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import iq_tb_pkg::*;

  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned ResetCycles = 3;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  logic         [DecodeWidth-1:0] dis_valid;
  uop_t         [DecodeWidth-1:0] dis_uops;
  logic         [            4:0] int_iq_free;
  logic         [            4:0] mem_iq_free;
  logic         [            4:0] fp_iq_free;
  issue_t       [    NumAlus-1:0] alu_issue;
  issue_t       [    NumAgus-1:0] mem_issue;
  logic         [    NumAgus-1:0] agu_ready;
  issue_t       [            1:0] fp_issue;
  wakeup_t                        fma_wakeup;
  fpu_ready_t                     fpu_ready;
  prf_write_t   [    NumAlus-1:0] int_wr;
  prf_write_t                     muldiv_wr;
  wakeup_t                        muldiv_wakeup;
  logic                           muldiv_stall;
  logic                           div_busy;
  logic                           div_wb_req;
  load_result_t [    NumAgus-1:0] ld_res;
  wakeup_t      [    NumAgus-1:0] ld_wakeup;
  wakeup_t      [    NumAgus-1:0] ld_cancel;
  fpu_result_t  [            1:0] fpu_res;
  wakeup_t      [            1:0] fpu_wakeup;
  br_update_t                     br_update;
  logic                           flush;
  commit_lsu_t                    commit;
  rm_e                            frm;
  logic         [            1:0] rf_inj_arm;
  preg_t        [            1:0] rf_inj_preg;
  logic         [           15:0] rf_inj_bit0;
  logic         [            1:0] rf_inj_double;
  logic         [           15:0] rf_inj_bit1;
  logic         [            1:0] rf_inj_fire;
  array_err_t   [            1:0] rf_err;
  logic         [            1:0] rf_err_trap;
  br_mask_t     [            1:0] rf_err_mask;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_issue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dis_valid_i    (dis_valid),
      .dis_uops_i     (dis_uops),
      .int_iq_free_o  (int_iq_free),
      .mem_iq_free_o  (mem_iq_free),
      .fp_iq_free_o   (fp_iq_free),
      .alu_issue_o    (alu_issue),
      .mem_issue_o    (mem_issue),
      .agu_ready_i    (agu_ready),
      .fp_issue_o     (fp_issue),
      .fpu_ready_i    (fpu_ready),
      .int_wr_i       (int_wr),
      .muldiv_wr_i    (muldiv_wr),
      .muldiv_wakeup_i(muldiv_wakeup),
      .muldiv_stall_i (muldiv_stall),
      .div_busy_i     (div_busy),
      .div_wb_req_i   (div_wb_req),
      .ld_res_i       (ld_res),
      .ld_wakeup_i    (ld_wakeup),
      .ld_cancel_i    (ld_cancel),
      .fpu_res_i      (fpu_res),
      .fpu_wakeup_i   (fpu_wakeup),
      .fma_wakeup_i   (fma_wakeup),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .commit_i       (commit),
      .frm_i          (frm),
      .rf_inj_arm_i   (rf_inj_arm),
      .rf_inj_preg_i  (rf_inj_preg),
      .rf_inj_bit0_i  (rf_inj_bit0),
      .rf_inj_double_i(rf_inj_double),
      .rf_inj_bit1_i  (rf_inj_bit1),
      .rf_inj_fire_o  (rf_inj_fire),
      .rf_err_o       (rf_err),
      .rf_err_trap_o  (rf_err_trap),
      .rf_err_mask_o  (rf_err_mask)
  );

  // ---------------------------------------------------------------------------------------------
  // Testbench objects
  // ---------------------------------------------------------------------------------------------
  tb_cfg_t   tcfg;
  elm_tb_rng rng;
  iq_tb_ref  rf;
  iq_tb_par  par;
  iq_tb_gen  gen;
  iq_tb_alu  alu;
  iq_tb_lsu  lsu;
  iq_tb_fpu  fpu;
  iq_tb_sb   sb;
  int        flush_pm;  // flushes per thousand cycles
  int        n_flush;
  int        n_mispredict;
  int        n_resolve;
  int        n_resets;

  task automatic fail(string msg);
    $display("cycle %0d: %s", rf.cycle, msg);
    $fatal(1, "tb_elm_issue: mismatch");
  endtask

  function automatic void idle_inputs();
    dis_valid = '0;
    dis_uops = '0;
    int_wr = '0;
    muldiv_wr = '0;
    muldiv_wakeup = '0;
    muldiv_stall = 1'b0;
    ld_res = '0;
    ld_wakeup = '0;
    ld_cancel = '0;
    fpu_res = '0;
    fpu_wakeup = '0;
    br_update = '0;
    flush = 1'b0;
    commit = '0;
    agu_ready = '1;
    fpu_ready = '1;
    div_busy = 1'b0;
    div_wb_req = 1'b0;
    rf_inj_arm = '0;
    rf_inj_preg = '0;
    rf_inj_bit0 = '0;
    rf_inj_double = '0;
    rf_inj_bit1 = '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register-file parity: the injection request of this cycle, the writes it may take, the
  // fire of the cycle that ended and the events of the issue outputs
  // ---------------------------------------------------------------------------------------------
  function automatic void drive_injection();
    for (int f = 0; f < 2; f++) begin
      rf_inj_arm[f] = par.arm[f];
      rf_inj_preg[f] = preg_t'(par.preg[f]);
      rf_inj_bit0[8*f+:8] = par.bit0[f];
      rf_inj_double[f] = par.dbl[f];
      rf_inj_bit1[8*f+:8] = par.bit1[f];
    end
  endfunction

  // Registers written in this cycle (file, register) on the write ports of the register-file
  // table (doc/units/issue.rst, "Register files"), as driven.
  function automatic void written_regs(ref int wf[$], ref int wp[$]);
    wf.delete();
    wp.delete();
    for (int p = 0; p < NumAlus; p++) begin
      if (int_wr[p].valid && !int_wr[p].fp) begin
        wf.push_back(0);
        wp.push_back(int'(int_wr[p].pdst));
      end
    end
    if (muldiv_wr.valid && !muldiv_wr.fp) begin
      wf.push_back(0);
      wp.push_back(int'(muldiv_wr.pdst));
    end
    for (int a = 0; a < NumAgus; a++) begin
      if (ld_res[a].valid) begin
        wf.push_back(ld_res[a].fp ? 1 : 0);
        wp.push_back(int'(ld_res[a].pdst));
      end
    end
    if (fpu_res[0].valid && fpu_res[0].rd_valid && fpu_res[0].fp) begin
      wf.push_back(1);
      wp.push_back(int'(fpu_res[0].pdst));
    end
    if (fpu_res[1].valid && fpu_res[1].rd_valid) begin
      wf.push_back(fpu_res[1].fp ? 1 : 0);
      wp.push_back(int'(fpu_res[1].pdst));
    end
  endfunction

  function automatic void note_writes();
    int wf[$];
    int wp[$];
    written_regs(wf, wp);
    foreach (wf[i]) par.note_write(wf[i], wp[i]);
  endfunction

  task automatic check_fire();
    par.error = "";
    par.check_fire(rf_inj_fire);
    if (par.error != "") fail(par.error);
  endtask

  task automatic check_events();
    array_err_t e[2];
    br_mask_t   m[2];
    for (int f = 0; f < 2; f++) begin
      e[f] = rf_err[f];
      m[f] = rf_err_mask[f];
    end
    par.error = "";
    par.check_events(e, rf_err_trap, m);
    if (par.error != "") fail(par.error);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset and register initialization (through the write ports; no micro-op in flight)
  // ---------------------------------------------------------------------------------------------
  task automatic check_idle_outputs(string when);
    for (int f = 0; f < 2; f++) if (rf_err[f].valid) fail({"rf_err_o valid ", when});
    for (int p = 0; p < NumAlus; p++) if (alu_issue[p].valid) fail({"alu_issue_o valid ", when});
    for (int a = 0; a < NumAgus; a++) if (mem_issue[a].valid) fail({"mem_issue_o valid ", when});
    for (int f = 0; f < 2; f++) if (fp_issue[f].valid) fail({"fp_issue_o valid ", when});
  endtask

  task automatic reset_and_init();
    int ni = 0;
    int nf = 0;
    int wf[$];
    int wp[$];
    @(negedge clk);
    check_fire();
    rst_n = 1'b0;
    idle_inputs();
    rf.cycle++;
    rf.h_squash[rf.cycle] = 1;
    rf.reset(rng, gen.live_target[0], gen.live_target[1]);
    par.reset();
    alu.clear();
    lsu.clear();
    fpu.clear();
    repeat (ResetCycles) begin
      @(negedge clk);
      check_fire();
      rf.cycle++;
      rf.h_squash[rf.cycle] = 1;
      check_idle_outputs("during reset");
    end
    @(negedge clk);
    check_fire();
    rst_n = 1'b1;
    rf.cycle++;
    rf.h_squash[rf.cycle] = 1;
    // Every register gets its initial value; integer register 0 is written too (and must
    // still read zero).
    while (ni < Cfg.int_pregs || nf < Cfg.fp_pregs) begin
      idle_inputs();
      for (int p = 0; p < NumAlus; p++) begin
        if (ni < Cfg.int_pregs) begin
          int_wr[p] = '{valid: 1'b1, fp: 1'b0, pdst: preg_t'(ni), data: rf.cur_init[0][ni]};
          ni++;
        end
      end
      for (int a = 0; a < NumAgus; a++) begin
        if (ni < Cfg.int_pregs) begin
          ld_res[a] = '{valid: 1'b1, fp: 1'b0, pdst: preg_t'(ni), data: rf.cur_init[0][ni]};
          ni++;
        end else if (nf < Cfg.fp_pregs) begin
          ld_res[a] = '{valid: 1'b1, fp: 1'b1, pdst: preg_t'(nf), data: rf.cur_init[1][nf]};
          nf++;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (nf < Cfg.fp_pregs) begin
          fpu_res[p] = '0;
          fpu_res[p].valid = 1'b1;
          fpu_res[p].fp = 1'b1;
          fpu_res[p].rd_valid = 1'b1;
          fpu_res[p].pdst = preg_t'(nf);
          fpu_res[p].data = rf.cur_init[1][nf];
          nf++;
        end
      end
      written_regs(wf, wp);
      par.plan_init(wf, wp);
      drive_injection();
      note_writes();
      @(negedge clk);
      check_fire();
      rf.cycle++;
      rf.h_squash[rf.cycle] = 1;
      check_idle_outputs("before any dispatch");
    end
    idle_inputs();
    par.disarm();
    sb.last_issue = rf.cycle;
    n_resets++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One cycle of traffic
  // ---------------------------------------------------------------------------------------------
  task automatic step(bit dispatch_on, bit flush_on);
    issue_t      ai  [2];
    issue_t      mi  [2];
    issue_t      fi  [2];
    int          free[3];
    bit          gv  [4];
    uop_t        gu  [4];
    br_update_t  bu;
    bit          fl;
    commit_lsu_t nxt;
    @(negedge clk);
    check_fire();
    rf.cycle++;
    // Issue outputs of this cycle
    for (int p = 0; p < 2; p++) begin
      ai[p] = '0;
      mi[p] = '0;
    end
    for (int p = 0; p < NumAlus; p++) ai[p] = alu_issue[p];
    for (int a = 0; a < NumAgus; a++) mi[a] = mem_issue[a];
    free = '{int'(int_iq_free), int'(mem_iq_free), int'(fp_iq_free)};
    // Branch resolution and flush of this cycle
    bu   = alu.resolve();
    fl   = flush_on && rng.range(0, 999) < flush_pm;
    if (bu.valid) n_resolve++;
    if (bu.valid && bu.mispredict) n_mispredict++;
    if (fl) n_flush++;
    fi[0] = fp_issue[0];
    fi[1] = fp_issue[1];
    sb.issue_cycle(ai, mi, fi, fpu.ready_hist, lsu.ready_hist);
    if (sb.error != "") fail(sb.error);
    check_events();
    sb.check_free(free);
    if (sb.error != "") fail(sb.error);
    // Dispatch (built before this cycle's kills, as rename would: the group may be squashed)
    gen.group(free, dispatch_on, gv, gu);
    rf.apply_squash(bu, fl);
    rf.h_squash[rf.cycle] = fl || (bu.valid && bu.mispredict);
    if (fl) begin
      frm = rm_e'(rng.range(0, 4));
      sb.frm = frm;
    end
    // Producers
    alu.step(ai);
    if (alu.error != "") fail(alu.error);
    lsu.step(mi);
    if (lsu.error != "") fail(lsu.error);
    fpu.step(fi);
    if (fpu.error != "") fail(fpu.error);
    // Select-rule history of this cycle
    // The head of this cycle is the one announced as next in the last cycle (commit registers
    // it); the model's head after this cycle's retirement is the next one.
    nxt = rf.head();
    commit.head_valid = commit.head_valid_next;
    commit.head_idx = commit.head_idx_next;
    commit.head_valid_next = nxt.head_valid;
    commit.head_idx_next = nxt.head_idx;
    commit.ld_count = 3'(rng.next());
    commit.st_valid = rng.chance(20);
    rf.h_head_valid[rf.cycle] = commit.head_valid;
    rf.h_head_idx[rf.cycle] = commit.head_idx;
    rf.h_div_busy[rf.cycle] = alu.div_busy;
    rf.h_div_wb_req[rf.cycle] = alu.div_wb_req;
    rf.h_muldiv_stall[rf.cycle] = alu.muldiv_stall;
    rf.h_cancel[rf.cycle] = lsu.ld_cancel[0].valid || lsu.ld_cancel[1].valid;
    // Drive
    for (int s = 0; s < DecodeWidth; s++) begin
      dis_valid[s] = gv[s];
      dis_uops[s]  = gu[s];
    end
    for (int p = 0; p < NumAlus; p++) begin
      int_wr[p] = alu.int_wr[p];
    end
    for (int a = 0; a < NumAgus; a++) begin
      ld_res[a] = lsu.ld_res[a];
      ld_wakeup[a] = lsu.ld_wakeup[a];
      ld_cancel[a] = lsu.ld_cancel[a];
      agu_ready[a] = lsu.agu_ready[a];
    end
    fpu_res[0] = fpu.fpu_res[0];
    fpu_res[1] = fpu.fpu_res[1];
    fpu_wakeup[0] = fpu.fpu_wakeup[0];
    fpu_wakeup[1] = fpu.fpu_wakeup[1];
    fma_wakeup = fpu.fma_wakeup;
    fpu_ready = fpu.fpu_ready;
    div_busy = alu.div_busy;
    div_wb_req = alu.div_wb_req;
    muldiv_wr = alu.muldiv_wr;
    muldiv_wakeup = alu.muldiv_wakeup;
    muldiv_stall = alu.muldiv_stall;
    br_update = bu;
    flush = fl;
    par.plan(dispatch_on);
    drive_injection();
    note_writes();
    // End of cycle
    rf.retire();
    rf.update_free();
    sb.check_watchdog();
    if (sb.error != "") fail(sb.error);
  endtask

  task automatic drain(int limit);
    int n = 0;
    while ((rf.pending[0].size() + rf.pending[1].size() + rf.pending[2].size() != 0 ||
            rf.rob.size() != 0) && n < limit) begin
      step(0, 0);
      n++;
    end
    if (n >= limit) begin
      string s = "";
      for (int q = 0; q < 3; q++)
      foreach (rf.pending[q][i]) if (i < 4) s = {s, "\n  ", rf.recs[rf.pending[q][i]].describe()};
      fail($sformatf(
           "%0d micro-ops never issued (lost), %0d in the ROB:%s",
           rf.pending[0].size() + rf.pending[1].size() + rf.pending[2].size(),
           rf.rob.size(),
           s
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------------------------
  function automatic string hist_str(int h[int]);
    string s = "";
    foreach (h[k]) s = {s, $sformatf(" %0d:%0d", k, h[k])};
    return s;
  endfunction

  task automatic report(string test);
    $display("issued: int %0d mem %0d fp %0d; dispatched %0d; max occupancy int %0d mem %0d fp %0d",
             sb.n_issued[0], sb.n_issued[1], sb.n_issued[2], rf.next_id, sb.max_occ[0],
             sb.max_occ[1], sb.max_occ[2]);
    $write("branches resolved %0d, mispredicted %0d; flushes %0d; resets %0d; ", n_resolve,
           n_mispredict, n_flush, n_resets);
    $display("load cancels %0d, replays %0d", lsu.n_cancels, lsu.n_replays);
    $write("dispatched in the producer's wakeup cycle %0d; same-group dependences %0d; ",
           sb.n_same_cycle_wake, sb.n_group_dep);
    $display("select-order checks %0d; memory select cycles checked %0d", sb.n_select_checks,
             sb.n_mem_select_checks);
    $display("divider: longest wait for the write slot %0d cycles", alu.div_wait_max);
    $display("back-to-back: dependent single-cycle selects, distance:count%s", hist_str(sb.b2b_hist
             ));
    $display("ALU to dependent load select, distance:count%s", hist_str(sb.alu_to_load));
    $display("load-to-use: load AG to consumer EX, cycles:count%s", hist_str(sb.ltu_hist));
    $display("FMA to dependent FMA: issue distance, cycles:count%s; operands bypassed %0d",
             hist_str(sb.fma_dep_hist), sb.n_fma_bypass);
    $write("register-file parity: injections fired int %0d fp %0d, dropped unfired %0d; ",
           par.n_fire[0], par.n_fire[1], par.n_no_fire);
    $display("events int %0d fp %0d, with a memory or FPU reader int %0d fp %0d", par.n_events[0],
             par.n_events[1], par.n_trap_events[0], par.n_trap_events[1]);
    $write("  trapping events: mask not zero %0d, two or more readers %0d (masks differ %0d), ",
           par.n_mask_nonzero, par.n_multi, par.n_multi_diff);
    $display("mask resolved in the RF cycle %0d", par.n_rf_resolve);
    $display(
        "  integer-queue readers with the exception %0d; data bits inverted %0d, undetected %0d",
        par.n_alu_exc, par.n_data_flip, par.n_undetected);
    $display("  flagged reads of memory and FPU micro-ops per read port:%s", par.trap_port_str());
    if (test == "chain") begin
      if (sb.b2b_hist.size() == 0 || sb.ltu_hist.size() == 0) fail("chain test measured nothing");
      foreach (sb.b2b_hist[k])
      if (k != 1) fail($sformatf("dependent ALU selects %0d cycles apart", k));
      foreach (sb.ltu_hist[k]) if (k != 3) fail($sformatf("load-to-use of %0d cycles", k));
      if (sb.fma_dep_hist.size() == 0) fail("chain test measured no FMA to dependent FMA");
      foreach (sb.fma_dep_hist[k])
      if (k != 4) fail($sformatf("FMA to dependent FMA issued %0d cycles apart (target 4)", k));
      $display("back-to-back dependent ALU issue: %0d pairs, all in consecutive cycles",
               sb.b2b_hist[1]);
      $display("load-to-use: %0d pairs, all 3 cycles", sb.ltu_hist[3]);
    end else begin
      if (sb.n_issued[0] == 0 || sb.n_issued[1] == 0 || sb.n_issued[2] == 0 || n_mispredict == 0 ||
          lsu.n_replays == 0 || sb.n_select_checks == 0 || sb.n_mem_select_checks == 0)
        fail("the random test did not reach every kind of traffic");
      // With injections: events of both files with memory or FPU readers, masks not zero, a
      // mask resolved in the RF cycle, integer-queue readers with the exception, undetected
      // double inversions; with sources biased to corrupt registers also two trapping
      // micro-ops of different masks in one event and a flag on every read port of memory and
      // FPU micro-ops.
      if (par.inj_pct != 0 && (par.n_trap_events[0] == 0 || par.n_trap_events[1] == 0 ||
                               par.n_mask_nonzero == 0 || par.n_rf_resolve == 0 ||
                               par.n_alu_exc == 0 || par.n_undetected == 0 ||
                               (gen.hot_pct != 0 && (par.n_multi_diff == 0 ||
                                                     !par.every_trap_port()))))
        fail("the random test did not reach every kind of register-file parity event");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin
    int    seed;
    int    cycles;
    int    with_reset;
    int    miss;
    int    mp;
    string test;
    int    reset_at;
    int    inj;
    int    br;
    int    hot;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("reset=%d", with_reset)) with_reset = 1;
    if (!$value$plusargs("miss=%d", miss)) miss = 20;
    if (!$value$plusargs("flush=%d", flush_pm)) flush_pm = 3;
    if (!$value$plusargs("mispredict=%d", mp)) mp = 15;
    tcfg.decode_width = Cfg.decode_width;
    tcfg.retire_width = Cfg.retire_width;
    tcfg.rob_entries = Cfg.rob_entries;
    tcfg.int_pregs = Cfg.int_pregs;
    tcfg.fp_pregs = Cfg.fp_pregs;
    tcfg.checkpoints = Cfg.checkpoints;
    tcfg.iq_size = '{Cfg.int_iq_entries, Cfg.mem_iq_entries, Cfg.fp_iq_entries};
    tcfg.num_alus = Cfg.num_alus;
    tcfg.num_agus = Cfg.num_agus;
    rng = new(longint'(seed));
    rf = new(tcfg);
    par = new(rf, tcfg, longint'(seed));
    if ($value$plusargs("rf_inj=%d", inj)) par.inj_pct = inj;
    gen = new(rf, par, rng, tcfg);
    alu = new(rf, rng);
    lsu = new(rf, rng);
    fpu = new(rf, rng);
    sb = new(rf, par, tcfg);
    gen.mispredict_pct = mp;
    if ($value$plusargs("branch=%d", br)) gen.branch_pct = br;
    if ($value$plusargs("rf_hot=%d", hot)) gen.hot_pct = hot;
    lsu.miss_pct = miss;
    frm = rm_e'(rng.range(0, 4));
    sb.frm = frm;
    idle_inputs();
    rst_n = 1'b0;  // from time 0: the state is random until reset
    reset_and_init();
    if (test == "chain") begin
      gen.chain_mode = 1;
      lsu.miss_pct   = 0;
      lsu.busy_pct   = 0;
      fpu.ready_pct  = 100;
      for (int i = 0; i < cycles / 2; i++) step(1, 0);
      drain(2000);
      gen.chain_loads = 1;
      gen.chain_prev  = -1;
      for (int i = 0; i < cycles / 2; i++) step(1, 0);
      drain(2000);
      gen.chain_loads = 0;
      gen.chain_fma   = 1;
      gen.chain_prev  = -1;
      for (int i = 0; i < cycles / 2; i++) step(1, 0);
      drain(2000);
    end else begin
      reset_at = (with_reset != 0) ? int'(rng.range(cycles / 3, 2 * cycles / 3)) : -1;
      for (int i = 0; i < cycles; i++) begin
        if (i == reset_at) reset_and_init();
        step(1, 1);
      end
      drain(4000);
    end
    report(test);
    $display("PASS");
    $finish;
  end

endmodule
