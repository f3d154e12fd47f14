// Unit test of elm_fpu against Berkeley SoftFloat (elm_fpu_tb_pkg). Drives the two FP issue
// ports (0: FMA pipe; 1: misc pipe and divide/square root) as the FP issue queue does (a pipe is
// selected when its ready bit was 1 two cycles before the micro-op arrives); in the random
// phases an FP operand is taken, at random, through the operand bypass (fp_byp) from the FMA
// result of that cycle, four cycles after its producer's issue, with junk on rs*_data. Directed
// vectors first, then random operations of every kind in both
// formats and all rounding modes: at full rate, with random gaps, with divides and square roots
// overlapping the other pipes, with random branch kills, mask clears and flushes, and with a
// reset in the middle of traffic, from a random initial state (+verilator+rand+reset+2).
// Every result is checked bit for bit (data, flags, destination, port, cycle, wakeup).
// Plusargs: +seed=N (stimulus seed), +cycles=N (random-phase length).
// Prints the results checked per operation and PASS last, or stops at the first mismatch.
module tb_elm_fpu;

  import elm_pkg::*;
  import elm_cfg_pkg::*;
  import elm_fpu_tb_pkg::*;

  localparam elm_cfg_t Cfg = ElmCfgApp;
  localparam int unsigned NumCheckpoints = Cfg.checkpoints;
  localparam int unsigned NumTags = 128;  // rob_idx values used by the testbench
  localparam int unsigned ResetCycles = 3;  // length of the reset pulses
  localparam int unsigned DrainCycles = 200;  // cycles allowed to empty the FPU at the end
  localparam int unsigned MiscStallLimit = 64;  // cycles ready_o.misc may stay low
  localparam int unsigned DivStallLimit = 200;  // cycles ready_o.divsqrt may stay low
  localparam int FmaBypassDist = 4;  // FMA issue to a dependent's issue through the bypass
  // Operation kinds by name: FMA pipe 7 x 2 formats, FDIV/FSQRT 2 x 2, FSGNJ* FMIN FMAX FEQ FLT
  // FLE FCLASS 9 x 2, FCVT.S.D/D.S 2, FCVT to and from integers 8 + 8, FMV 2 + 2.
  localparam int unsigned NumOpKinds = 58;

  // Phases of the test.
  typedef enum int {
    PhaseDirected,
    PhaseFullRate,   // issue whenever a pipe is ready, no kills
    PhaseGaps,       // random issue rate, kills and flushes, reset in the middle
    PhaseFullKills,  // issue whenever a pipe is ready, kills and flushes
    PhaseDrain
  } phase_e;

  // ---------------------------------------------------------------------------------------------
  // Clock, DUT
  // ---------------------------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  issue_t      [1:0] issue;
  fpu_ready_t        ready;
  fpu_result_t [1:0] res;
  wakeup_t     [1:0] wakeup;
  wakeup_t           fma_wakeup;
  br_update_t        br_update;
  logic              flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_fpu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (issue),
      .ready_o     (ready),
      .res_o       (res),
      .wakeup_o    (wakeup),
      .fma_wakeup_o(fma_wakeup),
      .br_update_i (br_update),
      .flush_i     (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------------------------
  elm_fpu_tb_gen gen;
  elm_fpu_tb_ref ref_model;
  elm_fpu_tb_sb sb;
  elm_fpu_tb_directed dir;

  longint unsigned cycle;  // cycles since the first reset release
  phase_e phase;
  int unsigned seed;
  int unsigned num_cycles;
  fpu_ready_t ready_q1;  // ready_o one cycle ago
  fpu_ready_t ready_q2;  // ready_o two cycles ago: the pipes selectable now
  logic [NumCheckpoints-1:0] br_active;  // checkpoints of unresolved branches
  int last_freed_tag;  // checkpoint resolved most recently, -1 if none
  int unsigned issue_pct;  // issue probability in PhaseGaps
  int unsigned misc_stall;
  int unsigned div_stall;
  int dir_idx;
  longint unsigned issued[3];  // micro-ops issued per pipe
  longint unsigned phase_cycles[5];  // by phase_e
  longint unsigned full_rate_ops;  // micro-ops issued in PhaseFullRate
  elm_fpu_tb_op fma_hist[longint];  // FMA-pipe micro-op issued in a cycle
  longint unsigned num_bypassed;  // operands taken through the FMA result bypass
  longint unsigned num_dual;  // cycles with a micro-op on both issue ports

  // Whole-test watchdog in clock cycles from time 0 (the test needs about 1.1 x num_cycles).
  longint unsigned clock_count;
  initial begin
    clock_count = 0;
    forever begin
      @(posedge clk);
      clock_count++;
      if (clock_count > 64'd10000 + 64'd2 * 64'(num_cycles)) begin
        $fatal(1, "watchdog: test did not finish (cycle %0d)", cycle);
      end
    end
  end

  function automatic int unsigned num_cycles_default();
    int unsigned n;
    if (!$value$plusargs("cycles=%d", n)) n = 200000;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------------------------
  // Random bits for every field of the issue port (the upper bits of the last word are unused).
  function automatic issue_t junk_issue();
    // verilator lint_off UNUSEDSIGNAL
    logic [(($bits(issue_t) + 31) / 32) * 32 - 1:0] bits;
    // verilator lint_on UNUSEDSIGNAL
    for (int i = 0; i < $bits(bits) / 32; i++) bits[i*32+:32] = $urandom();
    return issue_t'(bits[$bits(issue_t)-1:0]);
  endfunction

  // The issue port for one micro-op: unrelated fields random, the FPU's fields from o.
  function automatic issue_t make_issue(elm_fpu_tb_op o, logic [2:0] byp);
    issue_t is = junk_issue();
    is.valid = 1'b1;
    is.uop.iq = IqFp;
    is.uop.fu = FuFpu;
    is.uop.exc_valid = 1'b0;
    is.uop.fp_op = o.op;
    is.uop.fp_fmt = o.fmt;
    is.uop.fp_int_fmt = o.int_fmt;
    is.uop.rm = ($urandom_range(1, 0) == 1) ? RmDyn : rm_e'(o.rm);  // encoded; issue.rm rules
    is.uop.rd_type = o.rd_type;
    is.uop.pdst = o.pdst;
    is.uop.rob_idx = o.rob_idx;
    is.uop.br_mask = o.br_mask;
    is.uop.rs1_type = (o.op == FpCvtIF || o.op == FpMvXF) ? RegInt : RegFp;
    is.uop.rs2_type = RegFp;
    is.uop.rs3_type = (op_pipe(o.op) == PipeFma) ? RegFp : RegNone;
    is.rs1_data = o.a;
    is.rs2_data = o.b;
    is.rs3_data = o.c;
    is.rm = rm_e'(o.rm);
    // A bypassed operand comes from the FPU's port-0 result: rs*_data is junk.
    is.fp_byp = byp;
    if (byp[0]) is.rs1_data = {$urandom(), $urandom()};
    if (byp[1]) is.rs2_data = {$urandom(), $urandom()};
    if (byp[2]) is.rs3_data = {$urandom(), $urandom()};
    return is;
  endfunction

  function automatic bit kills_on();
    return phase == PhaseGaps || phase == PhaseFullKills;
  endfunction

  // Branch resolution and flush of this cycle; new checkpoints become active. A freed
  // checkpoint is mostly reallocated soon (as rename does), so that a micro-op whose bit was
  // cleared meets a later mispredict of the reused checkpoint while it is still in flight.
  function automatic void make_branch(output br_update_t upd, output logic fl,
                                      output int resolved_tag);
    int t;
    upd = '0;
    upd.rob_idx = rob_idx_t'($urandom());
    upd.lq_idx = lq_idx_t'($urandom());
    upd.sq_idx = sq_idx_t'($urandom());
    fl = 1'b0;
    resolved_tag = -1;
    if (!kills_on()) return;
    if ($urandom_range(99, 0) < 25) begin
      t = (last_freed_tag >= 0 && $urandom_range(99, 0) < 70) ? last_freed_tag :
          $urandom_range(NumCheckpoints - 1, 0);
      br_active[t] = 1'b1;
    end
    if ($urandom_range(999, 0) < 3) begin
      fl = 1'b1;
      return;
    end
    if ($urandom_range(99, 0) < 15) begin
      t = $urandom_range(NumCheckpoints - 1, 0);
      // Mostly a branch that micro-ops depend on; now and then one that none has.
      if (br_active[t] || $urandom_range(99, 0) < 10) begin
        upd.valid = 1'b1;
        upd.mispredict = $urandom_range(99, 0) < 35;
        upd.br_tag = br_tag_t'(t);
        resolved_tag = br_active[t] ? t : -1;
      end
    end
  endfunction

  // FMA-pipe micro-op whose result is on res_o[0] in this cycle and survives its kills, or
  // null: the source of the operand bypass.
  function automatic elm_fpu_tb_op bypass_source(br_update_t upd, logic fl);
    elm_fpu_tb_op pr;
    if (fl || !fma_hist.exists(longint'(cycle) - FmaBypassDist)) return null;
    pr = fma_hist[longint'(cycle)-FmaBypassDist];
    if (!sb.inflight.exists(int'(pr.rob_idx)) || sb.inflight[int'(pr.rob_idx)] != pr) return null;
    if (br_killed(pr.br_mask, upd) || pr.rd_type != RegFp) return null;
    return pr;
  endfunction

  // Micro-op of this cycle for issue port p, or null; byp: its operands taken from the bypass.
  function automatic elm_fpu_tb_op make_op(int p, br_update_t upd, logic fl,
                                           output logic [2:0] byp);
    elm_fpu_tb_op o;
    elm_fpu_tb_op pr;
    bit [2:0] allowed;
    byp = '0;
    allowed = '0;
    if (p == 0) allowed[PipeFma] = ready_q2.fma;
    else begin
      allowed[PipeMisc] = ready_q2.misc;
      allowed[PipeDiv]  = ready_q2.divsqrt;
    end
    if (allowed == 3'b000) return null;
    unique case (phase)
      PhaseDirected: begin
        if (dir_idx >= dir.vecs.size()) return null;
        o = dir.vecs[dir_idx].copy_stimulus();
        if (!allowed[op_pipe(o.op)]) return null;
        dir_idx++;
      end
      PhaseGaps: begin
        if ($urandom_range(99, 0) >= issue_pct) return null;
        o = gen.next(allowed);
      end
      PhaseFullRate, PhaseFullKills: o = gen.next(allowed);
      default: return null;
    endcase
    if (!sb.alloc_tag(o)) return null;
    for (int i = 0; i < NumCheckpoints; i++)
    o.br_mask[i] = br_active[i] && ($urandom_range(1, 0) == 1);
    // Operand bypass from the FMA result of this cycle (FP operands only).
    pr = (phase == PhaseDirected) ? null : bypass_source(upd, fl);
    if (pr != null) begin
      if (!(o.op inside {FpCvtIF, FpMvXF}) && $urandom_range(99, 0) < 30) begin
        byp[0] = 1'b1;
        o.a = pr.exp_data;
      end
      if ($urandom_range(99, 0) < 20) begin
        byp[1] = 1'b1;
        o.b = pr.exp_data;
      end
      if (op_pipe(o.op) == PipeFma && $urandom_range(99, 0) < 20) begin
        byp[2] = 1'b1;
        o.c = pr.exp_data;
      end
    end
    ref_model.predict(o);
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive at the falling edge, check just before the next rising edge
  // ---------------------------------------------------------------------------------------------
  task automatic run_cycle();
    elm_fpu_tb_op       o;
    br_update_t         upd;
    logic               fl;
    int                 resolved_tag;
    logic         [2:0] byp;
    @(negedge clk);
    make_branch(upd, fl, resolved_tag);
    if (fl) br_active = '0;
    else if (resolved_tag >= 0) begin
      br_active[resolved_tag] = 1'b0;
      last_freed_tag = resolved_tag;
    end
    br_update = upd;
    flush = fl;
    for (int p = 0; p < 2; p++) begin
      o = make_op(p, upd, fl, byp);
      if (o != null) begin
        issue[p] = make_issue(o, byp);
        sb.add(o, longint'(cycle));
        issued[op_pipe(o.op)]++;
        num_bypassed += longint'($countones(byp));
        if (p == 0) fma_hist[longint'(cycle)] = o;
        if (phase == PhaseFullRate) full_rate_ops++;
        if (p == 1 && issue[0].valid) num_dual++;
      end else begin
        issue[p] = ($urandom_range(1, 0) == 1) ? junk_issue() : '0;
        issue[p].valid = 1'b0;
      end
    end
    if (fma_hist.exists(longint'(cycle) - 8)) fma_hist.delete(longint'(cycle) - 8);
    #4;
    sb.kill(upd, fl);
    for (int p = 0; p < 2; p++) void'(sb.check_result(p, res[p], longint'(cycle)));
    for (int p = 0; p < 2; p++) sb.check_wakeup(p, wakeup[p], longint'(cycle));
    check_fma_wakeup();
    sb.clear(upd);
    sb.check_deadlines(longint'(cycle));
    check_ready();
    ready_q2 = ready_q1;
    ready_q1 = ready;
    phase_cycles[int'(phase)]++;
    cycle++;
  endtask

  // Early FMA wakeup: in the cycle after an FMA-pipe issue, for its destination, unless killed.
  function automatic void check_fma_wakeup();
    elm_fpu_tb_op pr = null;
    if (fma_hist.exists(longint'(cycle) - 1)) pr = fma_hist[longint'(cycle)-1];
    if (pr != null && !(sb.inflight.exists(
            int'(pr.rob_idx)
        ) && sb.inflight[int'(pr.rob_idx)] == pr))
      pr = null;
    if (pr != null && pr.rd_type != RegNone) begin
      if (fma_wakeup.valid !== 1'b1 || fma_wakeup.fp !== 1'b1 || fma_wakeup.pdst !== pr.pdst)
        $fatal(
            1,
            "cycle %0d: fma_wakeup_o valid %b pdst %0d, expected pdst %0d",
            cycle,
            fma_wakeup.valid,
            fma_wakeup.pdst,
            pr.pdst
        );
    end else if (fma_wakeup.valid !== 1'b0) begin
      $fatal(1, "cycle %0d: unexpected fma_wakeup_o (pdst %0d)", cycle, fma_wakeup.pdst);
    end
  endfunction

  // Ready bits: FMA always ready; misc and divide/square root never stuck.
  function automatic void check_ready();
    if (ready.fma !== 1'b1)
      $fatal(1, "cycle %0d: ready_o.fma is %b, specified always 1", cycle, ready.fma);
    // A divide/square root selected in one cycle is not visible to the FPU in the next, so
    // the ready bit must not be 1 twice in a row (two would be selected).
    if (ready.divsqrt === 1'b1 && ready_q1.divsqrt === 1'b1) begin
      $fatal(1, "cycle %0d: ready_o.divsqrt is 1 in two consecutive cycles", cycle);
    end
    misc_stall = (ready.misc === 1'b1) ? 0 : misc_stall + 1;
    div_stall  = (ready.divsqrt === 1'b1) ? 0 : div_stall + 1;
    if (misc_stall > MiscStallLimit)
      $fatal(1, "cycle %0d: ready_o.misc low for %0d cycles", cycle, misc_stall);
    if (div_stall > DivStallLimit)
      $fatal(1, "cycle %0d: ready_o.divsqrt low for %0d cycles", cycle, div_stall);
  endfunction

  // Asynchronous reset for ResetCycles cycles: outputs must be idle, everything in flight is
  // dropped. Asserted and released at a falling edge.
  task automatic run_reset();
    @(negedge clk);
    rst_n = 1'b0;
    issue = '0;
    br_update = '0;
    flush = 1'b0;
    sb.reset();
    fma_hist.delete();
    br_active = '0;
    ready_q1  = '0;
    ready_q2  = '0;
    for (int i = 0; i < ResetCycles; i++) begin
      #4;
      if (res[0].valid || res[1].valid || wakeup[0].valid || wakeup[1].valid) begin
        $fatal(1, "cycle %0d: result or wakeup valid during reset", cycle);
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    misc_stall = 0;
    div_stall = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------------
  initial begin
    num_cycles = num_cycles_default();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("fpu_tb: seed %0d, %0d random cycles", seed, num_cycles);
    rst_n = 1'b0;
    issue = '0;
    br_update = '0;
    flush = 1'b0;
    cycle = 0;
    dir_idx = 0;
    br_active = '0;
    last_freed_tag = -1;
    issue_pct = 50;
    misc_stall = 0;
    div_stall = 0;
    full_rate_ops = 0;
    num_bypassed = 0;
    num_dual = 0;
    ready_q1 = '0;
    ready_q2 = '0;
    foreach (issued[i]) issued[i] = 0;
    foreach (phase_cycles[i]) phase_cycles[i] = 0;
    gen = new();
    ref_model = new();
    sb = new(NumTags);
    dir = new();
    dir.build();
    dir.check_model(ref_model, gen, 20000);
    phase = PhaseDirected;
    run_reset();

    // Directed vectors, then the random phases.
    while (dir_idx < dir.vecs.size()) run_cycle();
    phase = PhaseFullRate;
    for (int i = 0; i < num_cycles / 4; i++) run_cycle();
    phase = PhaseGaps;
    for (int i = 0; i < num_cycles / 3; i++) begin
      if (i % 100 == 0) issue_pct = $urandom_range(90, 10);
      if (i == num_cycles / 6) run_reset();  // reset in the middle of traffic
      run_cycle();
    end
    phase = PhaseFullKills;
    for (int i = 0; i < num_cycles - num_cycles / 4 - num_cycles / 3; i++) begin
      if (i == num_cycles / 6) run_reset();  // again, with every pipe busy
      run_cycle();
    end
    phase = PhaseDrain;
    for (int i = 0; i < DrainCycles && sb.num_inflight() > 0; i++) run_cycle();
    if (sb.num_inflight() != 0)
      $fatal(1, "%0d micro-ops still in flight after draining", sb.num_inflight());
    // A few idle cycles: nothing may come out of an empty FPU.
    for (int i = 0; i < 8; i++) run_cycle();

    sb.report();
    $display(
        "fpu_tb: issued FMA %0d, misc %0d, divide/sqrt %0d; full-rate phase: %0d in %0d cycles",
        issued[PipeFma], issued[PipeMisc], issued[PipeDiv], full_rate_ops,
        phase_cycles[int'(PhaseFullRate)]);
    $display("fpu_tb: SoftFloat NaN results checked canonical: %0d", ref_model.nan_results);
    $display("fpu_tb: operands through the FMA result bypass %0d; cycles with two issues %0d",
             num_bypassed, num_dual);
    if (num_bypassed == 0 || num_dual == 0)
      $fatal(1, "the operand bypass or dual issue was never exercised");
    if (sb.checked.num() != NumOpKinds) begin
      $fatal(1, "only %0d of the %0d operation kinds were checked", sb.checked.num(), NumOpKinds);
    end
    $display("PASS");
    $finish;
  end

endmodule : tb_elm_fpu
