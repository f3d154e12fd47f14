// Unit test of the safety unit (elm_safety) against the reference model of safety_tb_pkg,
// written from doc/units/safety.rst. The configuration is the parameter Cfg with NumErrPorts
// array error ports (Application with the largest number, 11, by default; the tops
// tb_elm_safety_mgmt and tb_elm_safety_one_port set Management with 2 and with 1).
//
// Clocks: the core clock (+core_ps, default 2500 ps) and the safety reference clock, unrelated:
// period +ref_ps (default 10037 ps, a non-integer ratio to the core clock) with a random jitter
// of +/- +jit_ps per cycle (default 150) and a slow drift of up to +/- +drift_ps (default 300)
// that moves the phase of the two clocks against each other. Both resets are asynchronous,
// asserted together; the reference reset is released after a reference edge, the core reset
// after a core edge, in either order (the reference reset up to four reference edges late).
//
// Plusargs: +test=records|clear_race|saturate|csr|fault|inj|hwerr|hwerr_br|wdt|safe|lost|latency|
// random,
// +seed=N, +cycles=N (random test), +core_ps, +ref_ps, +jit_ps, +drift_ps, +max_cycles=N (hang
// limit), +trace (one line per cycle).
// Pass: the last line is PASS; the first mismatch stops the test with $fatal.
module tb_elm_safety #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration under test
    parameter int unsigned NumErrPorts = 11  // array error ports of the unit
);

  import elm_pkg::*;
  import elm_safety_pkg::*;
  import safety_tb_pkg::*;

  safety_tb_if tb_if ();

  // ---------------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------------
  int unsigned core_ps;
  int unsigned ref_ps;
  int unsigned jit_ps;
  int unsigned drift_ps;
  int unsigned seed;
  int          drift;
  int          per;

  initial begin
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 2500;
    if (!$value$plusargs("ref_ps=%d", ref_ps)) ref_ps = 10037;
    if (!$value$plusargs("jit_ps=%d", jit_ps)) jit_ps = 150;
    if (!$value$plusargs("drift_ps=%d", drift_ps)) drift_ps = 300;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_if.clk = 1'b0;
    #(core_ps / 2);
    forever begin
      tb_if.clk = 1'b1;
      #(core_ps / 2);
      tb_if.clk = 1'b0;
      #(core_ps - core_ps / 2);
    end
  end

  initial begin
    void'($urandom(seed * 7 + 3));
    drift = 0;
    tb_if.clk_ref = 1'b0;
    #(1000 + $urandom_range(ref_ps, 0));
    forever begin
      // Drift: a random walk of 1 ps per cycle inside +/- drift_ps; jitter: uniform.
      if ($urandom_range(1, 0) == 1 && drift < int'(drift_ps)) drift++;
      else if (drift > -int'(drift_ps)) drift--;
      per = int'(ref_ps) + drift + int'($urandom_range(2 * jit_ps, 0)) - int'(jit_ps);
      tb_if.clk_ref = 1'b1;
      #(per / 2);
      tb_if.clk_ref = 1'b0;
      #(per - per / 2);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  err_event_t [NumErrPorts-1:0] arr_err;
  br_mask_t   [NumErrPorts-1:0] err_br_mask;
  for (genvar p = 0; p < NumErrPorts; p++) begin : gen_port
    assign arr_err[p]     = tb_if.arr_err[p];
    assign err_br_mask[p] = tb_if.err_br_mask[p];
  end
  inj_req_t [NumInjArrays-1:0] inj;
  for (genvar k = 0; k < NumInjArrays; k++) begin : gen_inj
    assign tb_if.inj[k] = inj[k];
  end
  rf_inj_req_t [NumRfInj-1:0] rf_inj;
  for (genvar f = 0; f < NumRfInj; f++) begin : gen_rf_inj
    assign tb_if.rf_inj[f] = rf_inj[f];
  end

  // The CSR file's side of the window, as elm_csr does it.
  safety_csr_t csr_view;
  csr_req_t    dut_csr_req;
  safety_tb_csr_file u_csr_file (
      .csr_req_i (tb_if.csr_req),
      .csr_rsp_o (tb_if.csr_rsp),
      .csr_view_i(csr_view),
      .dut_req_o (dut_csr_req)
  );

  elm_safety #(
      .Cfg        (Cfg),
      .NumErrPorts(NumErrPorts),
      .csr_req_t  (csr_req_t)
  ) u_dut (
      .clk_i                  (tb_if.clk),
      .rst_ni                 (tb_if.rst_n),
      .clk_ref_i              (tb_if.clk_ref),
      .rst_ref_ni             (tb_if.rst_ref_n),
      .csr_req_i              (dut_csr_req),
      .csr_view_o             (csr_view),
      .arr_err_i              (arr_err),
      .err_br_mask_i          (err_br_mask),
      .bus_timeout_i          (tb_if.bus_timeout_ev),
      .wb_err_i               (tb_if.wb_err),
      .wb_err_addr_i          (tb_if.wb_err_addr),
      .bus_timeout_o          (tb_if.bus_timeout),
      .bus_quiesce_o          (tb_if.bus_quiesce),
      .bus_idle_i             (tb_if.bus_idle),
      .inj_o                  (inj),
      .inj_fire_i             (tb_if.inj_fire),
      .rf_inj_o               (rf_inj),
      .rf_inj_fire_i          (tb_if.rf_inj_fire),
      .retire_i               (tb_if.retire),
      .wfi_i                  (tb_if.wfi),
      .hw_err_req_o           (tb_if.hw_err_req),
      .hw_err_ack_i           (tb_if.hw_err_ack),
      .flush_i                (tb_if.flush),
      .br_update_i            (tb_if.br_update),
      .core_halt_o            (tb_if.core_halt),
      .fault_corrected_o      (tb_if.fault[LvlCorr]),
      .fault_corrected_ack_i  (tb_if.fault_ack[LvlCorr]),
      .fault_uncorrected_o    (tb_if.fault[LvlUncorr]),
      .fault_uncorrected_ack_i(tb_if.fault_ack[LvlUncorr]),
      .fault_fatal_o          (tb_if.fault[LvlFatal]),
      .fault_fatal_ack_i      (tb_if.fault_ack[LvlFatal]),
      .safe_state_req_i       (tb_if.safe_req),
      .safe_state_grant_o     (tb_if.safe_grant)
  );

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  safety_tb_env  env;
  safety_tb_test tst;
  string         test;
  longint        num_cycles;
  longint        max_cycles;

  initial begin
    safety_tb_test_records    t_records;
    safety_tb_test_clear_race t_clear_race;
    safety_tb_test_saturate   t_saturate;
    safety_tb_test_csr        t_csr;
    safety_tb_test_fault      t_fault;
    safety_tb_test_inj        t_inj;
    safety_tb_test_hwerr      t_hwerr;
    safety_tb_test_hwerr_br   t_hwerr_br;
    safety_tb_test_wdt        t_wdt;
    safety_tb_test_safe       t_safe;
    safety_tb_test_lost       t_lost;
    safety_tb_test_latency    t_latency;
    safety_tb_test_random     t_random;
    longint                   tref_min;
    longint                   tref_max;
    // Random initial state (+verilator+rand+reset+2), then both resets asserted by a falling
    // edge before the first clock edge (a reset that is low from time 0 has no edge, and the
    // asynchronous reset of a domain would wait for that domain's first clock edge).
    tb_if.rst_n     = 1'b1;
    tb_if.rst_ref_n = 1'b1;
    #1;
    tb_if.rst_n     = 1'b0;
    tb_if.rst_ref_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 200000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    #1;
    if (NumErrPorts < 1 || NumErrPorts > MaxErrPorts) $fatal(1, "NumErrPorts out of 1..11");
    // The watchdog's crossing limits of the specification: core clock below about 85 times and
    // above a fifth of the reference clock.
    if (core_ps * 80 < ref_ps || core_ps > 5 * ref_ps) $fatal(1, "clock ratio outside the limits");
    tref_min = longint'(ref_ps) - longint'(jit_ps) - longint'(drift_ps) - 1;
    tref_max = longint'(ref_ps) + longint'(jit_ps) + longint'(drift_ps) + 1;
    env = new(tb_if, NumErrPorts, 64'(seed), longint'(core_ps), tref_min, tref_max);
    env.max_cycles = max_cycles;
    env.num_ckpt = Cfg.checkpoints;
    $display("tb_elm_safety: %0d array ports, test %s, seed %0d, core %0d ps, reference %0d ps %s",
             NumErrPorts, test, seed, core_ps, ref_ps,
             $sformatf("+/- %0d ps jitter, +/- %0d ps drift", jit_ps, drift_ps));
    unique case (test)
      "records": begin
        t_records = new(env);
        tst = t_records;
      end
      "clear_race": begin
        t_clear_race = new(env);
        tst = t_clear_race;
      end
      "saturate": begin
        t_saturate = new(env);
        tst = t_saturate;
      end
      "csr": begin
        t_csr = new(env);
        tst   = t_csr;
      end
      "fault": begin
        t_fault = new(env);
        tst = t_fault;
      end
      "inj": begin
        t_inj = new(env);
        tst   = t_inj;
      end
      "hwerr": begin
        t_hwerr = new(env);
        tst = t_hwerr;
      end
      "hwerr_br": begin
        t_hwerr_br = new(env);
        tst = t_hwerr_br;
      end
      "wdt": begin
        t_wdt = new(env);
        tst   = t_wdt;
      end
      "safe": begin
        t_safe = new(env);
        tst = t_safe;
      end
      "lost": begin
        t_lost = new(env);
        tst = t_lost;
      end
      "latency": begin
        t_latency = new(env);
        tst = t_latency;
      end
      "random": begin
        t_random = new(env, num_cycles);
        tst = t_random;
      end
      default: $fatal(1, "unknown +test=%s", test);
    endcase
    env.drive();
    @(posedge tb_if.clk);
    #1;
    env.reset_dut(4);
    tst.run();
    env.report();
    $display("PASS");
    $finish;
  end

  // Wall-clock limit in simulated time (a hang between cycles).
  initial begin
    #(64'd20_000_000_000);
    $fatal(1, "tb_elm_safety: simulated time limit reached");
  end
endmodule
