// tb_elm_safety_clkstop: the commit watchdog of elm_safety with the core clock stopped and
// restarted, written from doc/units/safety.rst ("Commit watchdog", "Fault outputs and
// acknowledge") and doc/integration.rst ("Fault reporting and safe state").
//
// Sequence: both resets, heartbeat retirements, msafectl and msafewdt programmed and given time
// to cross; then retirement stops and the core clock stops (held low) 0 to 3 core cycles later,
// or +stop_ref=K reference cycles later (near the timeout: after the expiry may have reached
// the core domain). fault_fatal_o must rise within the timeout plus WdtStopSlack reference
// cycles of the last retirement, never before timeout - 1. The clock stays stopped for +hold=N
// reference cycles and restarts with period +restart_ps (a fifth of the reference clock, the
// shipped 400 MHz, or about 85 times the reference clock: the crossing limits); +ack_stopped
// raises the acknowledge while the clock is stopped (it must not clear the output). After
// +post=N reference cycles the core domain must show the expiry (msafestat bits 10 and 14) and
// one fatal watchdog record, and the acknowledge rises. From its rise to that acknowledge,
// fault_fatal_o is checked at every change (an event-driven monitor, so a gap of any length is
// seen) and at every reference-clock edge; it must then fall within 3 reference cycles and stay
// low for 200 reference cycles (the core stays stalled: no second expiry).
// Commit flushes come at random in every core cycle; no error event is driven, so
// hw_err_req_o must stay low.
// Plusargs: +seed=N, +core_ps (before the stop, default 2500), +restart_ps (default core_ps),
//   +ref_ps (default 10037), +jit_ps (default 100), +wdt=N (default 64), +ctl=N (msafectl,
//   default 1), +hold=N (default 300), +post=N (default 200), +stop_ref=N, +ack_stopped.
// Pass: the last line is PASS; every violation prints a FAIL: line, the test goes on and
// fails at its end ($fatal).
module tb_elm_safety_clkstop #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration under test
    parameter int unsigned NumErrPorts = 8  // array error ports (as elm_core)
);

  import elm_pkg::*;
  import elm_safety_pkg::*;

  // Reference cycles from the last retirement to fault_fatal_o with the core clock stopped,
  // beyond the timeout (doc/units/safety.rst, "What the tests must show": the timeout plus 120
  // reference cycles).
  localparam longint WdtStopSlack = 120;
  // Fall of the output after an acknowledge edge sampled after the watchdog's record: within 3
  // reference cycles of that edge ("Fault outputs and acknowledge"); the edge is the first
  // rising core edge with the acknowledge high, one core cycle is kept for the output flop.
  localparam longint AckFallCore = 1;
  localparam longint AckFallRef = 3;

  // ---------------------------------------------------------------------------------------------
  // Clocks: a core clock that can stop (held low) and restart with another period, and an
  // unrelated reference clock with jitter
  // ---------------------------------------------------------------------------------------------
  logic        clk;
  logic        clk_ref;
  logic        rst_n;
  logic        rst_ref_n;
  bit          core_run;
  int unsigned core_ps;
  int unsigned restart_ps;
  int unsigned ref_ps;
  int unsigned jit_ps;
  int unsigned seed;
  int unsigned cur_core_ps;
  longint      last_core_edge;  // time of the last rising core-clock edge
  longint      ref_edges;  // rising reference-clock edges since time 0

  initial begin
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 2500;
    if (!$value$plusargs("restart_ps=%d", restart_ps)) restart_ps = core_ps;
    if (!$value$plusargs("ref_ps=%d", ref_ps)) ref_ps = 10037;
    if (!$value$plusargs("jit_ps=%d", jit_ps)) jit_ps = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cur_core_ps = core_ps;
    core_run    = 1'b1;
    clk         = 1'b0;
    forever begin
      wait (core_run);
      #(cur_core_ps / 2);
      clk = 1'b1;
      #(cur_core_ps - cur_core_ps / 2);
      clk = 1'b0;
    end
  end

  initial begin
    int per;
    void'($urandom(seed * 13 + 5));
    clk_ref   = 1'b0;
    ref_edges = 0;
    #(1000 + $urandom_range(ref_ps, 0));
    forever begin
      per = int'(ref_ps) + int'($urandom_range(2 * jit_ps, 0)) - int'(jit_ps);
      clk_ref = 1'b1;
      #(per / 2);
      clk_ref = 1'b0;
      #(per - per / 2);
    end
  end

  always @(posedge clk) last_core_edge <= $time;
  always @(posedge clk_ref) ref_edges <= ref_edges + 1;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  csr_req_t                                        csr_req;
  csr_rsp_t                                        csr_rsp;
  err_event_t                [    NumErrPorts-1:0] arr_err;
  elm_biu_pkg::biu_timeout_t                       bus_timeout_ev;
  logic                      [BusTimeoutWidth-1:0] bus_timeout;
  logic                                            bus_quiesce;
  inj_req_t                  [   NumInjArrays-1:0] inj;
  rf_inj_req_t               [       NumRfInj-1:0] rf_inj;
  logic                                            retire;
  hw_err_req_t                                     hw_err_req;
  logic                                            core_halt;
  logic                      [                2:0] fault;  // corrected, uncorrected, fatal
  logic                      [                2:0] fault_ack;
  logic                                            safe_grant;
  logic                                            flush;  // commit flush
  br_update_t                                      br_update;  // branch resolution broadcast
  br_mask_t                  [    NumErrPorts-1:0] err_br_mask;  // readers' masks (no events)
  logic                      [               15:0] flush_lfsr;

  assign arr_err        = '0;
  assign bus_timeout_ev = '0;

  // The CSR file's side of the window, as elm_csr does it.
  safety_csr_t csr_view;
  csr_req_t    dut_csr_req;
  safety_tb_csr_file u_csr_file (
      .csr_req_i (csr_req),
      .csr_rsp_o (csr_rsp),
      .csr_view_i(csr_view),
      .dut_req_o (dut_csr_req)
  );

  elm_safety #(
      .Cfg        (Cfg),
      .NumErrPorts(NumErrPorts),
      .csr_req_t  (csr_req_t)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .clk_ref_i              (clk_ref),
      .rst_ref_ni             (rst_ref_n),
      .csr_req_i              (dut_csr_req),
      .csr_view_o             (csr_view),
      .arr_err_i              (arr_err),
      .err_br_mask_i          (err_br_mask),
      .bus_timeout_i          (bus_timeout_ev),
      .wb_err_i               (1'b0),
      .wb_err_addr_i          ('0),
      .bus_timeout_o          (bus_timeout),
      .bus_quiesce_o          (bus_quiesce),
      .bus_idle_i             (1'b1),
      .inj_o                  (inj),
      .inj_fire_i             ('0),
      .rf_inj_o               (rf_inj),
      .rf_inj_fire_i          ('0),
      .retire_i               (retire),
      .wfi_i                  (1'b0),
      .hw_err_req_o           (hw_err_req),
      .hw_err_ack_i           (1'b0),
      .flush_i                (flush),
      .br_update_i            (br_update),
      .core_halt_o            (core_halt),
      .fault_corrected_o      (fault[0]),
      .fault_corrected_ack_i  (fault_ack[0]),
      .fault_uncorrected_o    (fault[1]),
      .fault_uncorrected_ack_i(fault_ack[1]),
      .fault_fatal_o          (fault[2]),
      .fault_fatal_ack_i      (fault_ack[2]),
      .safe_state_req_i       (1'b0),
      .safe_state_grant_o     (safe_grant)
  );

  // ---------------------------------------------------------------------------------------------
  // Monitors of fault_fatal_o: event-driven and on the reference clock
  // ---------------------------------------------------------------------------------------------
  bit     armed;  // a rise before this is an early expiry
  bit     owed;  // the output has risen and is not yet acknowledged
  bit     ack_given;  // the fatal acknowledge has risen
  longint rise_time;
  longint fall_time;
  longint gap_start;
  int     ref_low_samples;
  int     num_errors;

  initial begin
    armed           = 1'b0;
    owed            = 1'b0;
    ack_given       = 1'b0;
    rise_time       = -1;
    fall_time       = -1;
    gap_start       = -1;
    ref_low_samples = 0;
    num_errors      = 0;
  end

  // A violation is printed and counted; the test goes on, so that one run shows every check,
  // and fails at its end. A second violation of the same check is not printed again.
  string seen_msgs[string];
  function automatic void error(string key, string msg);
    num_errors++;
    if (!seen_msgs.exists(key)) begin
      seen_msgs[key] = msg;
      $display("tb_elm_safety_clkstop: FAIL: %s (at %0d ps)", msg, $time);
    end
  endfunction

  function automatic void fail(string msg);
    $display("tb_elm_safety_clkstop: FAIL: %s (at %0d ps)", msg, $time);
    $fatal(1, "tb_elm_safety_clkstop: %s", msg);
  endfunction

  always @(fault[2]) begin
    if (rst_n === 1'b1 && rst_ref_n === 1'b1) begin
      if ($isunknown(fault[2])) error("x", "fault_fatal_o unknown after reset");
      if (fault[2] === 1'b1) begin
        if (!armed) error("early", "fault_fatal_o rose before the stall");
        if (rise_time < 0) rise_time = $time;
        if (ack_given) error("again", "fault_fatal_o rose again after its acknowledge");
        if (owed && !ack_given) begin
          $display("tb_elm_safety_clkstop: fault_fatal_o high again after a gap of %0d ps",
                   $time - gap_start);
        end
        owed = 1'b1;
      end else if (owed && !ack_given) begin
        gap_start = $time;
        error("gap", $sformatf(
              "fault_fatal_o fell %0d ps after it rose, %s",
              $time - rise_time,
              "before its acknowledge (asynchronous monitor)"
              ));
      end else if (ack_given && fall_time < 0) begin
        fall_time = $time;
      end
    end
  end

  always @(posedge clk_ref) begin
    if (owed && !ack_given && fault[2] !== 1'b1) begin
      ref_low_samples <= ref_low_samples + 1;
      error("ref", $sformatf(
            "fault_fatal_o sampled %b at a reference-clock edge %s",
            fault[2],
            "before its acknowledge"
            ));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Commit flushes at random (one core cycle in eight on average) and branch broadcasts and
  // branch masks at random from a generator of their own, so that the clocks' random sequences
  // stay those of the seed. No error event comes, so no hardware-error request may rise,
  // whatever the flushes, branches and masks.
  // ---------------------------------------------------------------------------------------------
  initial begin
    flush       = 1'b0;
    br_update   = '0;
    err_br_mask = '0;
    flush_lfsr  = 16'(seed * 40503 + 1) | 16'h1;
    forever begin
      @(negedge clk);
      flush_lfsr = {
        flush_lfsr[14:0], flush_lfsr[15] ^ flush_lfsr[13] ^ flush_lfsr[12] ^ flush_lfsr[10]
      };
      flush = (flush_lfsr[2:0] == 3'b000);
      br_update = '0;
      br_update.valid = flush_lfsr[3];
      br_update.mispredict = flush_lfsr[4];
      br_update.br_tag = br_tag_t'(flush_lfsr[7:5]);
      for (int p = 0; p < int'(NumErrPorts); p++) begin
        err_br_mask[p] = br_mask_t'(flush_lfsr >> (p % 9));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && hw_err_req.valid !== 1'b0) begin
      error("hwerr", $sformatf("hw_err_req_o.valid %b without an error event", hw_err_req.valid));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core-domain stimulus (inputs change at the falling edge)
  // ---------------------------------------------------------------------------------------------
  task automatic core_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic ref_cycles(longint n);
    longint e = ref_edges + n;
    wait (ref_edges >= e);
  endtask

  task automatic csr_access(csr_op_e op, logic [11:0] addr, logic [63:0] wdata, bit wr,
                            output logic [63:0] rdata);
    @(negedge clk);
    csr_req.valid = 1'b1;
    csr_req.op    = op;
    csr_req.addr  = addr;
    csr_req.wdata = wdata;
    csr_req.read  = !wr;
    csr_req.write = wr;
    #1;
    rdata = csr_rsp.rdata;
    if (csr_rsp.illegal) fail($sformatf("CSR %h answered illegal", addr));
    @(negedge clk);
    csr_req.valid = 1'b0;
    csr_req.write = 1'b0;
  endtask

  task automatic csr_write(logic [11:0] addr, logic [63:0] wdata);
    logic [63:0] unused;
    csr_access(CsrRw, addr, wdata, 1'b1, unused);
  endtask

  task automatic csr_read(logic [11:0] addr, output logic [63:0] rdata);
    csr_access(CsrRs, addr, '0, 1'b0, rdata);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin
    int unsigned        wdt;
    int unsigned        ctl;
    int unsigned        hold;
    int unsigned        post;
    int unsigned        stop_ref;
    bit                 ack_stopped;
    bit                 stop_high;
    real                rise_ref;
    longint             tref_min;
    longint             tref_max;
    longint             t_stop;
    longint             t_quiet;
    longint             t_ack;
    longint             hi;
    longint             lo;
    logic        [63:0] v;
    logic        [63:0] info;
    int unsigned        n_wdt_rec;
    if (!$value$plusargs("wdt=%d", wdt)) wdt = 64;
    if (!$value$plusargs("ctl=%d", ctl)) ctl = 1;
    if (!$value$plusargs("hold=%d", hold)) hold = 300;
    if (!$value$plusargs("post=%d", post)) post = 200;
    if (!$value$plusargs("stop_ref=%d", stop_ref)) stop_ref = 0;
    ack_stopped = $test$plusargs("ack_stopped");
    #1;
    tref_min = longint'(ref_ps) - longint'(jit_ps) - 1;
    tref_max = longint'(ref_ps) + longint'(jit_ps) + 1;
    // The crossing limits of the specification: core clock above a fifth and below about 85
    // times the reference clock ("Commit watchdog", "Crossing limits").
    if (core_ps > 5 * ref_ps || restart_ps > 5 * ref_ps || core_ps * 85 < ref_ps ||
        restart_ps * 85 < ref_ps) begin
      $fatal(1, "tb_elm_safety_clkstop: clock ratio outside the specification's limits");
    end
    if (wdt < WdtMinTimeout) $fatal(1, "tb_elm_safety_clkstop: +wdt below 16 (WARL)");
    $display("tb_elm_safety_clkstop: core %0d ps, restart %0d ps, reference %0d ps +/- %0d, %s",
             core_ps, restart_ps, ref_ps, jit_ps,
             $sformatf("msafewdt %0d, msafectl %0d, hold %0d, post %0d, seed %0d", wdt, ctl, hold,
                       post, seed));
    csr_req   = '0;
    retire    = 1'b0;
    fault_ack = '0;
    // Both resets asserted by a falling edge, released after their own clocks' edges.
    rst_n     = 1'b1;
    rst_ref_n = 1'b1;
    #1;
    rst_n     = 1'b0;
    rst_ref_n = 1'b0;
    core_cycles(10);
    ref_cycles(4);
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    core_cycles(4);
    if ($isunknown(fault) || fault != 3'b000) fail("fault outputs not low after reset");
    // Heartbeat while the timeout is programmed and crosses.
    fork
      begin : heartbeat
        forever begin
          @(negedge clk);
          retire = ($urandom_range(3, 0) != 0);
        end
      end
      begin
        csr_write(CsrSafeCtl, 64'(ctl));
        csr_write(CsrSafeWdt, 64'(wdt));
        csr_read(CsrSafeWdt, v);
        if (v != 64'(wdt)) fail($sformatf("msafewdt reads %0d after writing %0d", v, wdt));
        ref_cycles(longint'(wdt) + 100);
        disable heartbeat;
      end
    join
    // Last retirement, then the stall: the clock stops 0 to 3 core cycles later, or with
    // +stop_ref=K after K reference cycles plus a random fraction of one (K near the timeout:
    // the expiry may have reached the core domain, with its event not yet recorded).
    @(negedge clk);
    retire = 1'b1;
    @(negedge clk);
    retire  = 1'b0;
    t_quiet = $time;
    armed   = 1'b1;
    if (stop_ref == 0) begin
      core_cycles($urandom_range(3, 0));
    end else begin
      ref_cycles(longint'(stop_ref));
      #($urandom_range(ref_ps, 0));
    end
    core_run = 1'b0;
    @(negedge clk);
    t_stop = last_core_edge;
    stop_high = (fault[2] === 1'b1);
    $display("tb_elm_safety_clkstop: core clock stopped %0d ps after the last retirement, %s",
             t_stop - t_quiet, stop_high ? "fault_fatal_o already high" : "fault_fatal_o low");
    // fault_fatal_o without the core clock, measured from the last retirement.
    hi = t_quiet + (longint'(wdt) + WdtStopSlack) * tref_max;
    lo = t_quiet + (longint'(wdt) - 1) * tref_min;
    fork
      begin : wait_rise
        wait (owed);
      end
      begin : rise_limit
        #(hi - $time);
        error("bound", $sformatf(
              "fault_fatal_o not high %0d reference cycles (msafewdt + %0d) %s",
              longint'(wdt) + WdtStopSlack,
              WdtStopSlack,
              "after the last retirement"
              ));
        #(3 * (hi - t_quiet));
        fail("fault_fatal_o not high four times its bound after the last retirement");
      end
    join_any
    disable fork;
    rise_ref = real'(rise_time - t_quiet) / real'(ref_ps);
    $display("tb_elm_safety_clkstop: fault_fatal_o rose %0d ps (%0.1f reference cycles, %s",
             rise_time - t_quiet, rise_ref, $sformatf(
                                                "msafewdt %0d + %0.1f) after the last retirement",
                                                wdt, rise_ref - real'(wdt)));
    if (rise_time > hi) begin
      error("bound", $sformatf(
            "fault_fatal_o rose %0.1f reference cycles after the last %s",
            rise_ref,
            $sformatf(
                "retirement, bound msafewdt + %0d = %0d", WdtStopSlack, longint'(wdt) + WdtStopSlack
            )
            ));
    end
    if (rise_time < lo) begin
      error("lo", $sformatf("fault_fatal_o rose at %0d ps, before %0d ps", rise_time, lo));
    end
    // Hold the clock stopped (with +ack_stopped, the acknowledge rises while it is stopped and
    // stays high for the first 4 core cycles after the restart: sampled before the watchdog's
    // record, it must leave the output high), then restart it with its new period.
    ref_cycles(longint'(hold) / 2);
    if (ack_stopped) fault_ack[2] = 1'b1;
    ref_cycles(longint'(hold) - longint'(hold) / 2);
    cur_core_ps = restart_ps;
    core_run    = 1'b1;
    $display("tb_elm_safety_clkstop: core clock restarted at %0d ps, period %0d ps", $time,
             restart_ps);
    if (ack_stopped) begin
      core_cycles(4);
      fault_ack[2] = 1'b0;
    end
    ref_cycles(longint'(post));
    // The core domain has taken the expiry: status and one fatal watchdog record.
    csr_read(CsrSafeStat, v);
    if (!v[10])
      error("stat10", $sformatf("msafestat %h: watchdog expired flag not set after restart", v));
    if (!v[14])
      error("stat14", $sformatf("msafestat %h: core-domain fatal flag not set after restart", v));
    n_wdt_rec = 0;
    for (int r = 0; r < NumRecords; r++) begin
      csr_write(CsrSafeSel, 64'(r));
      csr_read(CsrSafeInfo, info);
      if (info[0] && info[12:8] == 5'(SrcWatchdog)) begin
        n_wdt_rec++;
        if (info[3:2] != 2'(SevFatal) || info[47:32] != 16'd1) begin
          error("rec", $sformatf(
                "watchdog record %0d: msafeinfo %h (fatal, count 1 expected)", r, info));
        end
      end
    end
    if (n_wdt_rec != 1) error("nrec", $sformatf("%0d watchdog records, 1 expected", n_wdt_rec));
    if (fault[2] !== 1'b1) error("low", "fault_fatal_o low before its acknowledge");
    // Acknowledge (a level, as the integration document allows) and the fall: within 3
    // reference cycles of the edge sampled on clk_i (the next rising core edge).
    @(negedge clk);
    fault_ack[2] = 1'b1;
    ack_given = 1'b1;
    @(posedge clk);
    t_ack = $time;
    fork
      begin : wait_fall
        wait (fault[2] === 1'b0);
      end
      begin : fall_limit
        #(AckFallRef * tref_max + AckFallCore * longint'(restart_ps) + 1);
        error("stuck", "fault_fatal_o still high after its acknowledge");
        wait (fault[2] === 1'b0);
      end
    join_any
    disable fork;
    $display("tb_elm_safety_clkstop: fault_fatal_o fell %0d ps after the acknowledge",
             $time - t_ack);
    ref_cycles(200);
    if (fault[2] !== 1'b0) error("again", "fault_fatal_o high again after its acknowledge");
    fault_ack[2] = 1'b0;
    core_cycles(4);
    $display("tb_elm_safety_clkstop: %0d ps from the rise to the acknowledge checked, %0d %s",
             t_ack - rise_time, ref_low_samples, "reference-clock samples low");
    if (num_errors != 0) begin
      $display("FAIL");
      $fatal(1, "tb_elm_safety_clkstop: %0d violations", num_errors);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "tb_elm_safety_clkstop: simulated time limit reached");
  end
endmodule : tb_elm_safety_clkstop
