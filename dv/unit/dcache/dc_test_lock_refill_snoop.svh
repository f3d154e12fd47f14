// dc_test_lock_refill_snoop.svh: D-cache unit test +test=lock_refill_snoop.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=lock_refill_snoop: the walker port's A/D lock waits for an open snoop that itself waits
// for a refill (doc/units/dcache.rst, "Line holds": a hold is granted only while no snoop is
// open; a hold waits for at most one snoop, the one open at the request, whose waits are for
// refills, write-backs, the sweep and the L2's rsp_ready). Each round: a load of an absent line
// x misses (refill latency LrsLatMin to LrsLatMax cycles), a Clean or CleanInvalidate of x is
// accepted while that refill is outstanding (the snoop waits for it), and then a walker
// compare-and-set of a PTE in another line is queued.
// Checks per round, after both are done (cycles are the testbench's sample cycles; the lock is
// ptw_lock_valid_o of the walker port): the lock is taken only after the snoop's response
// handshake, the compare-and-set writes (the walker-port agent checks its answer), the snoop
// agent checks the response; a clean sweep at the end checks memory against the reference. The
// case: the compare-and-set is queued while the snoop waits in SnpWait for the refill of its
// line (elm_dcache_snoop's waiting_o and the MSHR state, read through hierarchy), in every round.
// ---------------------------------------------------------------------------------------------
localparam int unsigned LrsRounds = 12;
localparam int unsigned LrsLatMin = 60;  // refill latency of the snooped line (cycles)
localparam int unsigned LrsLatMax = 160;

task automatic test_lock_refill_snoop();
  dc_tb_op op;
  dc_tb_op touch;
  u64 x, pte, cur, swap, t0, rsp_at, lock_first, acc;
  int unsigned rsp0, n_case;
  bit answered, lock_seen, waiting;
  elm_bus_pkg::snoop_op_e sop;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  n_case        = 0;
  for (int unsigned r = 0; r < LrsRounds; r++) begin
    x   = DirBase + 64'h3c0000 + 64'(r) * 4096 + 64'(8 + r) * 64;
    pte = DirBase + 64'h3e0000 + 64'(r) * 64 + 64'(8 * (r % 8));
    sop = (r % 2 == 0) ? elm_bus_pkg::SnoopClean : elm_bus_pkg::SnoopCleanInvalidate;
    run_op(TbStore, pte, 3, 64'h0000_0000_2000_0c01 | (64'(r) << 40), op);
    wait_idle($sformatf("lock_refill_snoop round %0d: before the miss", r));
    cur  = rf.drained.get(pte);
    swap = cur | 64'hc0;
    refill_axi.set_fixed(rng.range(LrsLatMin, LrsLatMax));
    // the miss of x: its refill is outstanding from here on
    touch = gen.make(TbLoad, x, 3, 0);
    gen.queue.push_back(touch);
    t0 = now;
    while (touch.state != StWaitMshr) begin
      step();
      if (now - t0 > 2000) sb.fail($sformatf("lock_refill_snoop round %0d: no miss of %h", r, x));
    end
    // the snoop of x, accepted while the refill is outstanding
    snp.directed = 1'b1;
    snp.start(sop, x >> 6);
    while (snp.cur_valid) begin
      step();
      if (now - t0 > 2000) sb.fail($sformatf("lock_refill_snoop round %0d: snoop not accepted", r));
    end
    acc = now;
    rsp0 = snp.n_rsp;
    waiting = u_dut.u_snoop.waiting_o && (dc_status.busy != '0);
    if (waiting) n_case++;
    pw.cas(pte, cur, swap);
    answered   = 1'b0;
    lock_seen  = 1'b0;
    rsp_at     = 0;
    lock_first = 0;
    while (!(pw.idle() && snp.idle() && touch.state == StDone)) begin
      step();
      if (!answered && snp.n_rsp != rsp0) begin
        answered = 1'b1;
        rsp_at   = now;
      end
      // the lock level of the cycle sampled next (as in ad_snoop)
      if (ptw_lock_valid && !lock_seen) begin
        lock_seen  = 1'b1;
        lock_first = now + 1;
      end
      if (now - t0 > 50000) begin
        sb.fail($sformatf("lock_refill_snoop round %0d: compare-and-set or snoop not done", r));
      end
    end
    $display("[%0d] lock_refill_snoop round %0d: %s of %h accepted %0d (%s), answered %0d; %s %0d",
             now, r, sop.name(), x, acc, waiting ? "waiting for its refill" : "not waiting",
             rsp_at, "A/D lock from", lock_first);
    if (!lock_seen) sb.fail($sformatf("lock_refill_snoop round %0d: no A/D lock seen", r));
    if (lock_first - 1 <= rsp_at) begin
      sb.fail($sformatf(
              "lock_refill_snoop round %0d: A/D lock taken in cycle %0d, %s %0d answered in %0d",
              r,
              lock_first - 1,
              "the snoop accepted in",
              acc,
              rsp_at
              ));
    end
    if (pw.last_req.op != elm_mmu_pkg::PtwCas || !pw.last_rsp.cas_ok) begin
      sb.fail($sformatf("lock_refill_snoop round %0d: the compare-and-set did not write", r));
    end
    wait_idle($sformatf("lock_refill_snoop round %0d: after the case", r));
  end
  refill_axi.lat_min   = 2;
  refill_axi.lat_max   = lat;
  refill_axi.ready_pct = ready;
  do_clean("after the lock_refill_snoop rounds");
  $display("[%0d] lock_refill_snoop: %0d of %0d rounds queued the compare-and-set while the %s",
           now, n_case, LrsRounds, "snoop waited for its refill");
  if (n_case != LrsRounds) begin
    sb.fail($sformatf("case not reached in %0d of %0d rounds", LrsRounds - n_case, LrsRounds));
  end
endtask
