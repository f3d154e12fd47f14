// safety_tb_test_fault (+test=fault): the three fault outputs and their acknowledges ("Fault
// outputs and acknowledge"). For each level: an event into the idle unit raises the output in
// d + 3 and it stays high; an acknowledge pulse clears it; an acknowledge level clears it and
// falls later; an event whose update falls in the cycle of the acknowledge edge keeps it high;
// a held-high acknowledge does not clear a later event, a new rising edge does. Uncorrected
// events also come from the bus timeout and the write-back error. FATAL_SAFE is off so that
// fatal events do not enter the safe state.
class safety_tb_test_fault extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  function err_sev_e lvl_sev(int unsigned l);
    return (l == LvlCorr) ? SevCorrected : (l == LvlUncorr) ? SevUncorrected : SevFatal;
  endfunction

  function void expect_out(int unsigned l, bit v, string what);
    if (env.vif.fault[l] !== v) begin
      env.fail($sformatf("fault output %0d: %s: expected %0d, got %0d", l, what, v, env.vif.fault[l]
               ));
    end
  endfunction

  task run();
    int unsigned s;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.ticks(3);
    for (int unsigned l = 0; l < 3; l++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        // Source: port 0, or for the uncorrected level also the timeout and write-back error.
        s = (l == LvlUncorr) ? ((k == 0) ? 0 : env.num_ports + k - 1) : 0;
        // Event in cycle d: output low in d + 1 and d + 2, high from d + 3.
        put_event(s, 5'(l), 56'h100 * 56'(l + 1) + 56'(k), 8'(k), lvl_sev(l));
        env.tick();
        expect_out(l, 0, "d + 1");
        env.tick();
        expect_out(l, 0, "d + 2");
        env.tick();
        expect_out(l, 1, "d + 3");
        env.ticks(10);
        expect_out(l, 1, "held until acknowledged");
        // One-cycle acknowledge pulse: low from the next cycle.
        env.ack_level[l] = 1;
        env.in.ack[l] = 1'b1;
        env.tick();
        env.ack_level[l] = 0;
        env.tick();
        expect_out(l, 0, "after an acknowledge pulse");
        env.ticks(3);
        // Acknowledge as a level, falling later.
        put_event(s, 5'(l), 56'h100 * 56'(l + 1) + 56'(k), 8'(k), lvl_sev(l));
        env.tick();
        env.ticks(4);
        expect_out(l, 1, "second event");
        env.ack_level[l] = 1;
        env.in.ack[l] = 1'b1;
        env.ticks(2);
        expect_out(l, 0, "acknowledge level");
        env.ticks(5);
        env.ack_level[l] = 0;
        env.in.ack[l] = 1'b0;
        env.ticks(2);
        expect_out(l, 0, "acknowledge level fell");
      end
      // An update at the edge of the acknowledge: event in d, acknowledge rises in d + 2.
      put_event(0, 5'(l), 56'h1000 + 56'(l), 8'h0, lvl_sev(l));
      env.tick();
      env.tick();
      env.ack_level[l] = 1;
      env.in.ack[l] = 1'b1;
      env.tick();
      env.ack_level[l] = 0;
      env.ticks(2);
      expect_out(l, 1, "event at the acknowledge edge keeps the output");
      env.ticks(5);
      expect_out(l, 1, "still high");
      // Held-high acknowledge: clears once, a later event stays.
      env.ack_level[l] = 1;
      env.in.ack[l] = 1'b1;
      env.ticks(2);
      expect_out(l, 0, "held acknowledge, first edge");
      put_event(0, 5'(l), 56'h1000 + 56'(l), 8'h0, lvl_sev(l));
      env.tick();
      env.ticks(20);
      expect_out(l, 1, "held acknowledge does not clear a later event");
      env.ack_level[l] = 0;
      env.in.ack[l] = 1'b0;
      env.ticks(3);
      expect_out(l, 1, "acknowledge fell");
      env.ack_level[l] = 1;
      env.in.ack[l] = 1'b1;
      env.ticks(2);
      expect_out(l, 0, "new rising edge");
      env.ack_level[l] = 0;
      env.in.ack[l] = 1'b0;
      env.ticks(2);
    end
    // Levels are independent: all three raised, one acknowledged.
    put_event(0, 5'd1, 56'h2000, 8'h0, SevCorrected);
    if (env.num_ports > 1) put_event(1, 5'd1, 56'h2040, 8'h0, SevFatal);
    else put_event(env.num_ports, 5'd1, 56'h10, 8'h0, SevUncorrected);
    env.tick();
    put_event(env.num_ports + 1, 5'd1, 56'h2080, 8'h0, SevUncorrected);
    env.tick();
    env.drain();
    env.ack_level[LvlUncorr] = 1;
    env.in.ack[LvlUncorr] = 1'b1;
    env.ticks(2);
    expect_out(LvlUncorr, 0, "acknowledged level");
    expect_out(LvlCorr, 1, "other level untouched");
    // Random acknowledges with random events for a while.
    env.ack_level[LvlUncorr] = 0;
    env.gen_events = 1;
    env.fatal_with_safe = 0;
    env.gen_acks = 1;
    env.ticks(5000);
    env.gen_events = 0;
    env.gen_acks   = 0;
    env.ticks(30);
  endtask
endclass
