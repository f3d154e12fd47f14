// dc_test_ad_snoop.svh: D-cache unit test +test=ad_snoop.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=ad_snoop: a snoop of the PTE line against the walker port's A/D compare-and-set
// (doc/units/dcache.rst, "Line holds"). A walker compare-and-set of a PTE (A and D set, the
// compare value the PTE's value, so it succeeds) and a Clean or CleanInvalidate of the PTE's
// line, the snoop started from 3 cycles before to 12 cycles after the compare-and-set is
// queued, the line dirty, clean or absent before. Checks, per case, from the rules of that
// section (cycles are the testbench's sample cycles; the lock is ptw_lock_valid_o of the walker
// port, the snoop open from the cycle after its request handshake to its response handshake):
// * grant: the lock is never taken while a snoop is open; a snoop accepted in the cycle the
//   lock is taken finds the hold (the lock's first cycle at most one cycle after the
//   acceptance);
// * held snoop: a snoop open while the lock is held gives no response and no invalidation
//   notice until the lock has ended, is answered within AdSnoopRspBound cycles of its end, and
//   is ordered after the compare-and-set's write: it answers hit and dirty (the write made the
//   line dirty) and memory holds the written PTE after the response;
// * snoop first: a snoop answered before the lock is taken answers for the line as it was
//   (dirty: hit dirty; clean: hit, not dirty; absent: no hit), and memory holds the PTE before
//   the compare-and-set;
// * the walker-port agent checks the compare-and-set's answer (cas_ok, rdata) and the snoop
//   agent every response; a clean sweep at the end checks memory against the reference.
// Both orders must occur (a snoop held by the lock, a lock waiting for a snoop); the cases with
// the snoop accepted in the lock's take cycle are counted.
// ---------------------------------------------------------------------------------------------
localparam u64 AdSnoopRspBound = 400;  // lock end to the held snoop's response (write-back)

int unsigned ad_snp_held = 0;  // snoop open while the lock was held
int unsigned ad_snp_first = 0;  // snoop answered before the lock was taken
int unsigned ad_snp_same = 0;  // snoop accepted in the lock's take cycle
int unsigned ad_snp_after = 0;  // snoop accepted after the lock ended

