// dc_test_snoop_sweep_bound.svh: D-cache unit test +test=snoop_sweep_bound.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=snoop_sweep_bound: snoops during a long FENCE.I clean sweep (doc/units/dcache.rst,
// "Clean sweep": a snoop waits for at most one step of the sweep, never for the sweep's end).
// Every way of SwSets sets holds a dirty line (256 lines in Application, 96 in Management) and
// the write port model answers every B WbLat cycles after the last W beat, so the sweep lasts
// thousands of cycles. While it runs (the sweep's state read through hierarchy:
// u_dut.cln_active), Clean snoops of an absent line, of a clean line in a set the sweep does not
// write, and of a dirty line in the last swept set are sent one after the other. Checks: each is
// answered while the sweep still runs (else the case is not reached), within its bound from
// acceptance to response: SnpLatLoaded + SweepStep for a line that needs no write-back, plus, for
// the dirty one, a write-back entry (the first B of the sweep's write-backs in flight, WbHold),
// its readout (SnpReadout), its AW behind the other entries ((NumWbb - 1) x WbSend) and its own
// write-back up to the B (WbHold). SweepStep is the design bound of one sweep step
// (elm_dcache_clean, a_step_bound): 2 + MSHRs x (beats per line + 1). The snoop model checks
// every response against the reference model, and the sweep must still finish with memory equal
// to the reference (do_clean's checks). On the RTL where a snoop waited for the whole sweep the
// first snoop waited until clean_done_o.
// ---------------------------------------------------------------------------------------------
localparam int unsigned SwWbLat = 60;  // B after the last W beat (write port model)
localparam int unsigned SwWbSend = 5;  // AW and four W beats of one write-back
localparam int unsigned SwWbHold = SwWbSend + SwWbLat;  // an entry from its AW to its B
localparam int unsigned SweepStep = 2 + NumMshrs * (LineBeats + 1);

task automatic test_snoop_sweep_bound();
  localparam int unsigned SwSets = (NumWays > 2) ? 32 : 48;
  localparam u64 SwBase = DirBase + 64'h80000;
  u64 lines[3];
  bit dirty_line[3];
  string what[3];
  int unsigned bound, n_case, wb0;
  u64 t_sweep;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  // dirty lines in every way of sets 0 .. SwSets-1; a clean line in set 56
  for (int unsigned k = 0; k < NumWays; k++) begin
    for (int unsigned e = 0; e < SwSets; e++) begin
      gen.push(TbStore, SwBase + 64'(k) * 4096 + 64'(e) * 64 + 8, 3,
               64'h5a5a_0000_0000_0000 | 64'(k * 64 + e));
    end
  end
  gen.push(TbLoad, SwBase + 64'(56) * 64, 3, 0);
  wait_idle("dirty lines");
  lines[0] = (SwBase + 64'h40000 + 64'(40) * 64) >> 6;  // never accessed
  lines[1] = (SwBase + 64'(56) * 64) >> 6;  // clean, valid
  lines[2] = (SwBase + 64'(NumWays - 1) * 4096 + 64'(SwSets - 1) * 64) >> 6;  // dirty, last set
  dirty_line = '{1'b0, 1'b0, 1'b1};
  what = '{"absent line", "clean line", "dirty line of the last swept set"};
  wb_axi.set_fixed(2 * SwWbLat);
  snp.rsp_ready_pct = 100;
  wb0 = sb.writebacks;
  clean_done_cycles = 0;
  clean_on = 1'b1;
  t_sweep = now;
  // the sweep under way: its first write-backs wait for their B
  while (sb.writebacks == wb0 && now - t_sweep < 5000) step();
  step(10);
  n_case = 0;
  for (int i = 0; i < 3; i++) begin
    u64 t0;
    int unsigned lat_c;
    bit during;
    bound = SnpLatLoaded + SweepStep;
    if (dirty_line[i]) bound += SwWbHold + SnpReadout + (NumWbb - 1) * SwWbSend + SwWbHold;
    snp.directed = 1'b1;
    snp.start(elm_bus_pkg::SnoopClean, lines[i]);
    snp.n_in_clean++;
    t0 = now;
    while (!snp.idle()) begin
      step();
      if (now - t0 > 50000) sb.fail("snoop during the clean sweep not answered");
    end
    lat_c  = int'(now - t0);
    during = u_dut.cln_active && (clean_done_cycles == 0);
    $display(
        "[%0d] snoop Clean of the %s %h during the clean sweep: hit %b dirty %b after %0d cycles (bound %0d), sweep still running %b, %0d write-backs of the sweep so far",
        now, what[i], lines[i] << 6, snp.last_rsp.hit, snp.last_rsp.dirty, lat_c, bound, during,
        sb.writebacks - wb0);
    if (during) n_case++;
    if (lat_c > int'(bound)) begin
      sb.fail($sformatf(
              "snoop Clean of the %s %h answered %0d cycles after its request during the clean sweep, bound %0d (one sweep step %0d)",
              what[i],
              lines[i] << 6,
              lat_c,
              bound,
              SweepStep
              ));
    end
    if (dirty_line[i] && !(snp.last_rsp.hit && snp.last_rsp.dirty)) begin
      sb.fail("snoop of a dirty line during the clean sweep not answered hit, dirty");
    end
    step(20);
  end
  if (n_case != 3)
    sb.fail($sformatf("case not reached: %0d of 3 snoops answered during the sweep", n_case));
  while (clean_done_cycles == 0) begin
    step();
    if (now - t_sweep > 200000) sb.fail("clean_done_o not raised after the snoops");
  end
  $display("[%0d] clean sweep with snoops done in %0d cycles, %0d write-backs", now, now - t_sweep,
           sb.writebacks - wb0);
  sb.final_compare(axi_mem);
  clean_on = 1'b0;
  step(8);
  snp.rsp_ready_pct = 80;
  wb_axi.lat_min = 2;
  wb_axi.lat_max = 40;
  do_clean("after the snoops during the sweep");
endtask
