// safety_tb_test_wdt (+test=wdt): the commit watchdog on the reference clock ("Commit
// watchdog"), with the two clocks of the top (unrelated periods, jitter and drift).
// Retirements keep it quiet; a stall without retirement expires once inside the specified
// window (several timeouts, including WARL 1-15 -> 16) and records one fatal watchdog event;
// WFI pauses it; core_halt_o (safe state) pauses it; timeout 0 disables it; a larger timeout
// written while counting takes effect; of timeouts written in consecutive cycles the last one
// is in effect; a timeout written while the reference domain is still in reset (core reset
// released first) arrives. FATAL_SAFE is off except in the last step, where the expiry enters
// the safe state.
class safety_tb_test_wdt extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task stall_expect_fire(logic [31:0] t);
    longint n;
    env.csr_write(CsrSafeWdt, 64'(t));
    env.ticks(200);  // the value crosses; retirements go on
    n = env.n_wdt_fire;
    env.start_stall();
    env.wait_active();
    env.expect_true(env.n_wdt_fire == n + 1, $sformatf("no expiry with timeout %0d", t));
  endtask

  task run();
    longint n;
    logic [63:0] info;
    logic [63:0] addr;
    env.gen_commit = 1;
    env.stall_pm   = 0;
    env.wfi_pm     = 0;
    env.retire_pct = 30;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.ticks(10);
    // Off after reset: a stall does nothing.
    env.start_stall();
    env.wait_active();
    // Retirements with gaps below the timeout: quiet.
    env.csr_write(CsrSafeWdt, 64'd40);
    env.ticks(4000);
    env.expect_true(env.n_wdt_fire == 0, "expired while retiring");
    // Stalls of several timeouts.
    stall_expect_fire(40);
    // (the environment has cleared the expiry flag after seeing it rise)
    expect_stat(64'h4400, 64'h4000, "fatal output");
    // The watchdog record: source 18, fatal, address 0, count 1.
    for (int r = 0; r < NumRecords; r++) begin
      env.read_record(r, info, addr);
      if (info[0] && info[12:8] == 5'(SrcWatchdog)) begin
        env.expect_true(info == info_word(SevFatal, 5'(SrcWatchdog), 8'h0, 1) && addr == 0,
                        "watchdog record fields");
      end
    end
    stall_expect_fire(5);  // WARL: 16
    stall_expect_fire(16);
    stall_expect_fire(123);
    stall_expect_fire(333);
    // WFI pauses it: five timeouts in WFI, no expiry; then a stall expires.
    env.csr_write(CsrSafeWdt, 64'd50);
    env.ticks(100);
    env.start_wfi(5 * 50 * env.wb.tref_max / env.tcore);
    env.wait_active();
    env.ticks(50);
    stall_expect_fire(50);
    // The safe state (core_halt_o) pauses it: a long request without retirement.
    n                  = env.n_wdt_fire;
    // (bus busy for the first cycles: the grant timing is the subject of the safe test)
    env.safe_req_level = 1;
    env.idle_force     = 0;
    env.ticks(5);
    env.idle_force = -1;
    env.ticks(int'(5 * 50 * env.wb.tref_max / env.tcore));
    env.expect_true(env.vif.core_halt === 1'b1, "halted");
    env.safe_req_level = 0;
    env.ticks(20);
    env.expect_true(env.n_wdt_fire == n, "expired while halted");
    // Timeout 0 disables it.
    env.csr_write(CsrSafeWdt, 64'd0);
    env.ticks(100);
    env.start_stall();
    env.wait_active();
    env.expect_true(env.n_wdt_fire == n, "expired while off");
    // A new, larger timeout written while counting takes effect: stall with 3000, write 80
    // after about 20 reference cycles.
    env.csr_write(CsrSafeWdt, 64'd3000);
    env.ticks(100);
    env.start_stall();
    env.ticks(int'(20 * env.wb.tref_max / env.tcore));
    env.csr_write(CsrSafeWdt, 64'd80);
    env.in.csr_addr = CsrSafeStat;
    env.wait_active();
    env.expect_true(env.n_wdt_fire == n + 1, "new timeout did not take effect");
    // Writes in consecutive cycles, while the first is still crossing: the last value is the
    // one in effect.
    env.in.retire = 1'b1;
    env.csr_write(CsrSafeWdt, 64'd1000);
    env.in.retire = 1'b1;
    env.csr_write(CsrSafeWdt, 64'd2000);
    env.in.retire = 1'b1;
    env.csr_write(CsrSafeWdt, 64'd70);
    stall_expect_fire(70);
    // A timeout written right after reset, while the reference domain is still in reset (core
    // reset released first, reference reset four reference edges later): the value still
    // arrives and the watchdog expires in a stall.
    env.reset_dut(3, 4);
    env.gen_commit = 1;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.in.retire = 1'b1;
    env.csr_write(CsrSafeWdt, 64'd45);
    env.ticks(400);
    n = env.n_wdt_fire;
    env.start_stall();
    env.wait_active();
    env.expect_true(env.n_wdt_fire == n + 1, "timeout written during the reference reset lost");
    // With FATAL_SAFE, the expiry requests the safe state (bus idle: granted).
    env.csr_write(CsrSafeCtl, 64'h1);
    stall_expect_fire(30);
    env.ticks(20);
    env.expect_true(env.vif.core_halt === 1'b1 && env.vif.safe_grant === 1'b1,
                    "watchdog expiry with FATAL_SAFE enters the safe state");
    expect_stat(64'h2_0000, 64'h2_0000, "fatal safe-state request latched");
  endtask
endclass
