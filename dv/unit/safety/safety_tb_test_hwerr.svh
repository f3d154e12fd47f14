// safety_tb_test_hwerr (+test=hwerr): the precise hardware-error request ("Precise
// hardware-error request"). An uncorrectable trapping event in cycle d raises
// hw_err_req_o.valid in d + 1 with its address in tval, held until hw_err_ack_i; a second
// event while it is high does not replace it (but is recorded); an event in the acknowledge
// cycle sets a new request; with several ports in one cycle the lowest port wins; a
// non-trapping or correctable event requests nothing. Commit flush: a register read's request
// (source 8 or 9) ends at the flush, a register-file event in the flush cycle sets none, a
// request of no instruction (or one that such an event found waiting) stays until its
// acknowledge, an event of no instruction in the flush cycle that ends a register read's
// request sets a new one, and a register-file event in the acknowledge cycle is ended by the
// trap's flush in the next cycle. Then random events, acknowledges and flushes.
class safety_tb_test_hwerr extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task run();
    int unsigned last;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.ticks(3);
    last = env.num_ports - 1;
    put_event(last, 5'd3, 56'h00AA_0000_1008, 8'h11, SevUncorrected, 1'b1);
    env.tick();
    expect_req(1, 64'h00AA_0000_1008, "d + 1");
    env.ticks(5);
    put_event(0, 5'd3, 56'h00BB_0000_2008, 8'h12, SevFatal, 1'b1);
    env.tick();
    env.ticks(3);
    expect_req(1, 64'h00AA_0000_1008, "not replaced while pending");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "acknowledged");
    env.ticks(3);
    // Event in the acknowledge cycle: a new request.
    put_event(0, 5'd3, 56'h00CC_0000_3008, 8'h13, SevUncorrected, 1'b1);
    env.tick();
    put_event(last, 5'd2, 56'h00DD_0000_4008, 8'h14, SevUncorrected, 1'b1);
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(1, 64'h00DD_0000_4008, "event in the acknowledge cycle");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "acknowledged");
    // Lowest port first.
    for (int p = int'(env.num_ports) - 1; p >= 0; p--) begin
      put_event(p, 5'd1, 56'h00EE_0000_0000 + 56'(p * 64), 8'h0, SevUncorrected, 1'b1);
    end
    env.tick();
    expect_req(1, 64'h00EE_0000_0000, "lowest port");
    env.in.hw_ack = 1'b1;
    env.tick();
    // No request: trap without uncorrectable is not driven (asserted by the unit); a
    // non-trapping uncorrectable event and a corrected one request nothing.
    put_event(0, 5'd1, 56'h00FF_0000_0000, 8'h0, SevUncorrected, 1'b0);
    env.tick();
    put_event(0, 5'd1, 56'h00FF_0000_0040, 8'h0, SevCorrected, 1'b0);
    env.tick();
    env.ticks(3);
    expect_req(0, '0, "non-trapping events");
    env.drain();
    run_flush();
    env.drain();
    // Random events, acknowledges and flushes.
    env.gen_events = 1;
    env.trap_pct   = 50;
    env.gen_hw_ack = 1;
    env.gen_flush  = 1;
    env.ticks(5000);
    env.gen_events = 0;
    env.gen_hw_ack = 0;
    env.gen_flush  = 0;
    env.ticks(30);
    env.report();
    env.expect_true(env.m.n_hw_req > 50, "too few random hardware-error requests");
    env.expect_true(
        env.m.n_hw_flush_drop > 10 && env.m.n_hw_flush_kept > 10 && env.m.n_hw_flush_ignored > 10,
        "too few random flushes of each kind");
  endtask

  // The directed flush cases. No register-file event is driven in the cycle after a flush (the
  // issue unit reads no register in a flush cycle).
  task run_flush();
    int unsigned last;
    last = env.num_ports - 1;
    // A register read's request ends at the flush that squashes its reader.
    put_event(0, SrcIntPrf, 56'h21, 8'h1, SevUncorrected, 1'b1);
    env.tick();
    expect_req(1, 64'h21, "register read: d + 1");
    env.ticks(2);
    expect_req(1, 64'h21, "register read: waiting");
    env.in.flush = 1'b1;
    env.tick();
    expect_req(0, '0, "register read: ended by the flush");
    env.tick();
    // A register-file event in the flush cycle sets no request.
    put_event(last, SrcFpPrf, 56'h22, 8'h2, SevUncorrected, 1'b1);
    env.in.flush = 1'b1;
    env.tick();
    expect_req(0, '0, "register-file event in the flush cycle");
    env.tick();
    // A request of no instruction stays at a flush and ends at its acknowledge.
    put_event(last, SrcDcData, 56'h00AB_0000_0040, 8'h3, SevUncorrected, 1'b1);
    env.tick();
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h00AB_0000_0040, "event of no instruction: kept at the flush");
    env.tick();
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "event of no instruction: acknowledged");
    // An event of no instruction while a register read's request waits: the request stays
    // (tval the register) and a flush no longer ends it.
    put_event(0, SrcIntPrf, 56'h23, 8'h4, SevUncorrected, 1'b1);
    env.tick();
    put_event(last, SrcDcTag, 56'h00AC_0000_0000, 8'h5, SevUncorrected, 1'b1);
    env.tick();
    expect_req(1, 64'h23, "register read, then an event of no instruction: not replaced");
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h23, "register read, then an event of no instruction: kept at the flush");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "kept register read: acknowledged");
    // The flush ends a register read's request; an event of no instruction in that cycle sets
    // a new one.
    put_event(0, SrcFpPrf, 56'h24, 8'h6, SevUncorrected, 1'b1);
    env.tick();
    put_event(last, SrcDcData, 56'h00AD_0000_0008, 8'h7, SevUncorrected, 1'b1);
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h00AD_0000_0008, "event of no instruction in the flush cycle");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "event of no instruction in the flush cycle: acknowledged");
    // A register-file event in the acknowledge cycle sets a new request; the trap's flush in
    // the next cycle ends it.
    put_event(last, SrcDcData, 56'h00AE_0000_0010, 8'h8, SevUncorrected, 1'b1);
    env.tick();
    put_event(0, SrcIntPrf, 56'h25, 8'h9, SevUncorrected, 1'b1);
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(1, 64'h25, "register-file event in the acknowledge cycle");
    env.in.flush = 1'b1;
    env.tick();
    expect_req(0, '0, "register-file event in the acknowledge cycle: ended by the trap's flush");
    env.tick();
    // A flush with no request waiting sets none.
    env.in.flush = 1'b1;
    env.tick();
    expect_req(0, '0, "flush without a request");
    env.tick();
    if (env.num_ports < 2) return;
    // One cycle, a register-file event on the lower port and an event of no instruction on a
    // higher one: tval the register (lowest port), and the flush keeps the request.
    put_event(0, SrcIntPrf, 56'h26, 8'hA, SevUncorrected, 1'b1);
    put_event(last, SrcDcData, 56'h00AF_0000_0018, 8'hB, SevUncorrected, 1'b1);
    env.tick();
    expect_req(1, 64'h26, "register-file event and event of no instruction: lowest port");
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h26, "register-file event and event of no instruction: kept at the flush");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "register-file event and event of no instruction: acknowledged");
    // In a flush cycle, a register-file event on the lower port sets nothing and the event of
    // no instruction on a higher port sets the request.
    put_event(0, SrcFpPrf, 56'h27, 8'hC, SevUncorrected, 1'b1);
    put_event(last, SrcDcTag, 56'h00B0_0000_0000, 8'hD, SevUncorrected, 1'b1);
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h00B0_0000_0000, "flush cycle: the event of no instruction");
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, "flush cycle: acknowledged");
  endtask
endclass
