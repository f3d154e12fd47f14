// Unit test of the commit unit (elm_commit with elm_rob, elm_csr, elm_trap, elm_csr_counters and
// elm_csr_pmp) against the reference model of cm_tb_pkg, written from doc/units/commit.rst,
// doc/registers.rst and the privileged specification. The configuration is the parameter Cfg
// (Application by default; the top tb_elm_commit_mgmt sets Management).
//
// Each cycle the generator drives dispatch, completions, branch resolution, the head CSR access,
// interrupt lines, sq_drained_i, time and events; the outputs are sampled before the clock edge
// and the model checks every one of them (retire_o, lsu_o, rob_tail_o, rob_free_o, csr_rsp_o,
// flush_o, redirect_o, ic_invalidate_o, dc_clean_o, sfence_o, mmu_ctrl_o, frm_o, fp_enabled_o,
// wfi_o, trace_o) and advances. A run: reset (random initial state), a throughput phase of
// independent single-cycle operations (retire_width per cycle must be measured), the init
// sequence (reset values, then every register without one is written), random traffic, a reset
// in the middle of traffic, the same again, and a final drain. The RTL's assertions run (--assert).
//
// Plusargs: +seed=N, +cycles=N (default 100000), +reset_at=N (0: none; default a random cycle),
// +cpl_pct, +exc_pct, +mis_pct, +csr_w, +sys_w, +irq_pm, +stall_pm, +irq_race=0 (no illegal CSR
// write in a cycle after which an interrupt can be taken; doc/known_issues.rst; 2: such writes
// made on purpose), +watchdog=N
// (cycles without retirement or flush), +cover=N (0: no cover counter required, 1: the common
// ones (default), 2: also each interrupt and exception cause, the interrupt held by a store and
// a counter read enabled in S but not in U),
// +verbose=1 (a line per cycle). Pass: the last line is PASS; the first mismatch stops with
// $fatal.
module tb_elm_commit #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_cfg_pkg::*;
  import elm_mmu_pkg::*;
  import elm_commit_pkg::*;
  import cm_tb_pkg::*;

  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned TputSkip = 40;  // cycles of a throughput phase before the window
  localparam int unsigned TputWindow = 300;  // cycles measured

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  xlen_t                             hart_id;
  logic        [    DecodeWidth-1:0] dis_valid;
  uop_t        [    DecodeWidth-1:0] dis_uops;
  rob_idx_t                          rob_tail;
  logic        [      RobIdxWidth:0] rob_free;
  complete_t   [        NumAlus-1:0] int_cpl;
  complete_t   [        NumAgus-1:0] mem_cpl;
  fpu_result_t [                1:0] fpu_res;
  br_update_t                        br_update;
  csr_req_t                          csr_req;
  csr_rsp_t                          csr_rsp;
  csr_req_t                          safe_csr_req;
  logic                              hw_err_ack;
  logic                              wfi;
  retire_map_t [    RetireWidth-1:0] retire;
  commit_lsu_t                       lsu;
  logic                              sq_drained;
  logic                              dc_clean;
  logic                              flush;
  redirect_t                         redirect;
  logic                              ic_invalidate;
  mmu_ctrl_t                         mmu_ctrl;
  logic                              mmu_flush;
  sfence_req_t                       sfence;
  rm_e                               frm;
  logic                              fp_enabled;
  logic        [       NumLines-1:0] lines;
  logic                              bus_err;
  xlen_t                             time_v;
  logic        [NumHpmExtEvents-1:0] hpm_event;
  trace_t      [    RetireWidth-1:0] trace;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hart_id_i      (hart_id),
      .dis_valid_i    (dis_valid),
      .dis_uops_i     (dis_uops),
      .rob_tail_o     (rob_tail),
      .rob_free_o     (rob_free),
      .int_cpl_i      (int_cpl),
      .mem_cpl_i      (mem_cpl),
      .fpu_res_i      (fpu_res),
      .br_update_i    (br_update),
      .csr_req_i      (csr_req),
      .csr_rsp_o      (csr_rsp),
      .sfence_ops_i   ('0),
      .safe_csr_req_o (safe_csr_req),
      .safe_csr_view_i('0),
      .hw_err_i       (1'b0),
      .hw_err_tval_i  ('0),
      .hw_err_ack_o   (hw_err_ack),
      .halt_i         (1'b0),
      .wfi_o          (wfi),
      .retire_o       (retire),
      .lsu_o          (lsu),
      .sq_drained_i   (sq_drained),
      .dc_clean_o     (dc_clean),
      .dev_start_i    (1'b0),
      .flush_o        (flush),
      .redirect_o     (redirect),
      .ic_invalidate_o(ic_invalidate),
      .mmu_ctrl_o     (mmu_ctrl),
      .mmu_flush_o    (mmu_flush),
      .sfence_o       (sfence),
      .frm_o          (frm),
      .fp_enabled_o   (fp_enabled),
      .irq_m_ext_i    (lines[LnMExt]),
      .irq_m_timer_i  (lines[LnMTimer]),
      .irq_m_soft_i   (lines[LnMSoft]),
      .irq_s_ext_i    (lines[LnSExt]),
      .irq_s_timer_i  (lines[LnSTimer]),
      .irq_s_soft_i   (lines[LnSSoft]),
      .bus_err_irq_i  (bus_err),
      .time_i         (time_v),
      .hpm_event_i    (hpm_event),
      .trace_o        (trace)
  );

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  cm_tb_csr csr_model;
  cm_tb_ref rf;
  cm_tb_gen gen;
  elm_tb_rng rng;
  cyc_in_t in;
  cyc_out_t o;
  longint unsigned seed;
  int unsigned num_cycles;
  int unsigned reset_at;
  int unsigned watchdog;
  int unsigned require_cover;
  int unsigned knob;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned n_resets;
  int unsigned tail_before;
  // throughput phases
  int unsigned tput_cycle;
  int unsigned tput_sum;
  int unsigned tput_phases;
  bit tput_done;
  string cfg_name;

  function automatic void drive(cyc_in_t i);
    dis_valid = i.dis_valid[DecodeWidth-1:0];
    for (int k = 0; k < DecodeWidth; k++) dis_uops[k] = i.dis[k];
    for (int k = 0; k < NumAlus; k++) int_cpl[k] = i.int_cpl[k];
    for (int k = 0; k < NumAgus; k++) mem_cpl[k] = i.mem_cpl[k];
    fpu_res = i.fpu;
    br_update = i.br;
    csr_req = i.csr;
    lines = i.lines;
    bus_err = i.bus_err;
    time_v = i.time_v;
    sq_drained = i.sq_drained;
    hpm_event = i.hpm;
  endfunction

  function automatic void sample (ref cyc_out_t s);
    s.retire = '0;
    s.trace  = '0;
    for (int k = 0; k < RetireWidth; k++) begin
      s.retire[k] = retire[k];
      s.trace[k]  = trace[k];
    end
    s.lsu = lsu;
    s.tail = rob_tail;
    s.free = int'(rob_free);
    s.csr_rsp = csr_rsp;
    s.flush = flush;
    s.redirect = redirect;
    s.ic_inval = ic_invalidate;
    s.dc_clean = dc_clean;
    s.mmu = mmu_ctrl;
    s.sfence = sfence;
    s.frm = frm;
    s.fp_en = fp_enabled;
    s.hw_err_ack = hw_err_ack;
    s.safe_req = safe_csr_req;
    s.wfi = wfi;
  endfunction

  // A counter that must be nonzero at the end of the run when require_cover reaches its level
  // (1: every test, 2: the long tests: each cause and the rare interrupt cases).
  function automatic int unsigned cover_count(string name, int unsigned n, int unsigned level);
    if (n == 0 && require_cover < level)
      $display("commit bench: cover %-28s %0d (not required)", name, n);
    else $display("commit bench: cover %-28s %0d", name, n);
    return (n == 0 && require_cover >= level) ? 1 : 0;
  endfunction

  task automatic do_reset(int unsigned hold);
    rst_n = 1'b0;
    repeat (hold) @(posedge clk);
    #1 rst_n = 1'b1;
    rf.reset();
    gen.reset();
    tput_cycle = 0;
    tput_sum   = 0;
    tput_done  = 0;
  endtask

  initial begin
    int unsigned missing;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed ^ 64'h5bd1_e995);
    num_cycles = 100000;
    void'($value$plusargs("cycles=%d", num_cycles));
    reset_at = num_cycles / 3 + rng.range(0, num_cycles / 3);
    void'($value$plusargs("reset_at=%d", reset_at));
    watchdog = 5000;
    void'($value$plusargs("watchdog=%d", watchdog));
    require_cover = 1;
    void'($value$plusargs("cover=%d", require_cover));
    hart_id = rng.next();
    csr_model = new(hart_id);
    rf = new(Cfg, csr_model);
    gen = new(Cfg, rf, seed);
    if ($value$plusargs("verbose=%d", knob)) rf.verbose = knob != 0;
    if ($value$plusargs("cpl_pct=%d", knob)) gen.cpl_pct = knob;
    if ($value$plusargs("exc_pct=%d", knob)) gen.exc_pct = knob;
    if ($value$plusargs("mis_pct=%d", knob)) gen.mis_pct = knob;
    if ($value$plusargs("csr_w=%d", knob)) gen.csr_w = knob;
    if ($value$plusargs("sys_w=%d", knob)) gen.sys_w = knob;
    if ($value$plusargs("irq_pm=%d", knob)) gen.irq_pm = knob;
    if ($value$plusargs("stall_pm=%d", knob)) gen.stall_pm = knob;
    if ($value$plusargs("irq_race=%d", knob)) gen.irq_race = 2'(knob);
    if (RetireWidth == 4) cfg_name = "Application";
    else cfg_name = "Management";
    $display("commit bench: %s configuration, seed %0d, %0d cycles, reset at %0d", cfg_name, seed,
             num_cycles, reset_at);

    drive(gen.zero_in);
    n_resets = 0;
    tput_phases = 0;
    cycle = 0;
    last_progress = 0;
    @(posedge clk);
    do_reset(3);
    forever begin
      // ---- reset in the middle of traffic: asserted between two edges ----
      if (reset_at != 0 && cycle == longint'(reset_at)) begin
        #(1 + rng.range(0, 2));
        do_reset(rng.range(1, 3));
        n_resets++;
      end else if (cycle != 0) begin
        @(posedge clk);
        #1;
      end
      cycle++;
      if (cycle > longint'(num_cycles)) gen.mode = cm_tb_gen::ModeDrain;
      gen.make(in);
      drive(in);
      #2;
      sample (o);
      tail_before = rf.tail;
      rf.step(in, o);
      gen.after_step(tail_before, rf.n_dis_last != 0);

      // ---- throughput phase: retire_width per cycle on independent completed operations ----
      if (gen.mode == cm_tb_gen::ModeTput && !tput_done) begin
        tput_cycle++;
        // measured on the design's retire_o (the model has checked it against its own count)
        if (tput_cycle > TputSkip && tput_cycle <= TputSkip + TputWindow) begin
          for (int k = 0; k < RetireWidth; k++) tput_sum += int'(o.retire[k].valid);
        end
        if (tput_cycle == TputSkip + TputWindow) begin
          tput_done = 1;
          tput_phases++;
          $display("commit bench: retire throughput %0.3f per cycle over %0d cycles (target %0d)",
                   real'(tput_sum) / real'(TputWindow), TputWindow, RetireWidth);
          if (tput_sum != RetireWidth * TputWindow)
            rf.fail($sformatf(
                    "retire throughput %0.3f per cycle, target %0d",
                    real'(tput_sum) / real'(TputWindow),
                    RetireWidth
                    ));
        end
      end

      // ---- watchdog ----
      if (rf.n_ret != 0 || rf.exp_flush) last_progress = cycle;
      if (rf.count != 0 && cycle - last_progress > longint'(watchdog))
        rf.fail($sformatf(
                "watchdog: nothing retired or flushed for %0d cycles (head %s)",
                watchdog,
                rf.describe(
                    rf.head
                )
                ));
      if (gen.mode == cm_tb_gen::ModeDrain &&
          (rf.count == 0 || cycle > longint'(num_cycles) + 3000))
        break;
    end
    if (rf.count != 0) rf.fail("the final drain did not empty the ROB");

    $display("commit bench: %0d cycles, %0d retired, %0d traps (%0d irq, %0d exc, %0d to S)",
             cycle, rf.n_retired, rf.n_traps, rf.n_irqs, rf.n_excs, rf.n_to_s);
    $display(
        "commit bench: %0d CSR accesses (%0d illegal), %0d dispatched, %0d ignored dispatch cycles",
        gen.n_csr_issued, rf.n_csr_illegal, gen.n_dispatched, gen.n_junk);
    missing = 0;
    missing += cover_count("throughput phases", tput_phases, 1);
    missing += cover_count("resets under traffic", n_resets, 1);
    missing += cover_count("ROB full cycles", rf.n_full_cycles, 1);
    missing += cover_count("head wraps", rf.n_wraps, 1);
    missing += cover_count("full-width retire groups", rf.n_width_groups, 1);
    missing += cover_count("groups cut at a second store", rf.n_store_stops, 1);
    missing += cover_count("mispredicts", rf.n_mispredicts, 1);
    missing += cover_count("killed exception completions", rf.n_pend_dropped, 1);
    missing += cover_count("older exception won", rf.n_exc_older_wins, 1);
    missing += cover_count("interrupts", rf.n_irqs, 1);
    missing += cover_count("exceptions", rf.n_excs, 1);
    missing += cover_count("traps to S", rf.n_to_s, 1);
    missing += cover_count("MRET", rf.n_mret, 1);
    missing += cover_count("SRET", rf.n_sret, 1);
    missing += cover_count("WFI", rf.n_wfi, 1);
    missing += cover_count("FENCE.I", rf.n_fencei, 1);
    missing += cover_count("SFENCE.VMA", rf.n_sfence, 1);
    missing += cover_count("refetch", rf.n_refetch, 1);
    missing += cover_count("flushing CSR writes", rf.n_csr_flush, 1);
    missing += cover_count("CSR retired without flush", rf.n_csr_noflush, 1);
    missing += cover_count("illegal CSR accesses", rf.n_csr_illegal, 1);
    missing += cover_count("interrupt held by a store", rf.n_irq_store_held, 2);
    missing += cover_count("counter read gated in S", rf.n_cnt_s_trap, 1);
    missing += cover_count("counter read gated in U only", rf.n_cnt_u_trap, 2);
    missing += cover_count("counter read enabled below M", rf.n_cnt_low_ok, 1);
    missing += cover_count("cycles in U", rf.n_priv_cycles[PrivU], 1);
    missing += cover_count("cycles in S", rf.n_priv_cycles[PrivS], 1);
    missing += cover_count("cycles in M", rf.n_priv_cycles[PrivM], 1);
    foreach (rf.n_irq_cause[c]) begin
      if (c inside {1, 3, 5, 7, 9, 11, 16})
        missing += cover_count($sformatf("interrupt cause %0d", c), rf.n_irq_cause[c], 2);
    end
    foreach (rf.n_exc_cause[c]) begin
      if (c inside {1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 13, 15})
        missing += cover_count($sformatf("exception cause %0d", c), rf.n_exc_cause[c], 2);
    end
    if (missing != 0) begin
      $display("tb: FAIL: %0d cover counters are zero", missing);
      $fatal(1, "tb: commit unit test failed");
    end
    $display("PASS");
    $finish;
  end
endmodule
