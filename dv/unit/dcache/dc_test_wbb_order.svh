// dc_test_wbb_order.svh: D-cache unit test +test=wbb_order.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=wbb_order: two write-backs of one line in the write-back buffer leave in the order
// their data was taken (doc/units/dcache.rst, "Write-back buffer": the buffer sends the oldest
// first; AXI4 orders nothing between IDs, so the second may not be on the bus before the
// first has its B). A clean sweep writes back line a (set 5), line b (set 6) and line x (set
// 7), in set order; once a's AW is taken the AW port holds AWREADY low, so b's write-back waits
// at AW and x's behind it, while a's entry becomes free with its B. The sweep is then ended
// (clean_req_i dropped), a store dirties x again and misses of x's set evict it into a fourth
// write-back (the newest, in the entry a left). AWREADY is released. Checks: the scoreboard
// takes the write-backs of x against the line's two versions, oldest first (a buffer that
// sends the newer one first fails there); the write port model fails an AW of x while the
// previous write-back of x waits for its B; memory ends with the newer version. The case:
// both write-backs of x reach the bus.
// ---------------------------------------------------------------------------------------------
task automatic test_wbb_order();
  dc_tb_op op;
  u64 a, b, x, t0;
  int unsigned wb0;
  u64 v_old[8];
  u64 v_new[8];
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  wb_axi.set_fixed(20);
  wb_axi.line_order_check = 1'b1;
  a = DirBase + 64'h7e000 + 64'(5) * 64 + 16;
  b = DirBase + 64'h7e000 + 64'(6) * 64 + 24;
  x = DirBase + 64'h7f000 + 64'(7) * 64;
  run_op(TbStore, x + 8, 3, 64'h0001_0000_0000_0001, op);
  run_op(TbStore, a, 3, 64'h0001_0000_0000_0002, op);
  run_op(TbStore, b, 3, 64'h0001_0000_0000_0004, op);
  wait_idle("before the sweep");
  for (int i = 0; i < 8; i++) v_old[i] = rf.drained.get(x + 64'(8 * i));
  clean_on = 1'b1;
  t0 = now;
  // the sweep writes a (set 5) back first; once its AW is taken, no further AW is, so the
  // sweep's write-backs of b (set 6) and x (set 7) wait in the buffer while a's entry becomes
  // free
  while (!wb_axi.write_pending(
      a
  )) begin
    step();
    if (now - t0 > 5000) sb.fail("the clean sweep wrote nothing back in 5000 cycles");
  end
  wb_axi.aw_block = 1'b1;
  step(40 * NumWays);
  clean_on = 1'b0;
  while (wb_axi.write_pending(a)) step();
  step(2);
  run_op(TbStore, x + 16, 3, 64'h0002_0000_0000_0003, op);
  for (int i = 0; i < 8; i++) v_new[i] = rf.drained.get(x + 64'(8 * i));
  sb.wb_versions[x>>6] = '{v_old, v_new};
  for (int unsigned j = 0; j < 3 * NumWays; j++) begin
    gen.push(TbLoad, SweepBase + 64'(j) * 4096 + (x & 64'hfc0), 3, 0);
  end
  while (!lsu.idle()) step();
  step(20);
  wb0 = sb.writebacks;
  wb_axi.aw_block = 1'b0;
  // the held entries are in the cache, not on the bus: all_idle() does not see them
  t0 = now;
  while (sb.writebacks - wb0 < 3 && now - t0 < 2000) step();
  wait_idle("after the held write-backs");
  $display("[%0d] write-backs of line %h: %0d of 2 versions seen in order (%0d write-backs)", now,
           x, sb.wb_versions_seen[x>>6], sb.writebacks - wb0);
  if (sb.wb_versions_seen[x>>6] != 2 || sb.writebacks - wb0 != 3) begin
    sb.fail($sformatf(
            "case not reached: %0d write-backs of line %h, %0d in all, after the ended sweep",
            sb.wb_versions_seen[x>>6],
            x,
            sb.writebacks - wb0
            ));
  end
  for (int i = 0; i < 8; i++) begin
    if (axi_mem.get(x + 64'(8 * i)) != v_new[i]) begin
      sb.fail($sformatf(
              "memory of line %h word %0d is %h, the newer write-back has %h",
              x,
              i,
              axi_mem.get(
                  x + 64'(8 * i)
              ),
              v_new[i]
              ));
    end
  end
  wb_axi.line_order_check = 1'b0;
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the held write-backs");
endtask
