// dc_test_clean_abort_snoop.svh: D-cache unit test +test=clean_abort_snoop.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=clean_abort_snoop: a Clean snoop of a line whose write-back from a FENCE.I clean sweep
// ended early still waits for its B (doc/integration.rst, "Snoop channel": the response for a
// line is sent only after the write-back's B, so the L2 owns the data first; a snoop that
// finds its line in the write-back buffer answers hit = dirty = 1). The sweep (an interrupt or a flush takes the FENCE.I
// away: the LSU drops clean_req_i before clean_done_o) has marked the line clean in the tags
// and given its data to the write-back buffer; B responses come 1200 cycles after the last W.
// Checks: the response follows the B of that write-back (the reference model's B count of the
// line), it is hit and dirty (not "clean, hit" for data whose write-back is open), and the
// snoop model's checks: no clean answer while the reference model holds the line dirty (until
// the B of its write-back), memory equal to the cache's data at the response. The case: the
// snoop is accepted while the write-back waits for its B and the sweep has not finished.
// ---------------------------------------------------------------------------------------------
task automatic test_clean_abort_snoop();
  dc_tb_op op;
  u64 a[3];
  u64 t0;
  int unsigned n0, b0;
  int w0;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  for (int i = 0; i < 3; i++) a[i] = DirBase + 64'h7e000 + 64'(2 + 3 * i) * 64 + 16;
  foreach (a[i]) run_op(TbStore, a[i], 3, 64'hab00_0000_0000_0000 | 64'(i), op);
  wait_idle("before the sweep");
  wb_axi.set_fixed(1200);
  clean_on = 1'b1;
  t0 = now;
  while (!wb_axi.write_pending(
      a[0]
  )) begin
    step();
    if (now - t0 > 5000) sb.fail("the clean sweep wrote the dirty line back in 5000 cycles");
  end
  // stimulus timing only: end the sweep once it has marked the line clean in the tags
  way_of(a[0], w0);
  while (w0 >= 0 && u_dut.dirty[a[0][11:6]][w0] && now - t0 < 5000) step();
  step(2);
  clean_on = 1'b0;  // the sweep is ended by an interrupt
  step(2);
  $display(
      "[%0d] clean sweep ended after %0d cycles, clean_done_o seen %0d cycles; write-back of %h waiting for B (way %0d, dirty in the tags %b)",
      now, now - t0, clean_done_cycles, a[0], w0, (w0 >= 0) && u_dut.dirty[a[0][11:6]][w0]);
  if (clean_done_cycles != 0) sb.fail("case not reached: the sweep finished (clean_done_o)");
  n0 = snp.n_wb;
  b0 = rf.b_count(a[0] >> 6);
  snp.directed = 1'b1;
  snp.start(elm_bus_pkg::SnoopClean, a[0] >> 6);
  t0 = now;
  while (!snp.idle()) begin
    step();
    if (now - t0 > 50000) sb.fail("snoop of a line in the write-back buffer not answered");
  end
  $display(
      "[%0d] snoop Clean of %h (written back by the ended sweep, B outstanding at acceptance): hit %b dirty %b after %0d cycles, B responses of the line meanwhile %0d",
      now, a[0], snp.last_rsp.hit, snp.last_rsp.dirty, now - t0, rf.b_count(a[0] >> 6) - b0);
  if (snp.n_wb != n0 + 1) sb.fail("case not reached: the snoop did not meet the line's write-back");
  if (rf.b_count(a[0] >> 6) == b0) begin
    sb.fail($sformatf(
            "snoop Clean of %h answered %0d cycles after acceptance, before the B of the line's write-back from the ended sweep",
            a[0],
            now - t0
            ));
  end
  if (!snp.last_rsp.hit || !snp.last_rsp.dirty) begin
    sb.fail($sformatf(
            "snoop of a line whose write-back waited for B answered hit %b dirty %b",
            snp.last_rsp.hit,
            snp.last_rsp.dirty
            ));
  end
  wait_idle("after the snoop");
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the ended sweep");
endtask
