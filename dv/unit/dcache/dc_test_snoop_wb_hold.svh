// dc_test_snoop_wb_hold.svh: D-cache unit test +test=snoop_wb_hold.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=snoop_wb_hold: a snoop of a line whose eviction's write-back waits at AW
// (doc/integration.rst, "Snoop channel": every write-back of the line in the write-back buffer
// has its B before the response, and a snoop that finds its line there answers hit = dirty =
// 1, its error in resp; hit = 0 means no copy and no write-back in flight). Each round uses a
// set of its own: a store dirties line x, stores to other lines of the set 4 KiB apart fill
// its ways, and with the write port holding AWREADY low, further stores 4 KiB apart evict
// dirty lines until x's write-back AW waits on the port (the AWs of other lines are let
// through). The line is touched again (a load of x: its refill is allocated and waits for the
// write-back's B), then the L2 model sends Clean or CleanInvalidate of x; AWREADY stays low
// for HoldMin to HoldMax cycles from x's AW, at random. Half of the rounds use lines whose
// write-backs are answered SLVERR (WrErrBase; their stored data is lost with the error, so
// the refetched line holds memory's old bytes and is not checked against the stores).
// Checks per round: the response is hit 1, dirty 1, and ERROR exactly when x's write-back got
// SLVERR; the snoop model's checks (dirty only after the write-back's B, memory equal to the
// cache's data at an OKAY response); bus_err_irq_o once per failed write-back. The case: the
// snoop is accepted while x's AW is held and the touch's refill waits (DcMiss), in every round.
// ---------------------------------------------------------------------------------------------
localparam int unsigned HoldMin = 20;  // AWREADY held low from the AW of x (cycles)
localparam int unsigned HoldMax = 60;
localparam int unsigned HoldRounds = 24;

