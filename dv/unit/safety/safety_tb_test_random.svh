// safety_tb_test_random (+test=random): every generator at once for +cycles cycles: random
// events on every error port, the bus timeout and the write-back error with bursts; random CSR
// traffic over the whole range; random acknowledges; commit with retirements, WFI periods,
// watchdog stalls, hardware-error acknowledges and flushes (register-file events in the flush
// cycles); branch resolution with the readers' masks of the register-file events (nested as in
// a core, or random); injection owners; safety-manager requests;
// the bus model with latencies and late responses. Both domains are reset at random points
// under traffic (and some time after a fatal event has latched the safe state). At the end
// the kinds of behaviour that must have occurred are counted, so a run that exercised nothing
// fails.
class safety_tb_test_random extends safety_tb_test;
  longint num_cycles;

  function new(safety_tb_env e, longint cycles);
    super.new(e);
    num_cycles = cycles;
  endfunction

  task run();
    longint next_reset;
    longint latched_at;
    longint start;
    env.gen_events      = 1;
    env.ev_pct          = (env.num_ports > 4) ? 1 : 3;
    env.burst_pct       = 3;
    env.fatal_with_safe = 1;
    env.fatal_pct       = 2;
    env.gen_csr         = 1;
    env.csr_pct         = 25;
    env.gen_acks        = 1;
    env.gen_hw_ack      = 1;
    env.gen_flush       = 1;
    env.gen_branch      = 1;
    env.gen_owner       = 1;
    env.gen_safe        = 1;
    env.gen_commit      = 1;
    env.stall_pm        = 1000;
    env.wfi_pm          = 300;
    env.bus.open_pct    = 15;
    env.bus.max_lat     = 40;
    env.bus.lost_pct    = 2;
    env.bus.late_lat    = 1500;
    start               = env.cycle;
    next_reset          = env.cycle + longint'(env.rng.range(20000, 60000));
    latched_at          = -1;
    while (env.cycle < start + num_cycles) begin
      env.tick();
      if (env.m.fatal_latch && latched_at < 0) latched_at = env.cycle;
      // Reset at a random point (also in the middle of a watchdog stall or WFI period), and
      // some time after a fatal event has latched the safe state.
      if (env.cycle >= next_reset || (latched_at >= 0 && env.cycle > latched_at + 3000)) begin
        env.reset_dut(env.rng.range(1, 6));
        next_reset = env.cycle + longint'(env.rng.range(20000, 60000));
        latched_at = -1;
      end
    end
    env.gen_events = 0;
    env.gen_csr    = 0;
    env.gen_commit = 0;
    env.retire_level = 1;
    env.ticks(50);
    env.report();
    env.expect_true(env.m.n_alloc > 0 && env.m.n_match > 0 && env.m.n_overflow > 0,
                    "random run: allocation, counting and overflow not all seen");
    env.expect_true(env.m.n_merge > 0, "random run: no event joined a waiting one");
    env.expect_true(env.n_ack_edges > 0 && env.m.n_hw_req > 0 && env.m.n_inj_fire > 0,
                    "random run: acknowledges, hardware-error requests or injections missing");
    env.expect_true(env.m.n_hw_flush_drop > 0 && env.m.n_hw_flush_ignored > 0,
                    "random run: no register read's request ended by a flush, or none ignored");
    env.expect_true(env.m.n_hw_wait > 0 && env.m.n_hw_shown_late > 0 && env.m.n_hw_br_drop > 0,
                    "random run: no register read's request waited, was shown late or dropped");
    env.expect_true(env.m.n_hw_br_ignored > 0 && env.m.n_hw_merge > 0,
                    "random run: no event squashed in its own cycle, or none merged");
    env.expect_true(env.m.n_grant > 0, "random run: no safe-state grant");
    env.expect_true(env.n_wdt_fire > 0 || num_cycles < 100000, "random run: no watchdog expiry");
    env.expect_true(env.n_resets > 0 || num_cycles < 60000, "random run: no reset under traffic");
  endtask
endclass
