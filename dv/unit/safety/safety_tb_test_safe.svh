// safety_tb_test_safe (+test=safe): safe-state sequencing ("Safe-state sequencing"). With the
// bus idle: halt and quiesce one cycle after the request, the grant two cycles after the first
// usable idle cycle (the first quiesce cycle is never used); with transactions open: the grant
// two cycles after bus_idle_i rises; idle for one cycle only does not grant; the request
// falling in SafeQuiesce or SafeGranted releases everything; a fatal event with FATAL_SAFE
// enters the safe state without the request and holds it until reset; with FATAL_SAFE clear
// it does not. Then random requests against the bus model for a while.
class safety_tb_test_safe extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  function void expect_seq(bit halt, bit grant, string what);
    if (env.vif.core_halt !== halt || env.vif.bus_quiesce !== halt ||
        env.vif.safe_grant !== grant) begin
      env.fail($sformatf(
               "%s: halt %0d quiesce %0d grant %0d, expected halt and quiesce %0d grant %0d",
               what,
               env.vif.core_halt,
               env.vif.bus_quiesce,
               env.vif.safe_grant,
               halt,
               grant
               ));
    end
  endfunction

  task run();
    env.ticks(5);
    // Bus idle: request in cycle r; halt from r + 1; grant from r + 4 (idle in r + 2, r + 3).
    env.idle_force     = 1;
    env.safe_req_level = 1;
    env.in.safe_req    = 1'b1;
    env.tick();
    expect_seq(1, 0, "r + 1");
    env.tick();
    expect_seq(1, 0, "r + 2");
    env.tick();
    expect_seq(1, 0, "r + 3");
    env.tick();
    expect_seq(1, 1, "r + 4");
    env.ticks(10);
    expect_seq(1, 1, "held");
    env.safe_req_level = 0;
    env.in.safe_req    = 1'b0;
    env.tick();
    expect_seq(0, 0, "released");
    env.ticks(5);
    // Bus busy: grant two cycles after idle rises.
    env.idle_force     = 0;
    env.safe_req_level = 1;
    env.in.safe_req    = 1'b1;
    env.in.bus_idle    = 1'b0;
    env.ticks(10);
    expect_seq(1, 0, "busy");
    env.idle_force  = 1;
    env.in.bus_idle = 1'b1;
    env.tick();
    expect_seq(1, 0, "idle + 1");
    env.tick();
    expect_seq(1, 1, "idle + 2");
    env.safe_req_level = 0;
    env.in.safe_req    = 1'b0;
    env.ticks(3);
    // Idle for single cycles only: never granted.
    env.safe_req_level = 1;
    env.in.safe_req    = 1'b1;
    env.idle_force     = 0;
    env.in.bus_idle    = 1'b0;
    env.ticks(3);
    for (int i = 0; i < 40; i++) begin
      env.idle_force  = i % 2;
      env.in.bus_idle = 1'(i % 2);
      env.tick();
      expect_seq(1, 0, "idle in single cycles");
    end
    // Idle in the first quiesce cycle only.
    env.safe_req_level = 0;
    env.in.safe_req    = 1'b0;
    env.idle_force     = 1;
    env.in.bus_idle    = 1'b1;
    env.ticks(3);
    env.safe_req_level = 1;
    env.in.safe_req    = 1'b1;
    env.tick();  // r: idle
    env.idle_force  = 1;
    env.in.bus_idle = 1'b1;
    env.tick();  // r + 1: first quiesce cycle, idle (not usable)
    env.idle_force  = 0;
    env.in.bus_idle = 1'b0;
    env.tick();  // r + 2: busy
    env.idle_force  = 1;
    env.in.bus_idle = 1'b1;
    env.tick();  // r + 3: idle
    expect_seq(1, 0, "r + 4, one usable idle cycle");
    env.tick();  // r + 4: idle
    expect_seq(1, 1, "r + 5, two usable idle cycles");
    // Request falls in SafeQuiesce.
    env.safe_req_level = 0;
    env.in.safe_req    = 1'b0;
    env.ticks(3);
    env.safe_req_level = 1;
    env.in.safe_req    = 1'b1;
    env.idle_force     = 0;
    env.in.bus_idle    = 1'b0;
    env.ticks(4);
    env.safe_req_level = 0;
    env.in.safe_req    = 1'b0;
    env.tick();
    expect_seq(0, 0, "request fell in SafeQuiesce");
    env.idle_force = -1;
    env.ticks(5);
    // FATAL_SAFE clear: a fatal event does not enter the safe state.
    env.csr_write(CsrSafeCtl, 64'h0);
    put_event(0, 5'd3, 56'h4000, 8'h0, SevFatal);
    env.tick();
    env.drain();
    env.ticks(10);
    expect_seq(0, 0, "fatal without FATAL_SAFE");
    expect_stat(64'h2_0000, 64'h0, "no fatal latch");
    // Random requests and a bus with traffic for a while.
    env.bus.open_pct = 30;
    env.bus.max_lat  = 30;
    env.gen_safe     = 1;
    env.ticks(20000);
    env.expect_true(env.m.n_grant > 5, "too few grants with random requests");
    env.gen_safe       = 0;
    env.safe_req_level = 0;
    env.ticks(5);
    // FATAL_SAFE set: the fatal event latches the request until reset.
    env.csr_write(CsrSafeCtl, 64'h1);
    put_event(0, 5'd3, 56'h4040, 8'h0, SevFatal);
    env.tick();
    env.drain();
    env.ticks(200);
    expect_seq(1, 1, "fatal with FATAL_SAFE: safe state granted");
    expect_stat(64'h2_0000, 64'h2_0000, "fatal latch");
    env.safe_req_level = 1;
    env.ticks(20);
    env.safe_req_level = 0;
    env.ticks(20);
    expect_seq(1, 1, "latched request stays");
    env.reset_dut(4);
    env.ticks(5);
    expect_seq(0, 0, "reset releases the latched request");
  endtask
endclass
