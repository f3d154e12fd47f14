// dc_test_ad_drain.svh: D-cache unit test +test=ad_drain.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=ad_drain (Application: two pipes): walker A/D compare-and-set writes beside store
// drains on pipe 0 (doc/units/dcache.rst, "Writes on any port": at most one write per cycle
// reaches DC2 and the single DC3 register; "Line holds": the walker port's compare-and-set
// write takes the last pipe's AG slot on its own). The walker-port agent (dc_tb_ptw) does
// compare-and-set writes of one PTE doubleword (each compares the value the PTE holds and
// checks every answer against the reference model); in every cycle of the test a raw store
// drain goes on pipe 0 to another doubleword (all lines present, banks other than the PTE's).
// A drain answered DcHit is performed in the reference images; one answered otherwise is not.
// Every stored value is read back through the LSU model (scoreboard), the PTE through the
// walker agent, and memory after a clean sweep equals the reference. The case: a walker write
// hit and a pipe-0 drain in DC2 in one cycle, at least once (observe_walker).
// ---------------------------------------------------------------------------------------------
task automatic test_ad_drain();
  localparam int unsigned Iter = 24;
  dc_tb_op op;
  u64 pte;
  u64 tgt[$];
  int unsigned nd, n_hit, n_other;
  if (NumPipes < 2) $fatal(1, "+test=ad_drain needs two pipes");
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  pte = DirBase + 64'ha0000 + 64'(20) * 64;
  pw.read(pte);
  for (int unsigned l = 0; l < 8; l++) begin
    run_op(TbLoad, DirBase + 64'ha4000 + 64'(21 + l) * 64, 3, 0, op);
    for (int unsigned w = 1; w < LineWords; w++) begin
      tgt.push_back(DirBase + 64'ha4000 + 64'(21 + l) * 64 + 64'(8 * w));
    end
  end
  wait_idle("before the compare-and-set traffic");
  raw_start();
  nd = 0;
  n_hit = 0;
  n_other = 0;
  for (int unsigned i = 0; i < Iter; i++) begin
    u64 cur;
    cur = rf.drained.get(pte);
    pw.cas(pte, cur, (cur ^ 64'(i + 1) << 10) | 64'hc0);  // new PPN bits, A and D set
    while (!pw.idle() || raw_done.size() != 0 || raw_busy()) begin
      if (!pw.idle()) begin
        void'(raw_send(0, DcOpStore, tgt[nd%tgt.size()], '1, 64'hd4a1_0000_0000_0000 | 64'(nd)));
        nd++;
      end
      step();
      while (raw_done.size() != 0) begin
        raw_out_t o;
        o = raw_done.pop_front();
        if (o.rsp.status == DcHit) begin
          raw_store_done(tgt[o.id%tgt.size()], '1, 64'hd4a1_0000_0000_0000 | 64'(o.id));
          n_hit++;
        end else begin
          n_other++;
        end
      end
    end
  end
  raw_stop();
  pw.report("compare-and-set beside drains");
  $display(
      "[%0d] drains on pipe 0: %0d sent, %0d performed, %0d not (replay); walker write and drain in one DC2 cycle: %0d",
      now, nd, n_hit, n_other, w_wr_and_drain);
  if (w_wr_and_drain == 0 || pw.n_cas_ok == 0) begin
    sb.fail("case not reached: no walker write and pipe-0 drain in one DC2 cycle");
  end
  foreach (tgt[i]) gen.push(TbLoad, tgt[i], 3, 0);
  wait_idle("read-back of the drained words");
  pw.read(pte);
  wait_idle("read-back of the PTE");
  do_clean("after the compare-and-set traffic");
endtask

