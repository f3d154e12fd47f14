// safety_tb_test_latency (+test=latency): latency from detection to record and fault output
// ("Records", latency paragraph; requirement use case 2, "within 16 cycles of detection").
// A single event of every source into the idle unit: record valid and fault output in d + 3.
// Then every source at once, with one marked source of its own severity, for each source in
// turn and at several arbiter positions: the marked source's fault output must be high by
// d + 2 + NumSrc and by d + 16; the largest latency is printed.
class safety_tb_test_latency extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  // Clear records and flags, acknowledge every output, wait until idle.
  task quiesce_unit();
    env.drain();
    env.csr_write(CsrSafeClr, 64'h7FF);
    for (int l = 0; l < 3; l++) env.in.ack[l] = 1'b1;
    env.tick();
    env.ticks(3);
    for (int l = 0; l < 3; l++) begin
      if (env.vif.fault[l] !== 1'b0) env.fail("fault output still high before a measurement");
    end
  endtask

  // Poll msafestat (valid low) in the next cycle.
  function void poll();
    env.in.csr_valid = 1'b0;
    env.in.csr_addr  = CsrSafeStat;
    env.in.csr_write = 1'b0;
  endfunction

  task run();
    int unsigned nsrc;
    logic [1:0] lvl;
    int unsigned lat;
    int unsigned worst;
    int unsigned n;
    nsrc = env.num_ports + 3;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.ticks(3);
    // Single events.
    for (int unsigned s = 0; s < num_event_src(); s++) begin
      quiesce_unit();
      put_event(s, 5'(s % 16), 56'h7000 + 56'(s), 8'h5A, SevUncorrected);
      poll();
      env.tick();  // drives d; now in d + 1
      env.expect_true(env.vif.fault[LvlUncorr] === 1'b0, "early output in d + 1");
      poll();
      env.tick();  // drives d + 1; now in d + 2
      env.expect_true(env.vif.fault[LvlUncorr] === 1'b0, "early output in d + 2");
      env.expect_true(env.rsp.rdata[0] === 1'b0, "early record in d + 1");
      poll();
      env.tick();  // drives d + 2; now in d + 3
      env.expect_true(env.vif.fault[LvlUncorr] === 1'b1, $sformatf(
                      "source %0d: no output in d + 3", s));
      env.expect_true(env.rsp.rdata[0] === 1'b0, "early record in d + 2");
      poll();
      env.tick();  // drives d + 3
      env.expect_true(env.rsp.rdata[0] === 1'b1, $sformatf("source %0d: no record in d + 3", s));
    end
    // Every source at once, one marked.
    worst = 0;
    n     = 0;
    for (int unsigned rep = 0; rep < 3; rep++) begin
      for (int unsigned x = 0; x < num_event_src(); x++) begin
        quiesce_unit();
        // Move the arbiter: one event on source rep (a different position each round).
        if (rep > 0) begin
          put_event(rep % num_event_src(), 5'd0, 56'h6000, 8'h0, SevCorrected);
          env.tick();
          quiesce_unit();
        end
        for (int unsigned s = 0; s < num_event_src(); s++) begin
          if (s < env.num_ports) begin
            put_event(s, 5'(s % 16), 56'h8000 + 56'(s * 64), 8'(s),
                      (s == x) ? SevFatal : SevCorrected);
          end else if (x >= env.num_ports ? s == x : 1) begin
            put_event(s, 5'd0, 56'h8000 + 56'(s * 64), 8'(s), SevUncorrected);
          end
        end
        lvl = (x < env.num_ports) ? 2'(LvlFatal) : 2'(LvlUncorr);
        env.tick();  // d
        lat = 1;
        while (env.vif.fault[lvl] !== 1'b1) begin
          env.tick();
          lat++;
          if (lat > 40) env.fail($sformatf("marked source %0d: no output after 40 cycles", x));
        end
        if (lat > 2 + nsrc || lat > 16) begin
          env.fail(
              $sformatf(
              "marked source %0d: output in d + %0d (limit d + %0d and d + 16)", x, lat, 2 + nsrc));
        end
        if (lat > worst) worst = lat;
        n++;
      end
    end
    $display("tb_elm_safety: latency: event to record and fault output d + 3 alone;");
    $display(
        "tb_elm_safety: latency: every source at once, worst d + %0d over %0d runs (%0d sources)",
        worst, n, nsrc);
  endtask
endclass
