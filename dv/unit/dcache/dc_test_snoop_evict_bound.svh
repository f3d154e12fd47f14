// dc_test_snoop_evict_bound.svh: D-cache unit test +test=snoop_evict_bound.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=snoop_evict_bound: snoop latency under steady dirty evictions (doc/integration.rst,
// "Snoop channel": 5 cycles, at most 9 under any load traffic, for a line that needs no
// write-back; a dirty line adds its write-back up to the B response). A snoop that must write
// a dirty line back needs a write-back buffer entry, which the core's own evictions also take;
// without a rule that gives the snoop an entry it can wait as long as evictions go on. Dirty
// lines fill every way of EvSets sets; then, with the LSU model idle, raw load misses of other
// lines of those sets go on pipe 0 in every cycle (one refused with DcNoMshr or DcConflict is
// sent again at once), so that a miss with a dirty victim is in DC2 in the cycle each entry is
// freed. The write port model answers every B WbLat cycles after the last W beat (AW and W
// always ready), so each write-back holds its entry a bounded time. Clean snoops of dirty lines
// in sets the misses do not touch are sent meanwhile.
// Bound per snoop, from acceptance to response (snoop_bound()): SnpLatLoaded (any lookup
// traffic) + snoop_wbb_wait (the longest the snoop may ask for an entry while evictions still
// take them) + WbHold (then every entry is in use; the first of them is freed by its B) + SnpReadout
// (its line read into the entry) + (NumWbb - 1) x WbSend (its AW behind the other entries' AW
// and W beats, one entry at a time) + WbHold (its own write-back up to the B). snoop_wbb_wait
// is the snoop's write-back priority delay, SnpWbbPrio = 4 cycles in doc/integration.rst
// ("Snoop channel": after 4 cycles of asking no new eviction takes an entry before the snoop);
// +snp_wbb_wait=N sets another value. With 4 the bound is 101 cycles in both configurations
// (4 write-back entries).
// The case: the snoop asks for an entry in vain for more than snoop_wbb_wait cycles while the
// misses go on (read through hierarchy: u_dut.snp_rsv_req and snp_rsv_gnt), for at least one
// snoop.
// ---------------------------------------------------------------------------------------------
localparam int unsigned SnpLatLoaded = 9;  // doc/integration.rst, "Snoop channel"
localparam int unsigned SnpReadout = 3;  // doc/units/dcache.rst, "Snoops": readout behind writes
localparam int unsigned WbLat = 30;  // B after the last W beat (write port model)
localparam int unsigned WbSend = 5;  // AW and four W beats of one write-back
localparam int unsigned WbHold = WbSend + WbLat;  // an entry from its AW to its B
int unsigned snoop_wbb_wait = 4;

u64 ev_addr[$];  // raw eviction misses still to be accepted
u64 ev_sent[int];  // raw request number -> address
int unsigned ev_done;  // misses accepted (DcMiss) or hit

function automatic int unsigned snoop_bound();
  return SnpLatLoaded + snoop_wbb_wait + WbHold + SnpReadout + (NumWbb - 1) * WbSend + WbHold;
endfunction

