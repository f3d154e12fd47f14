// dc_test_snoop_tag_wait.svh: D-cache unit test +test=snoop_tag_wait.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=snoop_tag_wait: a snoop whose line needs a write-back while every write-back buffer
// entry waits for its B, in a set where another (clean) way's tag fails parity
// (doc/units/dcache.rst, "Snoops", SnpAct: ways whose tag failed parity are dropped, with an
// event; a dirty line to be cleaned gets a write-back buffer entry, else the step repeats;
// "Protection and containment": one event per error, at most one per cycle). Checks: exactly
// one tag event however long the snoop waits, correctable (the failed way was clean), and the
// snoop answered hit and dirty. The case: the snoop is accepted with the buffer full and waits
// at least SnoopWaitMin cycles.
// ---------------------------------------------------------------------------------------------
localparam int unsigned SnoopWaitMin = 50;

task automatic fill_wbb(u64 base, int unsigned first_set);
  dc_tb_op op;
  u64 t0;
  // one dirty line in each of NumWbb sets, then misses that evict them all
  for (int unsigned k = 0; k < NumWbb; k++) begin
    run_op(TbStore, base + 64'(first_set + k) * 64, 3, 64'hf111_0000_0000_0000 | 64'(k), op);
  end
  for (int unsigned k = 0; k < NumWbb; k++) begin
    for (int unsigned j = 0; j < 3 * NumWays; j++) begin
      gen.push(TbLoad, SweepBase + 64'(j) * 4096 + 64'(first_set + k) * 64, 3, 0);
    end
  end
  // every entry's write-back on the bus (the misses behind them wait for a free entry)
  t0 = now;
  while (wb_axi.aw_q.size() + wb_axi.b_q.size() < NumWbb) begin
    step();
    if (now - t0 > 20000) sb.fail("the evictions did not fill the write-back buffer");
  end
endtask

task automatic test_snoop_tag_wait();
  dc_tb_op op;
  u64 y, z, t0;
  int way_z, n_tag;
  int unsigned tb, wait_c, act_c;
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  y = DirBase + 64'h7a000 + 64'(50) * 64 + 8;  // the dirty line that is snooped
  z = DirBase + 64'h7b000 + 64'(50) * 64;  // a clean line of the same set
  run_op(TbStore, y, 3, 64'h5a5a_0000_0000_0001, op);
  run_op(TbLoad, z, 3, 0, op);
  way_of(z, way_z);
  if (way_z < 0) sb.fail("line z not found in the tags");
  // every write-back buffer entry waits for a B that comes late
  wb_axi.set_fixed(1600);
  fill_wbb(DirBase + 64'h7d000, 30);
  $display("[%0d] %0d write-backs waiting for B", now, wb_axi.aw_q.size() + wb_axi.b_q.size());
  tb = rng.below(TagBits);
  flip(1'b1, 50, 0, NumWays'(1) << way_z, tb);
  clear_events();
  t0 = now;
  snp.directed = 1'b1;
  snp.start(elm_bus_pkg::SnoopClean, y >> 6);
  act_c = 0;
  while (!snp.idle()) begin
    if (u_dut.snp_ev_want || u_dut.snp_rsv_req) act_c++;
    step();
    if (now - t0 > 50000)
      sb.fail("snoop of a dirty line with a full write-back buffer not answered");
  end
  wait_c = int'(now - t0);
  $display("[%0d] the snoop spent %0d cycles in its act step (event or entry asked for)", now,
           act_c);
  n_tag = 0;
  foreach (sb.err_log[i]) begin
    if (sb.err_log[i].src == elm_safety_pkg::SrcDcTag) n_tag++;
  end
  $display(
      "[%0d] snoop Clean of a dirty line with the write-back buffer full and a tag parity error in way %0d: answered after %0d cycles, %0d tag events",
      now, way_z, wait_c, n_tag);
  if (wait_c < SnoopWaitMin) begin
    sb.fail(
        $sformatf(
        "case not reached: the snoop waited %0d cycles (at least %0d needed)", wait_c, SnoopWaitMin
        ));
  end
  if (!snp.last_rsp.hit || !snp.last_rsp.dirty)
    sb.fail("snoop of the dirty line not answered hit, dirty");
  if (n_tag != 1) begin
    sb.fail($sformatf(
            "one tag parity error gave %0d err_o events while the snoop waited %0d cycles for a write-back entry",
            n_tag,
            wait_c
            ));
  end
  check_events("tag parity error seen by a waiting snoop", 1, 1'b0, 0, 1'b0, 8'h01, 1'b1);
  wait_idle("after the snoop");
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the snoop with a full write-back buffer");
endtask

