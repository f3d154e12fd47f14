// safety_tb_test_hwerr (+test=hwerr): the precise hardware-error request ("Precise
// hardware-error request"). An uncorrectable trapping event in cycle d raises
// hw_err_req_o.valid in d + 1 with its address in tval, held until hw_err_ack_i; a second
// event while it is high does not replace it (but is recorded); an event in the acknowledge
// cycle sets a new request; with several ports in one cycle the lowest port wins; a
// non-trapping or correctable event requests nothing.
class safety_tb_test_hwerr extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  function void expect_req(bit v, logic [63:0] tval, string what);
    if (env.vif.hw_err_req.valid !== v || (v && env.vif.hw_err_req.tval !== tval)) begin
      env.fail($sformatf(
               "%s: hw_err_req_o valid %0d tval %h, expected %0d %h",
               what,
               env.vif.hw_err_req.valid,
               env.vif.hw_err_req.tval,
               v,
               tval
               ));
    end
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
    // Random events and acknowledges.
    env.gen_events = 1;
    env.trap_pct   = 50;
    env.gen_hw_ack = 1;
    env.ticks(5000);
    env.gen_events = 0;
    env.gen_hw_ack = 0;
    env.ticks(30);
    env.expect_true(env.m.n_hw_req > 50, "too few random hardware-error requests");
  endtask
endclass
