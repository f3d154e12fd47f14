// Unit test of the MMU: elm_mmu (instruction and data micro-TLBs and the second level), the unit
// boundary of doc/units/mmu.rst, against the Sv39/PMP reference model of mmu_tb_pkg. The
// configuration is the parameter Cfg (Application by default; tb_elm_mmu_mgmt sets Management).
//
// Random page tables of several ASIDs in a memory model that answers the walker port with
// random latency and ready; random lookups on every port, back to back, with kills; PTE changes
// with their SFENCE.VMA, SFENCE.VMA of every form, control changes (privilege, MPRV/MPP, SUM,
// MXR, satp), PMP and A/D-update changes, flushes, L2 TLB parity flips and a reset under
// traffic. Every lookup response, every refill and every walker request is checked; a watchdog
// stops a hang.
//
// Directed last (every test, after the drain): every data miss slot is given the fault record
// of a speculative load; while the loads wait, a further speculative miss gets TlbMissFull;
// once they are squashed (ls_wait_i low), it reclaims a slot (TlbMiss).
//
// Plusargs: +seed=N, +cycles=N (traffic, then drain), +lat=N (largest walker-port latency),
// +ready=PCT (walker-port ready), +race=PCT (PTE changed between read and compare-and-set),
// +kill=PCT (lookups killed), +mods=N, +sfences=N, +flushes=N (PTE changes, extra SFENCE.VMA,
// flushes per 10000 cycles), +reset_at=N (0: none), +trace_va=HEX, +trace_level=L, +trace_ptw
// (print the events of one page, or every walker request), +flips=N (L2 TLB parity flips per
// 10000 cycles).
// Pass: the last line is PASS; the first mismatch stops the test with $fatal.
module tb_elm_mmu #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import mmu_tb_pkg::*;

  localparam int unsigned NumDPorts = Cfg.num_agus;  // data lookup ports (address pipes)
  localparam int unsigned NumDSlots = Cfg.num_agus;  // data miss slots
  localparam int unsigned NumAsids = 4;  // address spaces of the page tables
  // Fetch and data lookups answer in t + 1 (elm_mmu's LSU port answers in the LSU's DC1).
  localparam int unsigned DataRspLatency = 1;

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  mmu_ctrl_t                       ctrl;
  sfence_req_t                     sfence;
  logic                            flush;
  tlb_lookup_req_t [          0:0] i_req;
  logic            [          0:0] i_kill;
  tlb_lookup_rsp_t [          0:0] i_rsp;
  tlb_status_t                     i_status;
  utlb_miss_req_t                  i_miss;
  logic                            i_ready;
  utlb_refill_t                    i_refill;
  tlb_lookup_req_t [NumDPorts-1:0] d_req;
  logic            [NumDPorts-1:0] d_kill;
  tlb_lookup_rsp_t [NumDPorts-1:0] d_rsp;
  tlb_status_t                     d_status;
  logic            [NumDPorts-1:0] d_wait;
  utlb_miss_req_t                  d_miss;
  logic                            d_ready;
  utlb_refill_t                    d_refill;
  ptw_req_t                        ptw_req;
  logic                            ptw_ready;
  ptw_rsp_t                        ptw_rsp;
  array_err_t                      mmu_err;
  logic                            mmu_busy;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_mmu #(
      .Cfg(Cfg)
  ) u_mmu (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ctrl_i     (ctrl),
      .flush_i    (flush),
      .sfence_i   (sfence),
      .if_req_i   (i_req[0]),
      .if_kill_i  (i_kill[0]),
      .if_rsp_o   (i_rsp[0]),
      .if_status_o(i_status),
      .ls_req_i   (d_req),
      .ls_kill_i  (d_kill),
      .ls_rsp_o   (d_rsp),
      .ls_status_o(d_status),
      .ls_wait_i  (d_wait),
      .ptw_req_o  (ptw_req),
      .ptw_ready_i(ptw_ready),
      .ptw_rsp_i  (ptw_rsp),
      .err_o      (mmu_err),
      .busy_o     (mmu_busy)
  );

  // The miss request and refill of each micro-TLB, inside elm_mmu, for the refill monitors.
  assign i_miss   = u_mmu.itlb_miss;
  assign i_ready  = u_mmu.itlb_ready;
  assign i_refill = u_mmu.itlb_refill;
  assign d_miss   = u_mmu.dtlb_miss;
  assign d_ready  = u_mmu.dtlb_ready;
  assign d_refill = u_mmu.dtlb_refill;

  // ---------------------------------------------------------------------------------------------
  // Parity fault injection into the L2 TLB RAMs through the RAM models' flip_bit task, between
  // clock edges (hierarchical path of elm_mmu -> elm_mmu_l2 -> elm_mmu_l2tlb)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned L2Ways = Cfg.l2tlb_ways;
  localparam int unsigned L2Sets = Cfg.l2tlb_entries / Cfg.l2tlb_ways;
  localparam int unsigned L2WordWidth = 96;  // entry and parity

  logic        inj_valid;
  int unsigned inj_way;
  int unsigned inj_set;
  int unsigned inj_bit;

  for (genvar w = 0; w < L2Ways; w++) begin : gen_inj
    always @(negedge clk) begin
      #2;
      if (inj_valid && inj_way == w) u_mmu.u_l2.u_l2tlb.gen_way[w].u_ram.flip_bit(inj_set, inj_bit);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  mmu_tb_rng      rng;
  mmu_tb_mem      mem;
  mmu_tb_pt       pt;
  mmu_tb_model    model;
  mmu_tb_ctrl     seq;
  mmu_tb_miss_mon i_mon;
  mmu_tb_miss_mon d_mon;
  mmu_tb_ptw      ptw;
  mmu_tb_port     i_port;
  mmu_tb_port     d_port                                      [NumDPorts];

  int unsigned    seed;
  longint         num_cycles;
  longint         reset_at;
  longint         cycle;
  int unsigned    n_resets;
  int unsigned    flip_rate;  // parity flips per 10000 cycles
  int unsigned    n_flips;
  int unsigned    n_err;
  bit             idle;
  string          cfg_name;

  function automatic void drive_idle();
    ctrl      = seq.c;
    sfence    = '0;
    flush     = 1'b0;
    i_req     = '0;
    i_kill    = '0;
    d_req     = '0;
    d_kill    = '0;
    d_wait    = '0;
    ptw_ready = 1'b0;
    ptw_rsp   = '0;
    inj_valid = 1'b0;
  endfunction

  function automatic void reset_models();
    i_port.reset(cycle);
    foreach (d_port[k]) d_port[k].reset(cycle);
    i_mon.reset();
    d_mon.reset();
    ptw.reset();
    seq.reset();
  endfunction

  function automatic bit ports_idle();
    if (!i_port.idle()) return 1'b0;
    foreach (d_port[k]) if (!d_port[k].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint last_progress();
    longint t = i_port.last_done;
    foreach (d_port[k]) if (d_port[k].last_done > t) t = d_port[k].last_done;
    return t;
  endfunction

  function automatic void drive(bit ending);
    logic k_i;
    seq.step(cycle, idle);
    ctrl = seq.c;
    sfence = seq.sf;
    flush = seq.flush;
    i_port.draining = ending;
    i_req[0] = i_port.drive(cycle, !seq.hold, k_i);
    i_kill[0] = k_i;
    foreach (d_port[k]) begin
      logic k_d;
      d_port[k].draining = ending;
      d_req[k] = d_port[k].drive(cycle, !seq.hold, k_d);
      d_kill[k] = k_d;
    end
    // The slots that a live data access waits for (the LSU's parked loads), from the responses
    // of earlier cycles only.
    for (int s = 0; s < int'(NumDPorts); s++) begin
      d_wait[s] = 1'b0;
      foreach (d_port[k]) if (d_port[k].waits(s)) d_wait[s] = 1'b1;
    end
    ptw_rsp   = ptw.drive(cycle);
    ptw_ready = ptw.ready;
    inj_valid = !ending && rng.chance(flip_rate, 10000);
    if (inj_valid) begin
      inj_way = rng.below(L2Ways);
      // Mostly the set of a recently translated page (set index VPN[S-1:0] of a 4 KiB page,
      // VPN[9L+S-1:9L] of a superpage of level L), so that the flipped word is often valid.
      inj_set = rng.below(L2Sets);
      if (seq.recent.size() != 0 && rng.chance(2, 3)) begin
        u64 vpn = seq.recent[rng.below(seq.recent.size())] >> 12;
        inj_set = int'((vpn >> (9 * rng.below(3))) % u64'(L2Sets));
      end
      inj_bit = rng.below(L2WordWidth);
      n_flips++;
    end
  endfunction

  // Allocations of miss slots by this cycle's responses (TlbMiss, not killed, no flush), for the
  // monitors' satp rule; told before the monitors see this cycle's refills.
  function automatic void note_allocs();
    if (flush) return;
    if (i_rsp[0].valid && i_rsp[0].status == TlbMiss && !i_kill[0]) begin
      i_mon.note_alloc(cycle, int'(i_rsp[0].slot));
    end
    for (int k = 0; k < int'(NumDPorts); k++) begin
      if (d_rsp[k].valid && d_rsp[k].status == TlbMiss && !d_kill[k]) begin
        d_mon.note_alloc(cycle, int'(d_rsp[k].slot));
      end
    end
  endfunction

  function automatic void sample ();
    note_allocs();
    i_port.sample(cycle, i_rsp[0], i_status, seq.c);
    foreach (d_port[k]) d_port[k].sample(cycle, d_rsp[k], d_status, seq.c);
    i_mon.sample(cycle, i_miss, i_ready, i_refill, seq.c, sfence.valid, i_status.slot_busy == '0);
    d_mon.sample(cycle, d_miss, d_ready, d_refill, seq.c, sfence.valid, d_status.slot_busy == '0);
    ptw.sample(cycle, ptw_req, seq.c, seq.flux_recent(cycle));
    // A flipped bit is found when its way is read while valid (or never, if a fill overwrites
    // it first): at most one err_o event per flip, reported correctable with a syndrome.
    if (mmu_err.valid) begin
      n_err++;
      if (n_err > n_flips || mmu_err.uncorrectable || mmu_err.syndrome == 0) begin
        tb_fail($sformatf(
                "cyc %0d err_o (uncorrectable %0d syndrome %b): %0d events, %0d flips",
                cycle,
                mmu_err.uncorrectable,
                mmu_err.syndrome,
                n_err,
                n_flips
                ));
      end
    end
    idle = !mmu_busy && !i_mon.busy() && !d_mon.busy() && !ptw.busy() && !i_miss.valid &&
        !d_miss.valid && i_status.slot_busy == '0 && d_status.slot_busy == '0;
    if (cycle - last_progress() > 10000) begin
      tb_fail($sformatf("cyc %0d watchdog: no access completed for 10000 cycles", cycle));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed: fault records of squashed loads are reclaimed by speculative misses
  // ---------------------------------------------------------------------------------------------
  int unsigned n_keep;  // speculative miss got TlbMissFull while the records' loads waited
  int unsigned n_reclaim;  // speculative miss reclaimed a record of a squashed load
  // ls_wait_i of the directed loads: applied at the next negedge (a change inside a response
  // cycle would change that cycle's outcome after the bench sampled it).
  logic [NumDPorts-1:0] dir_wait;

  // One directed cycle with only the walker port and the monitors running: the given data
  // lookups, flush and ls_wait_i.
  task automatic dir_step(input tlb_lookup_req_t [NumDPorts-1:0] req, input bit fl,
                          input logic [NumDPorts-1:0] wt);
    @(negedge clk);
    cycle++;
    ctrl      = seq.c;
    sfence    = '0;
    flush     = fl;
    i_req     = '0;
    i_kill    = '0;
    d_req     = req;
    d_kill    = '0;
    d_wait    = wt;
    ptw_rsp   = ptw.drive(cycle);
    ptw_ready = ptw.ready;
    #1;
    note_allocs();
    i_mon.sample(cycle, i_miss, i_ready, i_refill, seq.c, 1'b0, i_status.slot_busy == '0);
    d_mon.sample(cycle, d_miss, d_ready, d_refill, seq.c, 1'b0, d_status.slot_busy == '0);
    ptw.sample(cycle, ptw_req, seq.c, seq.flux_recent(cycle));
    flush = 1'b0;
  endtask

  // One directed cycle with a lookup on data port 0 (ls_wait_i from dir_wait).
  task automatic dir_cycle(input tlb_lookup_req_t req, output tlb_lookup_rsp_t rsp);
    tlb_lookup_req_t [NumDPorts-1:0] v = '0;
    v[0] = req;
    dir_step(v, 1'b0, dir_wait);
    rsp = d_rsp[0];
  endtask

  // S mode under Sv39 in address space k, set with a flush (as every control change).
  task automatic dir_enter_s(input int k);
    seq.c                = seq.with_asid(seq.c, k);
    seq.c.priv           = PrivS;
    seq.c.mprv           = 1'b0;
    seq.c.sv39           = 1'b1;
    seq.asid_idx         = k;
    seq.last_ctrl_change = cycle + 1;
    seq.last_satp_change = cycle + 1;
    dir_step('0, 1'b1, '0);
  endtask

  // n addresses of distinct pages whose walk faults (unmapped) in the current control state.
  function automatic void unmapped_pages(input int n, ref u64 va[$]);
    int guard = 0;
    va.delete();
    while (va.size() < n && guard < 100000) begin
      u64 cand = canon(rng.next()) & ~u64'(7);
      xlat_t m = model.lookup(cand, AccLoad, 3, seq.c, 1'b0);
      bit dup = 1'b0;
      guard++;
      foreach (va[k]) if ((va[k] >> 12) == (cand >> 12)) dup = 1'b1;
      if (m.translated && m.fault && m.walk_fault && !dup) va.push_back(cand);
    end
    if (va.size() < n) tb_fail("directed: no unmapped pages found");
  endfunction

  // A load lookup of va (speculative); returns the status of its response.
  task automatic dir_lookup(input u64 va, output tlb_status_e st, output int slot);
    tlb_lookup_req_t req = '0;
    tlb_lookup_rsp_t rsp;
    req.valid  = 1'b1;
    req.vaddr  = va;
    req.access = AccLoad;
    req.size   = 3'd3;
    dir_cycle(req, rsp);
    dir_cycle('0, rsp);
    if (!rsp.valid) tb_fail($sformatf("directed: no response to the lookup of %h", va));
    st   = rsp.status;
    slot = int'(rsp.slot);
  endtask

  task automatic directed_reclaim();
    u64 va[$];
    tlb_status_t st_now;
    tlb_status_e st;
    int slot;
    tlb_lookup_rsp_t rsp;
    dir_enter_s(0);
    unmapped_pages(int'(NumDSlots) + 1, va);
    // Each slot gets a walk that faults; its load keeps waiting (wait high).
    dir_wait = '0;
    for (int k = 0; k < int'(NumDSlots); k++) begin
      dir_lookup(va[k], st, slot);
      if (st != TlbMiss)
        tb_fail($sformatf("directed: lookup %0d of %h got %s", k, va[k], st.name()));
      dir_wait[slot] = 1'b1;
    end
    // The last allocation takes effect at the edge after its response.
    dir_cycle('0, rsp);
    for (int t = 0; t < 20000 && (d_status.slot_busy != '0 || d_mon.busy()); t++) begin
      dir_cycle('0, rsp);
    end
    if (d_status.slot_busy != '0) tb_fail("directed: walks not answered");
    if (u_mmu.u_dtlb.slot_state_q != {NumDSlots{2'd3}}) begin
      tb_fail("directed: a walk of an unmapped page did not leave a fault record");
    end
    // The records' loads wait: a speculative miss may not reclaim them.
    dir_lookup(va[NumDSlots], st, slot);
    $display("  directed: cyc %0d slots %b wait %b, speculative miss of a new page: %s", cycle,
             u_mmu.u_dtlb.slot_state_q, d_wait, st.name());
    if (st != TlbMissFull) begin
      tb_fail($sformatf("directed: miss while every slot holds a waited record got %s", st.name()));
    end
    n_keep++;
    // The loads are squashed (a mispredict; no flush): a speculative miss reclaims a record.
    dir_wait = '0;
    dir_cycle('0, rsp);
    st_now = d_status;
    if (!st_now.slot_free) begin
      tb_fail($sformatf(
              "directed: no slot free after the waiting loads were squashed (slots %b wait %b)",
              u_mmu.u_dtlb.slot_state_q,
              d_wait
              ));
    end
    dir_lookup(va[NumDSlots], st, slot);
    if (st != TlbMiss) begin
      tb_fail($sformatf(
              "directed: miss after the records' loads were squashed got %s (slot not reclaimed)",
              st.name()
              ));
    end
    n_reclaim++;
    dir_cycle('0, rsp);
    for (int t = 0; t < 20000 && (d_status.slot_busy != '0 || d_mon.busy()); t++) begin
      dir_cycle('0, rsp);
    end
    // A flush drops the remaining records.
    dir_step('0, 1'b1, '0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed: requests queued across a satp change are answered Retry
  // ---------------------------------------------------------------------------------------------
  // Every data port misses a distinct unmapped page in one cycle; in the cycle after the
  // responses (the slots are then in Request, the lowest one offered, any other waiting in its
  // slot) satp changes to another ASID, with the flush of a control change. Every one of those
  // requests must be answered Retry (the monitor expects it from the allocations it was told).
  int unsigned n_dir_queued;  // requests of the directed sequence retried for the change

  task automatic directed_queued_satp();
    u64 va[$];
    int unsigned n_before = d_mon.n_retry_queued;
    tlb_lookup_req_t [NumDPorts-1:0] req;
    tlb_lookup_rsp_t rsp;
    dir_enter_s(0);
    unmapped_pages(int'(NumDPorts), va);
    for (int t = 0; t < 4; t++) dir_step('0, 1'b0, '0);
    // Lookups in cycle t, responses (allocation) in t + 1, the change in t + 2.
    req = '0;
    for (int k = 0; k < int'(NumDPorts); k++) begin
      req[k].valid  = 1'b1;
      req[k].vaddr  = va[k];
      req[k].access = AccLoad;
      req[k].size   = 3'd3;
    end
    dir_step(req, 1'b0, '0);
    dir_step('0, 1'b0, '0);
    for (int k = 0; k < int'(NumDPorts); k++) begin
      if (d_rsp[k].status != TlbMiss) begin
        tb_fail($sformatf(
                "directed: lookup of %h on port %0d got %s", va[k], k, d_rsp[k].status.name()));
      end
    end
    dir_enter_s(1);
    for (int t = 0; t < 20000 && (d_status.slot_busy != '0 || d_mon.busy()); t++) begin
      dir_cycle('0, rsp);
    end
    if (d_status.slot_busy != '0) tb_fail("directed: queued requests not answered");
    n_dir_queued = d_mon.n_retry_queued - n_before;
    $display("  directed: %0d of %0d requests queued across a satp change answered Retry",
             n_dir_queued, NumDPorts);
    if (n_dir_queued != NumDPorts) begin
      tb_fail("directed: a request queued across a satp change was not retried");
    end
  endtask

  function automatic void report();
    int unsigned hit[4];
    int unsigned flt[16];
    int unsigned st[5];
    int unsigned b2b = i_port.n_b2b;
    int unsigned kills = i_port.n_killed;
    int unsigned looks = i_port.n_lookups;
    hit = i_port.n_hit;
    flt = i_port.n_fault;
    st  = i_port.n_status;
    foreach (d_port[k]) begin
      for (int j = 0; j < 4; j++) hit[j] += d_port[k].n_hit[j];
      for (int j = 0; j < 16; j++) flt[j] += d_port[k].n_fault[j];
      for (int j = 0; j < 5; j++) st[j] += d_port[k].n_status[j];
      b2b += d_port[k].n_b2b;
      kills += d_port[k].n_killed;
      looks += d_port[k].n_lookups;
    end
    $display("  lookups %0d (back to back %0d, killed %0d); status Hit %0d Miss %0d MissFull %0d",
             looks, b2b, kills, st[0], st[1], st[2]);
    $display("    NeedHead %0d Fault %0d", st[3], st[4]);
    $display("  hits: 4 KiB %0d, 2 MiB %0d, 1 GiB %0d, translation off %0d", hit[0], hit[1],
             hit[2], hit[3]);
    $write("  faults by reason:");
    for (int j = 1; j < 15; j++) $write(" %s %0d", reason_e'(j), flt[j]);
    $display("");
    $display("  walks: I %0d accepted (fills %0d/%0d/%0d, faults %0d, retries %0d, unchecked %0d)",
             i_mon.n_acc, i_mon.n_fill[0], i_mon.n_fill[1], i_mon.n_fill[2], i_mon.n_fault,
             i_mon.n_retry, i_mon.n_skipped);
    $display("         D %0d accepted (fills %0d/%0d/%0d, faults %0d, retries %0d, unchecked %0d)",
             d_mon.n_acc, d_mon.n_fill[0], d_mon.n_fill[1], d_mon.n_fill[2], d_mon.n_fault,
             d_mon.n_retry, d_mon.n_skipped);
    $display("  fills from the L2 TLB (no PTE read while open): I %0d, D %0d, %0d cycles min",
             i_mon.n_l2_hit, d_mon.n_l2_hit,
             i_mon.l2_lat_min < d_mon.l2_lat_min ? i_mon.l2_lat_min : d_mon.l2_lat_min);
    $display("  walker port: %0d reads, %0d err, %0d CAS (%0d failed, %0d by a PTE change)",
             ptw.n_read, ptw.n_err, ptw.n_cas, ptw.n_cas_fail, ptw.n_race);
    $display("    A set %0d, D set %0d", ptw.n_a_set, ptw.n_d_set);
    $display("    out-of-order responses %0d, at most %0d in flight, CAS owner not checked %0d",
             ptw.n_ooo, ptw.max_inflight, ptw.n_owner_unknown);
    $display("  SFENCE.VMA: all %0d, ASID %0d, vaddr %0d, both %0d; PTE changes %0d", seq.n_sf[0],
             seq.n_sf[1], seq.n_sf[2], seq.n_sf[3], seq.n_mod);
    $display("    of them during a compare-and-set %0d", seq.n_sf_cas);
    $display("  control changes %0d, PMP changes %0d (locked regions %0d), A/D-update changes %0d",
             seq.n_ctrl, seq.n_pmp, seq.n_pmp_locked, seq.n_adue);
    $display("  flushes %0d, resets under traffic %0d, page tables %0d, sites %0d", seq.n_flush,
             n_resets, pt.n_tables, pt.sites.size());
    $display("  L2 TLB parity flips %0d, err_o events %0d", n_flips, n_err);
    $display("  satp changes %0d", seq.n_satp);
    $display("    Retry for translation off at the acceptance: I %0d, D %0d", i_mon.n_retry_bare,
             d_mon.n_retry_bare);
    $display("    Retry for a request offered across a satp change: I %0d, D %0d",
             i_mon.n_retry_queued, d_mon.n_retry_queued);
    $display("    allocation not seen, satp changed (either answer): I %0d, D %0d", i_mon.n_unsure,
             d_mon.n_unsure);
    $display("  directed: records kept for waiting loads %0d, reclaimed after a squash %0d",
             n_keep, n_reclaim);
    if (n_keep == 0 || n_reclaim == 0) tb_fail("directed record reclaim not run");
    if (i_mon.n_retry_queued + d_mon.n_retry_queued == 0)
      tb_fail("no request offered across a satp change");
    // A test that exercised too little fails: every listed event must have happened.
    if (hit[0] == 0 || hit[1] == 0 || hit[2] == 0 || hit[3] == 0) tb_fail("a page size never hit");
    if (st[1] == 0 || st[3] == 0 || st[4] == 0) tb_fail("TlbMiss, TlbNeedHead or TlbFault missing");
    if (flt[RsnPerm] == 0 || flt[RsnInvalid] == 0 || flt[RsnPmp] == 0 || flt[RsnNonCanon] == 0)
      tb_fail("a main fault reason never seen");
    if (i_mon.n_acc == 0 || d_mon.n_fill[0] == 0 || d_mon.n_fault == 0 ||
        d_mon.n_retry + i_mon.n_retry == 0)
      tb_fail("no Fill, Fault or Retry refill");
    if (ptw.n_a_set == 0 || ptw.n_d_set == 0 || ptw.n_cas_fail == 0)
      tb_fail("A or D never set, or no failed compare-and-set");
    if (seq.n_sf[0] == 0 || seq.n_sf[1] == 0 || seq.n_sf[2] == 0 || seq.n_sf[3] == 0)
      tb_fail("an SFENCE.VMA form never issued");
    if (flip_rate >= 100 && n_err == 0) tb_fail("no parity flip was found");
    if (seq.n_mod == 0 || seq.n_ctrl == 0 || seq.n_pmp == 0)
      tb_fail("no PTE, control or PMP change");
  endfunction

  initial begin : main
    bit ending;
    int unsigned v;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 40000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = num_cycles * 9 / 20;
    if ($value$plusargs("trace_level=%d", v)) trace_shift = 12 + 9 * int'(v);
    trace_ptw = $test$plusargs("trace_ptw");
    if ($value$plusargs("trace_va=%h", trace_vpn)) begin
      trace_vpn = (trace_vpn & 64'h7F_FFFF_FFFF) >> trace_shift;
    end
    cfg_name = NumDPorts == 2 ? "Application" : "Management";
    rng   = new(64'(seed));
    mem   = new(u64'(Cfg.mem_base), u64'(Cfg.mem_size));
    pt    = new(rng, mem);
    pt.build(NumAsids);
    model = new(mem);
    seq = new(rng, pt, model);
    i_mon = new("I", 1, model, mem, seq);
    d_mon = new("D", NumDSlots, model, mem, seq);
    ptw = new(rng, mem, model, Cfg.num_walkers);
    seq.ptw = ptw;
    ptw.mons[0] = i_mon;
    ptw.mons[1] = d_mon;
    if ($value$plusargs("lat=%d", v)) ptw.max_lat = v;
    if ($value$plusargs("ready=%d", v)) ptw.ready_pct = v;
    if ($value$plusargs("race=%d", v)) ptw.race_pct = v;
    if (!$value$plusargs("flips=%d", flip_rate)) flip_rate = 10;
    if ($value$plusargs("mods=%d", v)) seq.mod_rate = v;
    if ($value$plusargs("sfences=%d", v)) seq.sf_rate = v;
    if ($value$plusargs("flushes=%d", v)) seq.flush_rate = v;
    i_port = new("I0", 1'b1, 1, 2, 1, rng, model, seq);
    seq.ports.push_back(i_port);
    foreach (d_port[k]) begin
      d_port[k] = new($sformatf("D%0d", k), 1'b0, NumDSlots, 3, DataRspLatency, rng, model, seq);
      seq.ports.push_back(d_port[k]);
    end
    if ($value$plusargs("kill=%d", v)) begin
      i_port.kill_pct = v;
      foreach (d_port[k]) d_port[k].kill_pct = v;
    end
    $display("tb_elm_mmu: %s, I-TLB %0d, D-TLB %0d x %0d ports, L2 TLB %0d, %0d walkers, seed %0d",
             cfg_name, Cfg.itlb_entries, Cfg.dtlb_entries, NumDPorts, Cfg.l2tlb_entries,
             Cfg.num_walkers, seed);
    $display("  %0d ASIDs, %0d page tables, %0d sites, walker latency 1..%0d, ready %0d%%",
             NumAsids, pt.n_tables, pt.sites.size(), ptw.max_lat + 1, ptw.ready_pct);
    drive_idle();
    rst_n = 1'b0;
    cycle = 0;
    idle  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_at != 0 && cycle == reset_at) begin
        // Asynchronous reset between clock edges, in the middle of traffic.
        #3 rst_n = 1'b0;
        reset_models();
        drive_idle();
        n_resets++;
        repeat (3) @(negedge clk);
        cycle += 3;
        rst_n = 1'b1;
        continue;
      end
      ending = cycle >= num_cycles;
      if (ending) begin
        seq.mod_rate   = 0;
        seq.sf_rate    = 0;
        seq.ctrl_rate  = 0;
        seq.q_rate     = 0;
        seq.flush_rate = 0;
      end
      drive(ending);
      #1;
      sample ();
      if (ending && ports_idle() && idle && !seq.sf_plan && seq.q_state == 0) break;
      if (cycle > num_cycles + 20000) tb_fail("drain: accesses or walks still open");
    end
    directed_reclaim();
    directed_queued_satp();
    report();
    $display("PASS");
    $finish;
  end

endmodule
