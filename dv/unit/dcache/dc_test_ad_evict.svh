// dc_test_ad_evict.svh: D-cache unit test +test=ad_evict.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=ad_evict: the PTE line evicted between the read and the write step of a walker A/D
// compare-and-set (doc/units/dcache.rst, "Line holds": the walker port reads, compares and,
// if equal, writes; doc/units/mmu.rst: the A/D update is atomic). The lock refuses LSU lookups
// of the PTE's doubleword only, so another miss may evict the line between the two steps; a
// write that lands without a new compare may overwrite another agent's update of the PTE.
// Set s holds the PTE line; every other way of s is reserved by a miss whose refill is slow,
// so the next miss of s takes the PTE's way. The walker reads the PTE (line present); one
// cycle after the compare-and-set's read is in AG, a raw load miss of s on pipe 0 evicts the
// PTE line (clean: no write-back). When the write step gets no DcHit, another agent changes
// the PTE in memory (the line is not in the cache, and no refill of it has been requested
// yet). The walker-port agent checks the answer against the reference model: cas_ok = 1 is an
// error once the PTE no longer equals the compare value, and rdata must be the PTE's value;
// the PTE read back and memory after a clean sweep must hold the other agent's update. The
// case: the write step answered without DcHit (the line evicted in between).
// ---------------------------------------------------------------------------------------------
task automatic test_ad_evict();
  dc_tb_op op;
  u64 pte, cur, v2, t0;
  int unsigned s;
  int id, wp;
  raw_out_t o;
  bit sent, rewritten;
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  s = 24;
  pte = DirBase + 64'hb0000 + 64'(s) * 64 + 16;
  pw.read(pte);
  wait_idle("PTE line refilled");
  refill_axi.set_fixed(3000);
  raw_start();
  // every other way of s reserved by a slow refill
  for (int unsigned k = 1; k < NumWays; k++) begin
    id = raw_send(0, DcOpLoad, DirBase + 64'hb0000 + 64'(k) * 4096 + 64'(s) * 64, '1, 0);
    raw_wait(id, o);
    if (o.rsp.status != DcMiss) begin
      sb.fail($sformatf("reserving miss %0d of set %0d answered %s", k, s, o.rsp.status.name()));
    end
  end
  step(4);
  cur = rf.drained.get(pte);
  pw.cas(pte, cur, cur | 64'hc0);
  t0 = now;
  sent = 1'b0;
  rewritten = 1'b0;
  while (!pw.idle()) begin
    step();
    if (!sent && w_rd_ag_cycle == now) begin
      id   = raw_send(0, DcOpLoad, DirBase + 64'hb0000 + 64'(NumWays) * 4096 + 64'(s) * 64, '1, 0);
      sent = 1'b1;
      $display("[%0d] compare-and-set read of %h in AG; a miss of set %0d follows on pipe 0", now,
               pte, s);
    end
    if (sent && !rewritten && w_wr_nohit_cycle == now) begin
      // stimulus condition (hierarchy): the PTE line is not valid in the cache and no refill
      // of it is on the bus, so memory alone holds the PTE
      way_of(pte, wp);
      if (wp >= 0 && u_dut.valid[s][wp]) sb.fail("case not reached: the PTE line is still valid");
      if (refill_axi.line_busy(pte)) sb.fail("case not reached: the PTE line is being refilled");
      // another agent's update of the PTE while its line is out of the cache
      v2 = cur ^ 64'h0000_0000_0bad_0000;
      axi_mem.put(pte, v2);
      rf.arch.put(pte, v2);
      rf.drained.put(pte, v2);
      rewritten = 1'b1;
      $display(
          "[%0d] the compare-and-set write step did not hit (PTE line evicted); memory's PTE changed to %h",
          now, v2);
    end
    if (now - t0 > 30000) sb.fail("compare-and-set not answered");
  end
  raw_stop();
  foreach (w_wr_dc2[st]) begin
    $display("[%0d] compare-and-set write steps answered %s: %0d", now, st.name(), w_wr_dc2[st]);
  end
  pw.report("compare-and-set with the PTE line evicted");
  if (!rewritten) sb.fail("case not reached: the write step of the compare-and-set hit");
  refill_axi.lat_min   = 2;
  refill_axi.lat_max   = 20;
  refill_axi.ready_pct = ready;
  refill_axi.valid_pct = 75;
  refill_axi.reorder   = 1'b1;
  wait_idle("after the compare-and-set");
  pw.read(pte);
  wait_idle("read-back of the PTE");
  do_clean("after the evicted compare-and-set");
endtask

