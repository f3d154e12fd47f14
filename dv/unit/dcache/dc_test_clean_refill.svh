// dc_test_clean_refill.svh: D-cache unit test +test=clean_refill.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=clean_refill: a FENCE.I clean sweep while refills of earlier misses are still on the bus
// (doc/units/dcache.rst, "Clean sweep (FENCE.I)": refills of earlier misses may complete during
// the sweep; a dirty line is read out into its write-back buffer entry after any victim readout
// an MSHR waits for, so that readout may wait for the data port of its way). Each round dirties
// one line in every set, sends raw load misses of clean lines on pipe 0 (one per MSHR, refill
// latency drawn per round) and raises clean_req_i as soon as their lookups have left the pipes,
// while their refills are outstanding.
// Checks per round: clean_done_o within CrLimit cycles, the memory image equal to the reference
// at clean_done_o (every dirty line written back with its data), no write-back after it; after
// the rounds, an eviction sweep of the stored sets writes nothing back (no dirty line left).
// The case: a cycle in which the sweep's readout waits without the data port (elm_dcache_clean
// with rd_req_o and without rd_gnt_i, read through hierarchy), counted over the rounds; the test
// fails when it never came.
// ---------------------------------------------------------------------------------------------
localparam int unsigned CrRounds = 16;
localparam int unsigned CrSets = 64;  // sets: address bits 11:6 (a way is one 4 KiB page)
localparam u64 CrLimit = 20000;  // cycles from clean_req_i to clean_done_o

int unsigned cr_wait = 0;  // cycles in which the sweep's readout waited for the data port
always @(posedge clk) begin : cr_count
  if (rst_n && u_dut.u_clean.rd_req_o && !u_dut.u_clean.rd_gnt_i) cr_wait++;
end

task automatic test_clean_refill();
  int unsigned wait0, wb0, wbs, busy_rounds;
  u64 t0;
  sb.err_random = 1'b0;
  lsu.kill_pml  = 0;
  busy_rounds   = 0;
  wb_axi.set_fixed(4);
  for (int unsigned r = 0; r < CrRounds; r++) begin
    int unsigned lat;
    logic [NumMshrs-1:0] busy;
    lat = rng.range(8, 300);
    // one dirty line per set, in one of four pages
    for (int unsigned s = 0; s < CrSets; s++) begin
      gen.push(TbStore, DirBase + 64'h380000 + 64'(r % 4) * 4096 + 64'(s) * 64 + 64'(8 * (s % 8)),
               3, 64'hc7e0_0000_0000_0000 | 64'(r * 256 + s));
    end
    wait_idle($sformatf("clean_refill round %0d: dirty lines", r));
    refill_axi.set_fixed(lat);
    // misses of clean lines, one per MSHR, in sets spread over the sweep
    raw_start();
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      u64 a;
      a = SweepBase + 64'(8 + r * NumMshrs + m) * 4096;
      a = a + 64'((m * CrSets / NumMshrs + r) % CrSets) * 64;
      void'(raw_send(0, DcOpLoad, a, '1, 0));
      step();
    end
    raw_stop();
    busy = dc_status.busy;
    if (busy != '0) busy_rounds++;
    wb0 = sb.writebacks;
    wait0 = cr_wait;
    clean_done_cycles = 0;
    clean_on = 1'b1;
    t0 = now;
    while (clean_done_cycles == 0) begin
      step();
      if (now - t0 > CrLimit) begin
        sb.fail($sformatf(
                "clean_refill round %0d: no clean_done_o %0d cycles after the request", r, now - t0
                ));
      end
    end
    if (!wb_axi.idle()) sb.fail("clean_refill: clean_done_o with write-backs still waiting for B");
    sb.final_compare(axi_mem);
    clean_on = 1'b0;
    wbs = sb.writebacks - wb0;
    sb.cleans++;
    step(8);
    if (!wb_axi.idle() || sb.writebacks != wb0 + wbs) begin
      sb.fail($sformatf("clean_refill round %0d: write-back traffic after clean_done_o", r));
    end
    $display(
        "[%0d] clean_refill round %0d: %s %b (refill latency %0d), %s %0d cycles, %s %0d, %s %0d",
        now, r, "sweep started with MSHRs busy", busy, lat, "done in", now - t0, "write-backs",
        wbs, "cycles the readout waited for the data port", cr_wait - wait0);
  end
  wait_idle("clean_refill: after the rounds");
  sweep_after_clean("clean_refill");
  sb.final_compare(axi_mem);
  $display("[%0d] clean_refill: %0d rounds, %0d with refills outstanding at the start; %s %0d", now,
           CrRounds, busy_rounds, "cycles the sweep's readout waited for the data port:", cr_wait);
  if (cr_wait == 0) sb.fail("case not reached: no readout of the sweep waited for the data port");
endtask
