// Unit test of the rename unit (elm_rename with its maps, free lists and checkpoints) against
// the reference rename model of rn_tb_pkg, written from doc/units/decode_rename.rst. The
// configuration is the parameter Cfg (Application by default; the top tb_elm_rename_mgmt sets
// Management).
//
// Each cycle the generator offers a decode group, the back-end model drives tails, free counts,
// branch resolution, retirement and flush, the model predicts dec_ready_o, dis_valid_o and
// dis_uops_o, and the scoreboard compares them; the model's register conservation is checked
// every cycle. Every few thousand cycles (+sweep_every) the back end drains and the generator
// then fills one free list (integer or FP, in turn) with retirement stopped until rename stalls
// on it: since registers are allocated in ascending order and every pdst is compared, this
// shows that the design's free list holds exactly the model's registers. A reset is asserted
// asynchronously in the middle of traffic (+reset_at); the run ends with a drain.
//
// Plusargs: +seed=N, +cycles=N (default 20000), +reset_at=N (0: none; default a random cycle),
// +res_pct, +mis_pct, +flush_pm (per mille), +tight_pct, +br_w (branch weight), +dep_pct,
// +sweep_every=N (0: none), +watchdog=N (cycles without progress), +cover=0 (do not require
// every cover item). Pass: the last line is PASS; the first mismatch stops with $fatal.
module tb_elm_rename #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_cfg_pkg::*;
  import rn_tb_pkg::*;

  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  // reset assertion times after the driving edge: before the next rising edge or after it
  localparam int unsigned ResetDelays[7] = '{6, 7, 8, 9, 12, 13, 14};

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic        [DecodeWidth-1:0] dec_valid;
  uop_t        [DecodeWidth-1:0] dec_uops;
  logic                          dec_ready;
  logic        [DecodeWidth-1:0] dis_valid;
  uop_t        [DecodeWidth-1:0] dis_uops;
  rob_idx_t                      rob_tail;
  logic        [  RobIdxWidth:0] rob_free;
  logic        [            4:0] int_iq_free;
  logic        [            4:0] mem_iq_free;
  logic        [            4:0] fp_iq_free;
  lq_idx_t                       lq_tail;
  sq_idx_t                       sq_tail;
  logic        [   LqIdxWidth:0] lq_free;
  logic        [   SqIdxWidth:0] sq_free;
  br_update_t                    br_update;
  retire_map_t [RetireWidth-1:0] retire;
  logic                          flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_rename #(
      .Cfg(Cfg)
  ) u_rename (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .dec_valid_i  (dec_valid),
      .dec_uops_i   (dec_uops),
      .dec_ready_o  (dec_ready),
      .dis_valid_o  (dis_valid),
      .dis_uops_o   (dis_uops),
      .rob_tail_i   (rob_tail),
      .rob_free_i   (rob_free),
      .int_iq_free_i(int_iq_free),
      .mem_iq_free_i(mem_iq_free),
      .fp_iq_free_i (fp_iq_free),
      .lq_tail_i    (lq_tail),
      .sq_tail_i    (sq_tail),
      .lq_free_i    (lq_free),
      .sq_free_i    (sq_free),
      .br_update_i  (br_update),
      .retire_i     (retire),
      .flush_i      (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    RunTraffic,  // random traffic
    RunDrain,    // no new groups; the back end empties
    RunFill,     // one file's destinations only, no retirement, until rename stalls on them
    RunFinal     // final drain
  } run_e;

  rn_tb_gen gen;
  rn_tb_ref rf;
  rn_tb_backend be;
  rn_tb_scoreboard sb;
  rn_tb_rng rng;
  cyc_in_t in;
  cyc_out_t o;
  longint unsigned seed;
  int unsigned num_cycles;
  int unsigned reset_at;
  int unsigned sweep_every;
  int unsigned watchdog;
  int unsigned require_cover;
  int unsigned knob;
  run_e run;
  int unsigned run_cycles;
  bit sweep_fp;
  int unsigned stall_cycles;
  int unsigned n_resets;
  bit reset_seen;  // a reset was asserted since the loop last looked
  int unsigned n_sweep_int;
  int unsigned n_sweep_fp;
  longint unsigned cycle;
  longint unsigned last_progress;
  string msg;
  string hist[$];  // the last cycles, for the failure context
  logic [MaxWidth-1:0] dis_valid_w;  // dispatch outputs widened to MaxWidth slots
  uop_t [MaxWidth-1:0] dis_uops_w;

  // Drive the DUT from the cycle's inputs.
  task automatic drive_inputs(cyc_in_t c);
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      dec_valid[s] = c.dec.valid[s];
      dec_uops[s]  = c.dec.uops[s];
    end
    for (int unsigned k = 0; k < RetireWidth; k++) retire[k] = c.ret[k];
    br_update = c.br;
    flush = c.flush;
    rob_tail = rob_idx_t'(c.rob_tail);
    rob_free = (RobIdxWidth + 1)'(c.rob_free);
    int_iq_free = 5'(c.int_iq_free);
    mem_iq_free = 5'(c.mem_iq_free);
    fp_iq_free = 5'(c.fp_iq_free);
    lq_tail = lq_idx_t'(c.lq_tail);
    sq_tail = sq_idx_t'(c.sq_tail);
    lq_free = (LqIdxWidth + 1)'(c.lq_free);
    sq_free = (SqIdxWidth + 1)'(c.sq_free);
  endtask

  function automatic string cycle_str();
    string s = $sformatf(
        "cycle %0d: flush=%0d br=%0d/%0d/tag%0d ret=",
        cycle,
        in.flush,
        in.br.valid,
        in.br.mispredict,
        in.br.br_tag
    );
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      if (in.ret[k].valid)
        s = {
          s,
          $sformatf(
              "[%s%0d p%0d s%0d]",
              rtype_str(
                  in.ret[k].rd_type
              ),
              in.ret[k].rd,
              in.ret[k].pdst,
              in.ret[k].stale_pdst
          )
        };
    end
    s = {
      s,
      $sformatf(
          " rob t%0d f%0d iq %0d/%0d/%0d lq t%0d f%0d sq t%0d f%0d dec_valid=%b",
          in.rob_tail,
          in.rob_free,
          in.int_iq_free,
          in.mem_iq_free,
          in.fp_iq_free,
          in.lq_tail,
          in.lq_free,
          in.sq_tail,
          in.sq_free,
          in.dec.valid
      )
    };
    for (int unsigned s2 = 0; s2 < DecodeWidth; s2++)
    if (in.dec.valid[s2]) s = {s, "\n    dec ", uop_str(in.dec.uops[s2])};
    return s;
  endfunction

  function automatic void fail(string what);
    string ctx = "";
    foreach (hist[i]) ctx = {ctx, "\n  ", hist[i]};
    $fatal(1, "rename tb FAIL seed=%0d cycle=%0d cfg=%0d-wide: %s\n  %s, back-end phase %s%s%s",
           seed, cycle, DecodeWidth, what, rf.state_str(), be.phase, "\n  last cycles:", ctx);
  endfunction

  // Asynchronous reset in the middle of a cycle, held for a few cycles.
  task automatic mid_reset(int unsigned delay, int unsigned hold);
    // verilator lint_off ZERODLY
    #(delay) rst_n = 1'b0;  // the delay is a random point of the cycle, never zero
    // verilator lint_on ZERODLY
    reset_seen = 1'b1;
    repeat (hold) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  initial begin : main
    seed = 1;
    num_cycles = 20000;
    sweep_every = 3000;
    watchdog = 3000;
    require_cover = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", num_cycles));
    void'($value$plusargs("sweep_every=%d", sweep_every));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("cover=%d", require_cover));
    rng = new(seed ^ 64'h7462_0000);
    reset_at = num_cycles / 3 + rng.below(num_cycles / 3 + 1);
    void'($value$plusargs("reset_at=%d", reset_at));
    gen = new(seed, DecodeWidth);
    rf  = new(Cfg);
    be  = new(seed, Cfg);
    sb  = new(DecodeWidth);
    if ($value$plusargs("res_pct=%d", knob)) be.base_res_pct = knob;
    if ($value$plusargs("mis_pct=%d", knob)) be.base_mis_pct = knob;
    if ($value$plusargs("flush_pm=%d", knob)) be.base_flush_pm = knob;
    if ($value$plusargs("tight_pct=%d", knob)) be.base_tight_pct = knob;
    if ($value$plusargs("br_w=%d", knob)) begin
      gen.weight[KBr]   = knob;
      gen.weight[KJal]  = (knob + 1) / 2;
      gen.weight[KJalr] = (knob + 1) / 2;
    end
    if ($value$plusargs("dep_pct=%d", knob)) gen.dep_pct = knob;
    be.new_phase();
    $display("rename tb: seed=%0d cycles=%0d reset_at=%0d", seed, num_cycles, reset_at);
    $display("rename tb: width=%0d int/fp pregs=%0d/%0d checkpoints=%0d rob=%0d lq=%0d sq=%0d",
             DecodeWidth, Cfg.int_pregs, Cfg.fp_pregs, Cfg.checkpoints, Cfg.rob_entries,
             Cfg.lq_entries, Cfg.sq_entries);

    run = RunTraffic;
    run_cycles = 0;
    sweep_fp = 1'b0;
    stall_cycles = 0;
    n_resets = 0;
    reset_seen = 1'b0;
    n_sweep_int = 0;
    n_sweep_fp = 0;
    last_progress = 0;
    in = '{default: 0};
    in.dec = gen.offer();
    rst_n = 1'b0;
    drive_inputs(in);
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    for (cycle = 0;; cycle++) begin
      @(negedge clk);
      // ---- reset in the middle of traffic ----
      if (reset_at != 0 && cycle == 64'(reset_at)) begin
        fork
          mid_reset(ResetDelays[rng.below(7)], rng.range(1, 3));
        join_none
        n_resets++;
      end
      // a reset (possibly a pulse between two sampling points) restarts every model
      if (!rst_n || reset_seen) begin
        rf.reset();
        be.reset();
        gen.reset();
        sb.reset();
        reset_seen = 1'b0;
      end
      if (!rst_n) begin
        // in reset: random inputs, nothing may be dispatched
        be.drive(in);
        in.dec = gen.make_group();
        drive_inputs(in);
        #1;
        if (dis_valid !== '0) fail($sformatf("dis_valid_o=%b during reset", dis_valid));
        last_progress = cycle;
        continue;
      end

      // ---- drain / fill sequencing ----
      unique case (run)
        RunTraffic: begin
          run_cycles++;
          if (cycle >= 64'(num_cycles)) run = RunFinal;
          else if (sweep_every != 0 && run_cycles >= sweep_every) run = RunDrain;
        end
        RunDrain: begin
          if (rf.inflight.size() == 0 && gen.cur.valid == 0) begin
            run = RunFill;
            stall_cycles = 0;
            run_cycles = 0;
          end
        end
        RunFill: begin
          run_cycles++;
          if (stall_cycles >= 3 || run_cycles > 600) begin
            if (stall_cycles >= 3) begin
              if (sweep_fp) n_sweep_fp++;
              else n_sweep_int++;
            end
            sweep_fp = !sweep_fp;
            run = RunTraffic;
            run_cycles = 0;
          end
        end
        default: ;
      endcase
      gen.mode = (run == RunTraffic) ? rn_tb_gen::GenNormal :
                 (run == RunFill) ? (sweep_fp ? rn_tb_gen::GenSweepFp : rn_tb_gen::GenSweepInt) :
                 rn_tb_gen::GenStop;
      gen.valid_pct = (run == RunFill) ? 100 : 85;
      be.mode = (run == RunTraffic) ? rn_tb_backend::BeNormal :
                (run == RunFill) ? rn_tb_backend::BeFill : rn_tb_backend::BeDrain;
      if (run == RunFinal && rf.inflight.size() == 0 && gen.cur.valid == 0) break;

      // ---- one cycle ----
      be.drive(in);
      in.dec = gen.offer();
      drive_inputs(in);
      #1;
      rf.step(in, be.ret_ops, o);
      if (rf.err != "") fail({"testbench inconsistency: ", rf.err});
      hist.push_back(cycle_str());
      if (hist.size() > 4) void'(hist.pop_front());
      dis_valid_w = '0;
      dis_uops_w  = '0;
      for (int unsigned s = 0; s < DecodeWidth; s++) begin
        dis_valid_w[s] = dis_valid[s];
        dis_uops_w[s]  = dis_uops[s];
      end
      msg = sb.check(o, dec_ready, dis_valid_w, dis_uops_w);
      if (msg != "") fail(msg);
      msg = sb.track(in, dec_ready, dis_valid_w, dis_uops_w);
      if (msg != "") fail(msg);
      msg = rf.conservation();
      if (msg != "") fail({"model conservation: ", msg});
      sb.sample(o);
      sb.count("resolve_cycle_after_dispatch", be.res_valid && be.res_early);
      if (run == RunFill) begin
        if ((sweep_fp ? o.fp_empty : o.int_empty) && !o.fire) stall_cycles++;
        else stall_cycles = 0;
      end
      be.update(in, rf.dis_ops);
      gen.update(o.fire, in.flush || (in.br.valid && in.br.mispredict));
      // ---- watchdog: work pending but nothing dispatched or retired ----
      if (dis_valid != 0 || be.ret_ops.size() != 0 ||
          (rf.inflight.size() == 0 && gen.cur.valid == 0))
        last_progress = cycle;
      if (cycle - last_progress > 64'(watchdog))
        fail($sformatf("watchdog: no progress for %0d cycles", watchdog));
      if (cycle > 4 * longint'(num_cycles) + 20000) fail("watchdog: test does not end");
    end

    if (sb.accepted.size() != 0) fail("micro-ops taken by rename were never dispatched");
    msg = rf.conservation();
    if (msg != "") fail({"model conservation at the end: ", msg});
    $display("rename tb: retired %0d, mispredicts %0d, correct resolutions %0d, flushes %0d",
             be.n_retired, be.n_mis, be.n_cor, be.n_flush);
    $display("rename tb: resets in traffic %0d, free-list sweeps to empty: int %0d fp %0d",
             n_resets, n_sweep_int, n_sweep_fp);
    sb.count("reset_in_traffic", n_resets > 0);
    sb.count("sweep_int_free_list", n_sweep_int > 0);
    sb.count("sweep_fp_free_list", n_sweep_fp > 0);
    if (!sb.report(require_cover != 0)) fail("cover items not reached");
    $display("PASS");
    $finish;
  end

endmodule
