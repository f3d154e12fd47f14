// safety_tb_test_lost (+test=lost): requirement use case 3 at the unit. Timers off
// (msafebto = 0), a transaction whose response is lost: commit stops retiring, the watchdog
// expires, records a fatal event, FATAL_SAFE requests the safe state, halt and quiesce rise and
// the grant does not come while the transaction is open; when the response finally arrives the
// grant follows two cycles after idle, with no transaction open. Then, after a reset, with a
// bus timeout programmed: the lost response becomes an uncorrected timeout record (source 16,
// address {write, port, id}) within the timeout, the transaction stays quarantined, and a safe
// state requested by the safety manager is granted only after the late response.
class safety_tb_test_lost extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic                [63:0] info;
    logic                [63:0] addr;
    bit                         found;
    safety_tb_bus::txn_t        t;
    env.gen_commit = 1;
    env.stall_pm   = 0;
    env.wfi_pm     = 0;
    env.ticks(5);
    env.csr_write(CsrSafeWdt, 64'd60);
    env.ticks(100);
    // The lost read: commit waits for it and retires nothing.
    env.bus.lost_forever = 1;
    env.bus.open_txn(1);
    env.start_stall();
    env.wait_active();
    env.expect_true(env.n_wdt_fire == 1, "the watchdog did not expire");
    env.ticks(50);
    env.expect_true(env.vif.fault[LvlFatal] === 1'b1, "fatal output");
    env.expect_true(env.vif.core_halt === 1'b1 && env.vif.bus_quiesce === 1'b1, "halted");
    env.ticks(3000);
    env.expect_true(env.vif.safe_grant === 1'b0, "granted with the transaction open");
    found = 0;
    for (int r = 0; r < NumRecords; r++) begin
      env.read_record(r, info, addr);
      if (info == info_word(SevFatal, 5'(SrcWatchdog), 8'h0, 1) && addr == 0) found = 1;
    end
    env.expect_true(found, "no fatal watchdog record");
    // (the environment has cleared the expiry flag after seeing it rise)
    expect_stat(64'h2_4400, 64'h2_4000, "fatal, latched");
    // The response arrives at last.
    env.bus.answer_lost();
    while (!env.bus.idle()) env.tick();
    env.tick();
    env.tick();
    env.expect_true(env.vif.safe_grant === 1'b1, "no grant two cycles after idle");

    // With a bus timeout of 40 cycles.
    env.reset_dut(3);
    env.gen_commit = 1;
    env.ticks(5);
    env.csr_write(CsrSafeBto, 64'd40);
    env.ticks(3);
    env.expect_true(env.vif.bus_timeout === 16'd40, "bus_timeout_o");
    env.bus.lost_forever = 0;
    env.bus.late_lat     = 2000;
    env.bus.open_txn(1);
    t = env.bus.open_q[0];
    env.ticks(60);
    env.expect_true(env.bus.n_timeout == 1, "no timeout event");
    env.drain();
    env.read_record(0, info, addr);
    env.expect_true(info == info_word(
                    SevUncorrected, 5'(SrcBusTimeout), {1'b0, t.write, 2'(t.port), 4'(t.id)}, 1
                    ) && addr == 64'(t.addr), "timeout record");
    env.expect_true(env.vif.fault[LvlUncorr] === 1'b1, "uncorrected output");
    env.safe_req_level = 1;
    env.ticks(100);
    env.expect_true(env.vif.core_halt === 1'b1 && env.vif.safe_grant === 1'b0,
                    "quiesced, not granted while quarantined");
    while (!env.bus.idle()) env.tick();
    env.tick();
    env.tick();
    env.expect_true(env.vif.safe_grant === 1'b1, "granted after the late response");
    env.safe_req_level = 0;
    env.ticks(10);
  endtask
endclass