// One cycle of eviction traffic: responses of earlier misses, then the next miss on pipe 0.
task automatic ev_step();
  raw_out_t o;
  while (raw_done.size() != 0) begin
    o = raw_done.pop_front();
    if (ev_sent.exists(o.id)) begin
      if (o.rsp.status == DcMiss || o.rsp.status == DcHit) ev_done++;
      else ev_addr.push_front(ev_sent[o.id]);
      ev_sent.delete(o.id);
    end
  end
  if (ev_addr.size() != 0 && !raw_req[0].valid) begin
    int id;
    id = raw_send(0, DcOpLoad, ev_addr.pop_front(), '1, 0);
    ev_sent[id] = u64'(raw_req[0].pa);
  end
  step();
endtask

task automatic test_snoop_evict_bound();
  // enough dirty victims for evictions during every snoop: 96 lines or more
  localparam int unsigned EvSets = (NumWays > 2) ? 16 : 48;
  localparam int unsigned Snoops = 3;
  int unsigned bound, lat_max, n_case;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  if (!$value$plusargs("snp_wbb_wait=%d", snoop_wbb_wait)) snoop_wbb_wait = 4;
  bound   = snoop_bound();
  lat_max = 0;
  n_case  = 0;
  refill_axi.set_fixed(10);
  // dirty lines: every way of EvSets sets, and the snooped lines in sets 60 to 62
  for (int unsigned k = 0; k < NumWays; k++) begin
    for (int unsigned e = 0; e < EvSets; e++) begin
      gen.push(TbStore, DirBase + 64'hc0000 + 64'(k) * 4096 + 64'(e) * 64 + 8, 3,
               64'he7e7_0000_0000_0000 | 64'(k * 64 + e));
    end
  end
  for (int unsigned n = 0; n < Snoops; n++) begin
    gen.push(TbStore, DirBase + 64'hc0000 + 64'(60 + n) * 64, 3, 64'h5e5e_0000_0000_0000 | 64'(n));
  end
  wait_idle("dirty lines");
  wb_axi.set_fixed(2 * WbLat);
  wb_axi.ready_pct = 100;
  // the evictions: 2 x ways other lines per set, one per set in turn
  ev_addr.delete();
  ev_sent.delete();
  ev_done = 0;
  for (int unsigned k = 0; k < 2 * NumWays; k++) begin
    for (int unsigned e = 0; e < EvSets; e++) begin
      ev_addr.push_back(SweepBase + 64'(k) * 4096 + 64'(e) * 64);
    end
  end
  raw_start();
  repeat (100) ev_step();
  for (int unsigned n = 0; n < Snoops; n++) begin
    u64 t0, y;
    int unsigned wb0, wait_c, refused, ev0;
    y = DirBase + 64'hc0000 + 64'(60 + n) * 64;
    wb0 = sb.writebacks;
    ev0 = ev_done;
    refused = 0;
    snp.directed = 1'b1;
    snp.start(elm_bus_pkg::SnoopClean, y >> 6);
    t0 = now;
    while (!snp.idle()) begin
      if (u_dut.snp_rsv_req && !u_dut.snp_rsv_gnt) refused++;
      ev_step();
      if (now - t0 > 50000) sb.fail("snoop under dirty evictions not answered");
    end
    wait_c = int'(now - t0);
    if (wait_c > lat_max) lat_max = wait_c;
    $display(
        "[%0d] snoop Clean of dirty line %h under dirty evictions: answered hit %b dirty %b in %0d cycles (bound %0d), refused an entry %0d cycles, %0d write-backs and %0d misses meanwhile, %0d misses to come",
        now, y, snp.last_rsp.hit, snp.last_rsp.dirty, wait_c, bound, refused, sb.writebacks - wb0,
        ev_done - ev0, ev_addr.size());
    if (refused > snoop_wbb_wait && ev_done != ev0) n_case++;
    if (!snp.last_rsp.hit || !snp.last_rsp.dirty)
      sb.fail("snoop of a dirty line not answered hit, dirty");
    if (wait_c > bound) begin
      sb.fail($sformatf(
              "snoop latency %0d cycles under steady dirty evictions, bound %0d (entry wait %0d, %0d write-back entries, B after %0d cycles)",
              wait_c,
              bound,
              snoop_wbb_wait,
              NumWbb,
              WbLat
              ));
    end
    repeat (40) ev_step();
  end
  $display(
      "[%0d] snoops under dirty evictions: %0d of %0d met the case, largest latency %0d (bound %0d)",
      now, n_case, Snoops, lat_max, bound);
  if (n_case == 0)
    sb.fail("case not reached: no snoop waited while evictions took the write-back entries");
  while (ev_addr.size() != 0 || ev_sent.size() != 0) ev_step();
  raw_stop();
  wb_axi.ready_pct = ready;
  wait_idle("after the evictions");
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the snoops under dirty evictions");
endtask