task automatic ad_snoop_case(u64 pte, int unsigned state, elm_bus_pkg::snoop_op_e sop, int k,
                             string what);
  dc_tb_op op;
  u64 cur, swap, t0, acc, rsp_at, notice_at, lock_first, lock_last, tnow;
  int unsigned rsp0, not0;
  bit accepted, answered, noticed, lock_seen, cas_queued, snp_started;
  bit exp_hit, exp_dirty;
  // the line's state before the case
  run_op(TbStore, pte, 3, 64'h0000_0000_2000_0c01 | (64'(state) << 32) | (64'(k + 8) << 40), op);
  if (state == 1)
    snoop_run(elm_bus_pkg::SnoopClean, pte, 1'b1, 1'b1, 1'b0, {what, ": clean first"});
  if (state == 2) begin
    snoop_run(elm_bus_pkg::SnoopCleanInvalidate, pte, 1'b1, 1'b1, 1'b0, {what, ": drop first"});
  end
  wait_idle({what, ": before the compare-and-set"});
  cur = rf.drained.get(pte);
  swap = cur | 64'hc0;
  rsp0 = snp.n_rsp;
  not0 = snp.n_notices;
  accepted = 1'b0;
  answered = 1'b0;
  noticed = 1'b0;
  lock_seen = 1'b0;
  cas_queued = 1'b0;
  snp_started = 1'b0;
  acc = 0;
  rsp_at = 0;
  notice_at = 0;
  lock_first = 0;
  lock_last = 0;
  // the compare-and-set's own write into the snooped line is not a drain under the freeze
  snp.held = 1'b1;
  t0 = now;
  for (int c = -3; !(cas_queued && snp_started && pw.idle() && snp.idle()); c++) begin
    if (c == 0) begin
      pw.cas(pte, cur, swap);
      cas_queued = 1'b1;
    end
    if (c == k) begin
      snp.directed = 1'b1;
      snp.start(sop, pte >> 6);
      snp_started = 1'b1;
    end
    step();
    // snoop events of the sample cycle now; the lock level of the cycle sampled next
    if (!accepted && snp_started && !snp.cur_valid) begin
      accepted = 1'b1;
      acc = (snp.open_q.size() != 0) ? snp.open_q[snp.open_q.size()-1].accepted : now;
    end
    if (!answered && snp.n_rsp != rsp0) begin
      answered = 1'b1;
      rsp_at = now;
      exp_hit = snp.last_rsp.hit;
      exp_dirty = snp.last_rsp.dirty;
      if (lock_seen && lock_last >= now) begin
        sb.fail($sformatf("%s: snoop answered in cycle %0d while the A/D lock is held", what, now));
      end
      // memory after the response, against the order the lock and the snoop took
      if (lock_seen && axi_mem.get(pte) != swap) begin
        sb.fail($sformatf(
                "%s: snoop held by the A/D lock answered, memory holds %h, not the written PTE %h",
                what,
                axi_mem.get(
                    pte
                ),
                swap
                ));
      end
      if (!lock_seen && axi_mem.get(pte) != cur) begin
        sb.fail($sformatf(
                "%s: snoop answered before the A/D lock, memory holds %h, not the PTE %h",
                what,
                axi_mem.get(
                    pte
                ),
                cur
                ));
      end
    end
    if (!noticed && snp.n_notices != not0) begin
      noticed   = 1'b1;
      notice_at = now;
      if (lock_seen && lock_last >= now) begin
        sb.fail($sformatf(
                "%s: invalidation notice in cycle %0d while the A/D lock is held", what, now));
      end
    end
    tnow = now + 1;
    if (ptw_lock_valid) begin
      if (!lock_seen) begin
        lock_seen  = 1'b1;
        lock_first = tnow;
        // grant: no snoop open in the take cycle (tnow - 1)
        if (accepted && acc + 1 < tnow && !answered) begin
          sb.fail($sformatf(
                  "%s: A/D lock taken in cycle %0d while the snoop accepted in cycle %0d is open",
                  what,
                  tnow - 1,
                  acc
                  ));
        end
        if (answered && rsp_at + 1 >= tnow) begin
          sb.fail($sformatf(
                  "%s: A/D lock taken in cycle %0d, the cycle of the snoop's response (%0d)",
                  what,
                  tnow - 1,
                  rsp_at
                  ));
        end
      end
      lock_last = tnow;
    end
    if (now - t0 > 50000) sb.fail({what, ": compare-and-set or snoop not done"});
  end
  snp.held = 1'b0;
  if (!lock_seen) sb.fail({what, ": no A/D lock seen for the compare-and-set"});
  if (pw.last_req.op != elm_mmu_pkg::PtwCas || !pw.last_rsp.cas_ok) begin
    sb.fail({what, ": the compare-and-set did not write"});
  end
  if (lock_seen && acc + 1 <= lock_last && rsp_at >= lock_first) begin
    // the snoop was open while the lock was held (or accepted in its take cycle)
    ad_snp_held++;
    if (acc + 1 == lock_first) ad_snp_same++;
    if (rsp_at - lock_last > AdSnoopRspBound) begin
      sb.fail($sformatf(
              "%s: held snoop answered %0d cycles after the A/D lock ended (bound %0d)",
              what,
              rsp_at - lock_last,
              AdSnoopRspBound
              ));
    end
    if (!exp_hit || !exp_dirty) begin
      sb.fail($sformatf(
              "%s: snoop held by the A/D lock answered hit %b dirty %b, not after the write",
              what,
              exp_hit,
              exp_dirty
              ));
    end
  end else if (lock_seen && rsp_at >= lock_first) begin
    // accepted after the lock ended: ordered after the write
    ad_snp_after++;
    if (!exp_hit || !exp_dirty) begin
      sb.fail($sformatf(
              "%s: snoop after the A/D lock answered hit %b dirty %b, not after the write",
              what,
              exp_hit,
              exp_dirty
              ));
    end
  end else begin
    ad_snp_first++;
    if (exp_hit != (state != 2) || exp_dirty != (state == 0)) begin
      sb.fail($sformatf(
              "%s: snoop answered before the A/D lock with hit %b dirty %b (line %s before)",
              what,
              exp_hit,
              exp_dirty,
              (state == 0) ? "dirty" : (state == 1) ? "clean" : "absent"
              ));
    end
  end
  $display(
      "[%0d] %s: snoop accepted %0d, answered %0d (hit %b dirty %b), lock %0d..%0d, notice %0d",
      now, what, acc, rsp_at, exp_hit, exp_dirty, lock_first, lock_last, notice_at);
  wait_idle({what, ": after the case"});
endtask

task automatic test_ad_snoop();
  string states[3] = '{"dirty", "clean", "absent"};
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  for (int unsigned st = 0; st < 3; st++) begin
    for (int unsigned c = 0; c < 2; c++) begin
      for (int k = -3; k <= 12; k++) begin
        u64 pte;
        int line;  // line of the case in its page (signed: k starts at -3)
        elm_bus_pkg::snoop_op_e sop;
        sop  = (c == 0) ? elm_bus_pkg::SnoopClean : elm_bus_pkg::SnoopCleanInvalidate;
        line = 16 * int'(c) + k + 3;
        pte  = DirBase + 64'hd0000 + 64'(st) * 4096 + 64'(line) * 64 + 64'(8 * (k & 7));
        ad_snoop_case(
            pte, st, sop, k, $sformatf(
            "PTE %h (%s), %s %0d cycles after the compare-and-set", pte, states[st], sop.name(), k
            ));
      end
    end
  end
  $display("[%0d] ad_snoop: held by the lock %0d (accepted in its take cycle %0d), %s %0d, %s %0d",
           now, ad_snp_held, ad_snp_same, "answered before the lock", ad_snp_first,
           "accepted after it", ad_snp_after);
  pw.report("compare-and-set against snoops");
  snp.report("ad_snoop");
  if (ad_snp_held == 0) sb.fail("case not reached: no snoop held by an A/D lock");
  if (ad_snp_first == 0) sb.fail("case not reached: no A/D lock waiting for a snoop");
  do_clean("after the compare-and-set snoops");
endtask
