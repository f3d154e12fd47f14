// Unit test of the load-store unit (elm_lsu) against the reference memory and the models of
// lsu_tb_pkg, written from doc/units/lsu.rst, dcache.rst, mmu.rst, commit.rst and issue.rst.
// The configuration is the parameter Cfg (Application by default; the top tb_elm_lsu_mgmt sets
// Management). The models stand for rename and commit (lsu_tb_core), the memory issue queue
// (lsu_tb_issue), the data micro-TLB (lsu_tb_tlb), the D-cache lookup ports and MSHRs
// (lsu_tb_dcache) and the device port (lsu_tb_dev).
//
// Each cycle, at the falling clock edge, the models drive this cycle's inputs (commit and
// flush, branch resolution, dispatch, issue, micro-TLB and D-cache answers to earlier lookups,
// device responses, snoop invalidations); one time unit later the LSU's outputs of the cycle
// are sampled and handed to the models and checks (lookups, kills, results, wakeups, cancels,
// completions, device requests, tails and free counts). Reset comes at time 0 from a random
// initial state (+verilator+rand+reset+2) and again under traffic (+resets=N).
//
// Plusargs: +test=random|fwd|viol|dev|fence|amo|snoop|ecc, +seed=N, +cycles=N, +resets=N,
// +mispredict=PCT, +irq=PERMILLE, +snoops=PERMILLE, +extwr=PERMILLE (writes of another agent),
// +conflict=PCT, +lat=N (longest refill), +tlb_evict=PERMILLE, +fencei=PERMILLE, +misal=PCT,
// +dev=PCT, +amo=PCT, +trace (a line per dispatch, retirement, flush, drain and cycle).
// Pass: the last line is PASS; the first failed check stops the test with $fatal.
module tb_elm_lsu #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
  import lsu_tb_pkg::*;

  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned WatchdogCycles = 4000;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                                            clk;
  logic                                            rst_n;
  logic            [DecodeWidth-1:0]               dis_valid;
  uop_t            [DecodeWidth-1:0]               dis_uops;
  lq_idx_t                                         lq_tail;
  sq_idx_t                                         sq_tail;
  logic            [   LqIdxWidth:0]               lq_free;
  logic            [   SqIdxWidth:0]               sq_free;
  issue_t          [    NumAgus-1:0]               mem_issue;
  logic            [    NumAgus-1:0]               agu_ready;
  load_result_t    [    NumAgus-1:0]               ld_res;
  wakeup_t         [    NumAgus-1:0]               ld_wakeup;
  wakeup_t         [    NumAgus-1:0]               ld_cancel;
  complete_t       [    NumAgus-1:0]               mem_cpl;
  br_update_t                                      br_update;
  logic                                            flush;
  commit_lsu_t                                     commit;
  logic                                            clean_req;
  logic                                            sq_drained;
  tlb_lookup_req_t [    NumAgus-1:0]               dtlb_req;
  logic            [    NumAgus-1:0]               dtlb_kill;
  tlb_lookup_rsp_t [    NumAgus-1:0]               dtlb_rsp;
  tlb_status_t                                     dtlb_status;
  logic            [    NumAgus-1:0]               dtlb_wait;
  dc_req_t         [    NumAgus-1:0]               dc_req;
  logic            [    NumAgus-1:0][TagWidth-1:0] dc_ppn;
  logic            [    NumAgus-1:0]               dc_kill;
  dc_rsp_t         [    NumAgus-1:0]               dc_rsp;
  dc_status_t                                      dc_status;
  logic                                            dc_clean_req;
  logic                                            dc_clean_done;
  logic                                            amo_win_req;
  logic                                            amo_win_gnt;
  logic                                            win_allow;
  logic                                            walker_hold;
  dc_dev_req_t                                     dev_req;
  logic                                            dev_ready;
  dc_dev_rsp_t                                     dev_rsp;
  dc_snoop_inv_t                                   snoop_inv;
  logic                                            ev_viol;
  logic                                            ev_snoop;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The window grant is combinational in the cycle of the request (doc/units/dcache.rst,
  // "Line holds"): granted while no snoop is open or the window is already open.
  assign amo_win_gnt = amo_win_req && win_allow;

  elm_lsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dis_valid_i    (dis_valid),
      .dis_uops_i     (dis_uops),
      .lq_tail_o      (lq_tail),
      .sq_tail_o      (sq_tail),
      .lq_free_o      (lq_free),
      .sq_free_o      (sq_free),
      .mem_issue_i    (mem_issue),
      .agu_ready_o    (agu_ready),
      .ld_res_o       (ld_res),
      .ld_wakeup_o    (ld_wakeup),
      .ld_cancel_o    (ld_cancel),
      .mem_cpl_o      (mem_cpl),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .commit_i       (commit),
      .clean_req_i    (clean_req),
      .sq_drained_o   (sq_drained),
      .dtlb_req_o     (dtlb_req),
      .dtlb_kill_o    (dtlb_kill),
      .dtlb_rsp_i     (dtlb_rsp),
      .dtlb_status_i  (dtlb_status),
      .dtlb_wait_o    (dtlb_wait),
      .dc_req_o       (dc_req),
      .dc_ppn_o       (dc_ppn),
      .dc_kill_o      (dc_kill),
      .dc_rsp_i       (dc_rsp),
      .dc_status_i    (dc_status),
      .dc_clean_req_o (dc_clean_req),
      .dc_clean_done_i(dc_clean_done),
      .amo_win_req_o  (amo_win_req),
      .amo_win_gnt_i  (amo_win_gnt),
      .walker_hold_o  (walker_hold),
      .dev_req_o      (dev_req),
      .dev_ready_i    (dev_ready),
      .dev_rsp_i      (dev_rsp),
      .snoop_inv_i    (snoop_inv),
      .ad_lock_valid_i(1'b0),
      .ad_lock_line_i ('0),
      .ev_viol_o      (ev_viol),
      .ev_snoop_o     (ev_snoop)
  );

  // ---------------------------------------------------------------------------------------------
  // Testbench objects
  // ---------------------------------------------------------------------------------------------
  tb_cfg_t tcfg;
  elm_tb_rng rng;
  lsu_tb_prog prog;
  lsu_tb_core core;
  lsu_tb_issue iss;
  lsu_tb_tlb tlb;
  lsu_tb_dcache dc;
  lsu_tb_dev dev;
  lsu_tb_mem img;
  int cyc;
  int last_retire;
  int last_retired;
  int n_resets;
  int n_ev_viol;
  int n_ev_snoop;
  int n_wakeups;
  int n_cancels;
  bit clean_done_q;  // dc_clean_done_i of the next cycle
  wakeup_t wake_hist[3][MaxPipes];  // ld_wakeup_o of the last cycles (index cycle % 3)

  task automatic fail(string msg);
    $display("cycle %0d: %s", cyc, msg);
    $fatal(1, "tb_elm_lsu: mismatch");
  endtask

  function automatic void idle_inputs();
    dis_valid = '0;
    dis_uops = '0;
    mem_issue = '0;
    br_update = '0;
    flush = 1'b0;
    commit = '0;
    clean_req = 1'b0;
    dtlb_rsp = '0;
    dtlb_status = '0;
    dtlb_status.slot_free = 1'b1;
    dc_rsp = '0;
    dc_status = '0;
    dc_clean_done = 1'b0;
    win_allow = 1'b0;
    dev_ready = 1'b0;
    dev_rsp = '0;
    snoop_inv = '0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset: every model starts again; the program continues at its oldest unretired instruction
  // and the reference memory becomes the D-cache image (committed stores that had not drained
  // are lost with the LSU's state, as in any reset).
  // ---------------------------------------------------------------------------------------------
  task automatic reset_and_init();
    int restart;
    restart = (core.rob.size() != 0) ? core.rob[0].pcidx : core.next_pc;
    if (core.rob.size() != 0 && core.rob[0].pcidx < 0) restart = core.next_pc;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    cyc += ResetCycles + 1;
    core.cycle = cyc;
    dc.cycle   = cyc;
    core.reset_state();
    core.next_pc = restart;
    iss.clear();
    tlb.clear();
    dc.clear();
    dev.clear();
    core.refm.copy(dc.img);
    for (int h = 0; h < 3; h++) for (int p = 0; p < MaxPipes; p++) wake_hist[h][p] = '0;
    clean_done_q = 0;
    last_retire  = cyc;
    n_resets++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------------
  task automatic step(bit dispatch_on);
    commit_lsu_t                                cm;
    bit                                         fl;
    br_update_t                                 bu;
    logic        [MaxWidthTb-1:0]               dv;
    uop_t                                       du     [MaxWidthTb];
    lsu_tb_rec                                  mem_new[         $];
    issue_t                                     mi     [  MaxPipes];
    dc_req_t                                    rq     [  MaxPipes];
    logic        [  MaxPipes-1:0][TagWidth-1:0] pp;
    logic        [  MaxPipes-1:0]               kl;
    logic        [  MaxPipes-1:0]               ar;
    dc_dev_rsp_t                                drsp;
    @(negedge clk);
    cyc++;
    core.cycle = cyc;
    dc.cycle   = cyc;
    // ---- Inputs of this cycle -------------------------------------------------------------
    core.begin_cycle();
    core.commit(cm, fl);
    bu = '0;
    if (!fl) bu = core.resolve();
    dv = '0;
    for (int s = 0; s < MaxWidthTb; s++) du[s] = '0;
    if (!fl && !(bu.valid && bu.mispredict) && dispatch_on) begin
      core.dispatch(iss.room(), bu, dv, du, mem_new);
      foreach (mem_new[i]) iss.add(mem_new[i]);
    end
    core.end_commit();
    cm.head_valid = core.head_valid;
    cm.head_idx = rob_idx_t'(core.head_idx);
    cm.head_valid_next = core.head_valid_next;
    cm.head_idx_next = rob_idx_t'(core.head_idx_next);
    iss.drive(mi);
    tlb.respond(cyc);
    dc.respond();
    dev_ready = dev.ready(cyc);
    drsp = dev.respond(cyc);
    if (drsp.valid) core.dev_response(drsp);
    for (int s = 0; s < DecodeWidth; s++) begin
      dis_valid[s] = dv[s];
      dis_uops[s]  = du[s];
    end
    for (int p = 0; p < NumAgus; p++) begin
      mem_issue[p] = mi[p];
      dtlb_rsp[p]  = tlb.rsp[p];
      dc_rsp[p]    = dc.rsp[p];
    end
    dtlb_status = tlb.status();
    dc_status = dc.status();
    br_update = bu;
    flush = fl;
    commit = cm;
    clean_req = core.clean_req;
    dc_clean_done = clean_done_q;
    dev_rsp = drsp;
    snoop_inv = dc.snoop(amo_win_req);
    win_allow = dc.win_allow();
    // ---- Outputs of this cycle ------------------------------------------------------------
    #1;
    for (int p = 0; p < MaxPipes; p++) begin
      rq[p] = '0;
      pp[p] = '0;
      kl[p] = 1'b0;
      ar[p] = 1'b0;
    end
    for (int p = 0; p < NumAgus; p++) begin
      rq[p] = dc_req[p];
      pp[p] = dc_ppn[p];
      kl[p] = dc_kill[p];
      ar[p] = agu_ready[p];
    end
    iss.select(ar);
    for (int p = 0; p < NumAgus; p++) kl[p] = dtlb_kill[p];
    tlb.commit(kl, cyc);
    for (int p = 0; p < NumAgus; p++) tlb.req[p] = dtlb_req[p];
    for (int p = 0; p < NumAgus; p++) kl[p] = dc_kill[p];
    dc.sample(rq, pp, kl);
    if (dc_clean_req && (dc_req[0].valid || dc_req[NumAgus-1].valid))
      fail("D-cache lookup while the clean sweep is requested (the pipes must be empty)");
    clean_done_q = dc.clean(dc_clean_req);
    if (clean_req && sq_drained && !dc_clean_done)
      fail("sq_drained_o high under FENCE.I before the D-cache's clean sweep is done");
    if (sq_drained && !clean_req && core.cst_at_start != 0)
      fail($sformatf("sq_drained_o high with %0d committed stores not written", core.cst_at_start));
    core.sq_drained_seen = sq_drained && clean_req;  // under the clean request only
    for (int p = 0; p < NumAgus; p++) begin
      wakeup_t w2;
      w2 = wake_hist[(cyc+1)%3][p];  // the wakeup of two cycles ago
      if (ld_res[p].valid && ld_cancel[p].valid)
        fail($sformatf("pipe %0d: ld_res_o and ld_cancel_o in one cycle", p));
      if (ld_res[p].valid && !(w2.valid && w2.pdst == ld_res[p].pdst))
        fail($sformatf(
             "pipe %0d: load result of p%0d without its wakeup two cycles before", p, ld_res[p].pdst
             ));
      if (ld_cancel[p].valid && !(w2.valid && w2.pdst == ld_cancel[p].pdst))
        fail($sformatf(
             "pipe %0d: cancel of p%0d without its wakeup two cycles before", p, ld_cancel[p].pdst
             ));
      if (ld_wakeup[p].valid) begin
        void'(core.live(int'(ld_wakeup[p].pdst), $sformatf("wakeup on pipe %0d", p)));
        n_wakeups++;
      end
      if (ld_cancel[p].valid) n_cancels++;
      wake_hist[cyc%3][p] = ld_wakeup[p];
      if (ld_res[p].valid) core.load_result(ld_res[p], p);
      if (mem_cpl[p].valid) core.completion(mem_cpl[p], p);
    end
    if (dev_req.valid && !dev_ready) fail("dev_req_o raised while dev_ready_i is low");
    // While the head sequencer performs an LR, SC or AMO the walker port sends no lookup
    // (doc/units/dcache.rst, "Line holds"): the LR and SC passes and the AMO window request
    // come with walker_hold_o.
    for (int p = 0; p < NumAgus; p++)
      if (dc_req[p].valid && (dc_req[p].op == DcOpLr || dc_req[p].op == DcOpSc) && !walker_hold)
        fail($sformatf("pipe %0d: %s lookup without walker_hold_o", p, dc_req[p].op.name()));
    if (amo_win_req && !walker_hold) fail("AMO window request without walker_hold_o");
    if (dev_req.valid && dev_ready) begin
      core.dev_access(dev_req);
      dev.accept(dev_req, cyc);
    end
    core.check_outputs(int'(lq_free), int'(sq_free), int'(lq_tail), int'(sq_tail));
    if (ev_viol) n_ev_viol++;
    if (ev_snoop) n_ev_snoop++;
    dc.tick(amo_win_req, amo_win_gnt);
    tlb.tick(cyc);
    iss.end_cycle();
    if (core.error != "") fail(core.error);
    if (core.n_retired != last_retired) begin
      last_retired = core.n_retired;
      last_retire  = cyc;
    end
    if (cyc - last_retire > WatchdogCycles) begin
      string s;
      s = (core.rob.size() != 0) ? core.rob[0].describe() : "ROB empty";
      fail($sformatf("no instruction retired for %0d cycles; head %s", WatchdogCycles, s));
    end
  endtask

  // Run without dispatch until every instance has retired and every committed store is
  // written, then compare the D-cache image with the reference memory.
  task automatic drain_and_check();
    int n;
    core.irq_pm = 0;
    n = 0;
    while ((core.rob.size() != 0 || core.cst.size() != 0) && n < 20000) begin
      step(0);
      n++;
    end
    if (core.rob.size() != 0 || core.cst.size() != 0)
      fail($sformatf(
           "not drained: %0d in the ROB, %0d committed stores", core.rob.size(), core.cst.size()));
    repeat (4) step(0);
    dc.clear();
    foreach (core.refm.mem[a])
      if (dc.img.rd(a) != core.refm.mem[a])
        fail($sformatf("final image byte %h = %h, reference %h", a, dc.img.rd(a), core.refm.mem[a]
             ));
    foreach (dc.img.mem[a])
      if (dc.img.mem[a] != core.refm.rd(a))
        fail($sformatf("final image byte %h = %h, reference %h", a, dc.img.mem[a], core.refm.rd(a)
             ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Report: counts of what the test did; each test requires its cases to have happened
  // ---------------------------------------------------------------------------------------------
  task automatic report(string test);
    $display(
        "retired %0d (loads %0d, stores %0d, fences %0d, AMOs %0d, LR %0d, SC %0d ok %0d failed)",
        core.n_retired, core.n_loads, core.n_stores, core.n_fence, core.n_amo, core.n_lr,
        core.n_sc_ok, core.n_sc_fail);
    $display("device loads %0d, device stores %0d (errors %0d); crossing accesses %0d; FENCE.I %0d",
             core.n_dev_ld, core.n_dev_st, dev.n_err, core.n_cross, core.n_fencei);
    $write("flushes %0d (refetch %0d, exceptions %0d, interrupts %0d); ", core.n_flush,
           core.n_refetch, core.n_exc, core.n_irq);
    $display("mispredicts %0d; wrong-path instances %0d; resets %0d", core.n_mispredict,
             core.n_wrong, n_resets);
    $display("refetch marks %0d; ev_viol_o %0d; ev_snoop_o %0d; forwarded loads %0d", core.n_marks,
             n_ev_viol, n_ev_snoop, core.n_fwd);
    $display("writes of another agent %0d; loads of its line checked %0d", dc.n_ext,
             core.n_snp_checked);
    $display("ecc_err or poisoned answers %0d; hardware-error exceptions %0d, poisoned %0d",
             dc.n_ecc, core.n_hwerr, core.n_poison);
    $write("D-cache: hits %0d, misses %0d, merges %0d, no MSHR %0d, conflicts %0d, ", dc.n_hit,
           dc.n_miss, dc.n_merge, dc.n_nomshr, dc.n_conflict);
    $display("chunk hits %0d, writes %0d, kills %0d, snoops %0d, clean sweeps %0d", dc.n_chunk_hit,
             dc.n_writes, dc.n_kill, dc.n_snoop, dc.n_clean);
    $write("micro-TLB: misses %0d, full %0d, need-head %0d, faults %0d; ", tlb.n_miss, tlb.n_full,
           tlb.n_needhead, tlb.n_fault);
    $display("drains %0d; head-sequencer writes %0d; wakeups %0d, cancels %0d", core.n_drains,
             core.n_hd_writes, n_wakeups, n_cancels);
    if (core.n_loads == 0 || core.n_retired < 200) fail("the test retired too little");
    case (test)
      "fwd": if (core.n_fwd == 0) fail("no load took bytes from a store not yet written");
      "viol": if (core.n_marks == 0 || n_ev_viol == 0) fail("no ordering violation was marked");
      "dev":
      if (core.n_dev_ld == 0 || core.n_dev_st == 0 || dev.n_err == 0)
        fail("the device test made no device load, store or error");
      "fence": if (core.n_fence == 0) fail("no FENCE retired");
      "ecc":
      if (core.n_hwerr == 0 || core.n_poison == 0)
        fail("the ecc test took no hardware-error or no poisoned-line exception");
      "snoop":
      if (dc.n_ext == 0 || core.n_snp_checked == 0 || n_ev_snoop == 0)
        fail("the snoop test had no write of another agent, no checked load or no mark");
      "amo":
      if (core.n_amo == 0 || core.n_lr == 0 || core.n_sc_ok == 0 || core.n_sc_fail == 0)
        fail("the AMO test did not reach every AMO, LR and SC outcome");
      default:
      if (core.n_stores == 0 || core.n_drains == 0 || core.n_mispredict == 0 || dc.n_miss == 0)
        fail("the random test did not reach every kind of traffic");
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin
    int    seed;
    int    cycles;
    int    resets;
    int    v;
    string test;
    int    reset_at[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    tcfg.decode_width = Cfg.decode_width;
    tcfg.retire_width = Cfg.retire_width;
    tcfg.rob_entries = Cfg.rob_entries;
    tcfg.checkpoints = Cfg.checkpoints;
    tcfg.num_agus = Cfg.num_agus;
    tcfg.lq_entries = Cfg.lq_entries;
    tcfg.sq_entries = Cfg.sq_entries;
    tcfg.mshr_entries = Cfg.mshr_entries;
    tcfg.mem_iq_entries = Cfg.mem_iq_entries;
    rng = new(longint'(seed));
    prog = new(rng, test);
    core = new(tcfg, rng, prog, rng.next());
    iss = new(tcfg, rng, core);
    tlb = new(rng, NumAgus);
    img = new(core.refm.salt);
    dc = new(rng, core, img, NumAgus, Cfg.mshr_entries);
    dev = new(rng);
    if ($value$plusargs("mispredict=%d", v)) prog.mispredict_pct = v;
    if ($value$plusargs("misal=%d", v)) prog.misal_pct = v;
    if ($value$plusargs("dev=%d", v)) prog.dev_pct = v;
    if ($value$plusargs("amo=%d", v)) prog.amo_pct = v;
    if ($value$plusargs("fencei=%d", v)) prog.fencei_pct = v;
    if ($value$plusargs("irq=%d", v)) core.irq_pm = v;
    core.trace = $test$plusargs("trace");
    if ($value$plusargs("snoops=%d", v)) dc.snoop_pm = v;
    if ($value$plusargs("extwr=%d", v)) dc.ext_pm = v;
    dc.ecc_on   = (test == "ecc");
    core.ecc_on = dc.ecc_on;
    if ($value$plusargs("conflict=%d", v)) dc.conflict_pct = v;
    if ($value$plusargs("lat=%d", v)) dc.lat_max = v;
    if ($value$plusargs("tlb_evict=%d", v)) tlb.evict_pm = v;
    $display("tb_elm_lsu: %0d address pipes, LQ %0d, SQ %0d, test %s, seed %0d", NumAgus,
             Cfg.lq_entries, Cfg.sq_entries, test, seed);
    for (int r = 0; r < resets; r++) reset_at.push_back(int'(rng.range(cycles / 8, cycles - 100)));
    cyc = 0;
    idle_inputs();
    rst_n = 1'b0;  // from time 0: the state is random until reset
    reset_and_init();
    for (int i = 0; i < cycles; i++) begin
      foreach (reset_at[r]) if (reset_at[r] == i) reset_and_init();
      step(1);
    end
    drain_and_check();
    report(test);
    $display("PASS");
    $finish;
  end

endmodule