// The write-back AW of line addr is valid on the port, not yet accepted.
function automatic bit wb_aw_waiting(u64 addr);
  return wb_req.aw_valid && ((u64'(wb_req.aw.addr) >> 6) == (addr >> 6));
endfunction

task automatic test_snoop_wb_hold();
  dc_tb_op op;
  dc_tb_op touch;
  u64 x, t0, t_aw, t_acc;
  int unsigned n_case, n_err, irq0, berr0, k, hold;
  bit err_line, cinv;
  string b_name, exp_resp;
  elm_bus_pkg::snoop_op_e sop;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  refill_axi.set_fixed(6);
  wb_axi.set_fixed(12);
  n_case = 0;
  n_err  = 0;
  irq0   = sb.irq_seen;
  berr0  = sb.irq_expected;
  for (int unsigned r = 0; r < HoldRounds; r++) begin
    int unsigned set;
    set = 2 * r + 1;
    err_line = rng.chance(50);
    cinv = rng.chance(50);
    sop = cinv ? elm_bus_pkg::SnoopCleanInvalidate : elm_bus_pkg::SnoopClean;
    hold = rng.range(HoldMin, HoldMax);
    x = (err_line ? WrErrBase + 64'(r % 16) * 4096 : DirBase + 64'h100000) + 64'(set) * 64;
    // the stored data of a line whose write-back fails is lost: its refetch is not checked
    if (err_line) sb.lost[x>>6] = 1'b1;
    b_name   = "OKAY";
    exp_resp = "OKAY";
    if (err_line) begin
      b_name   = "SLVERR";
      exp_resp = "ERROR";
    end
    run_op(TbStore, x + 8, 3, 64'h6b6b_0000_0000_0000 | 64'(r), op);
    for (int unsigned w = 1; w < NumWays; w++) begin
      run_op(TbStore, DirBase + 64'h200000 + 64'(w) * 4096 + 64'(set) * 64 + 16, 3,
             64'h6c6c_0000_0000_0000 | 64'(r * 16 + w), op);
    end
    wait_idle("before the eviction");
    step(20);
    // evict dirty lines of the set with AWREADY low until x's write-back waits at AW
    wb_axi.aw_block = 1'b1;
    k = NumWays;
    t0 = now;
    while (!wb_aw_waiting(
        x
    )) begin
      if (lsu.idle()) begin
        gen.push(TbStore, DirBase + 64'h200000 + 64'(k) * 4096 + 64'(set) * 64 + 24, 3,
                 64'h6d6d_0000_0000_0000 | 64'(r * 64 + k));
        k++;
      end
      // another line's write-back at the port goes through
      wb_axi.aw_block = !(wb_req.aw_valid && !wb_aw_waiting(x));
      step();
      if (now - t0 > 5000 || k > 4 * NumWays) begin
        sb.fail($sformatf(
                "round %0d: no write-back of line %h after %0d evicting stores", r, x, k - NumWays
                ));
      end
    end
    wb_axi.aw_block = 1'b1;
    t_aw = now;
    // the line is touched again: its refill is allocated and waits for the write-back's B
    touch = gen.make(TbLoad, x + 8, 3, 0);
    gen.queue.push_back(touch);
    while (touch.state != StWaitMshr && now - t_aw < u64'(hold) - 8) step();
    snp.directed = 1'b1;
    snp.start(sop, x >> 6);
    while (snp.cur_valid && now - t_aw < u64'(hold)) step();
    t_acc = now;
    if (!snp.cur_valid && wb_aw_waiting(x) && touch.state == StWaitMshr) n_case++;
    else begin
      $display("[%0d] round %0d: case not reached (snoop accepted %b, AW waiting %b, load %s)",
               now, r, !snp.cur_valid, wb_aw_waiting(x), touch.state.name());
    end
    while (now - t_aw < u64'(hold)) step();
    wb_axi.aw_block = 1'b0;
    t0 = now;
    while (!snp.idle()) begin
      step();
      if (now - t0 > 20000) sb.fail($sformatf("round %0d: snoop of %h not answered", r, x));
    end
    $display(
        "[%0d] round %0d: %s of %h, its write-back's AW held %0d cycles, B %s: %s %b %s %b %s %s",
        now, r, sop.name(), x, hold, b_name, "hit", snp.last_rsp.hit, "dirty", snp.last_rsp.dirty,
        "resp", snp.last_rsp.resp.name());
    if (!snp.last_rsp.hit || !snp.last_rsp.dirty ||
        ((snp.last_rsp.resp == elm_bus_pkg::SnoopRespError) != err_line)) begin
      sb.fail($sformatf(
              "snoop %s of line %h, accepted in cycle %0d while its write-back waited at AW %s%s%s",
              sop.name(),
              x,
              t_acc,
              $sformatf(
                  "(B %s): answered hit %b dirty %b resp %s",
                  b_name,
                  snp.last_rsp.hit,
                  snp.last_rsp.dirty,
                  snp.last_rsp.resp.name()
              ),
              ", expected hit 1 dirty 1 resp ",
              exp_resp
              ));
    end
    if (err_line) n_err++;
    wait_idle("after the snoop");
  end
  $display("[%0d] snoop_wb_hold: %0d of %0d rounds reached the case (%0d with SLVERR)", now,
           n_case, HoldRounds, n_err);
  if (n_case != HoldRounds) begin
    sb.fail($sformatf("case not reached in %0d of %0d rounds", HoldRounds - n_case, HoldRounds));
  end
  if (n_err == 0 || n_err == HoldRounds) sb.fail("rounds with and without SLVERR not both run");
  if (sb.irq_seen - irq0 != sb.irq_expected - berr0 || sb.irq_expected - berr0 != n_err) begin
    sb.fail($sformatf(
            "bus_err_irq_o pulsed %0d cycles for %0d write-back errors (%0d rounds with SLVERR)",
            sb.irq_seen - irq0,
            sb.irq_expected - berr0,
            n_err
            ));
  end
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the held write-backs");
endtask
