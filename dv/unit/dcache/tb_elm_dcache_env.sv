// tb_elm_dcache_env: unit test bench of elm_dcache for one configuration (parameter Cfg); the
// tops tb_elm_dcache (Application) and tb_elm_dcache_mgmt (Management) instantiate it.
//
// Plusargs: +test=random|directed|stream|poison_write|amo_snoop, or a directed case
//   (one per file, dc_test_<test>.svh, included at the end: ad_drain, clean_abort_snoop,
//   wbb_order, tag_drop_drain, snoop_tag_wait, snoop_evict_bound, ad_evict, poison_flip,
//   snoop_wb_hold, ad_snoop, clean_refill, lock_refill_snoop, snoop_sweep_bound, ad_lsu),
//   +seed=N (stimulus, latencies, faults),
//   +cycles=N (random traffic length), +resets=N (resets in the middle of traffic),
//   +flips=N (single-bit data faults injected during random traffic), +lat=N (largest AXI
//   latency), +ready=P (AXI ready percentage), +drain_wait_fill=1 (a store drain does not
//   start while a refill of its line is on the bus), +cleans=N (clean sweeps at random points
//   of the random traffic, each on a quiet cache), +snp_wbb_wait=N (snoop_evict_bound).
// The walker port (elm_dcache_ptw) sits between the LSU model and the cache as in elm_core; the
//   walker-port agent dc_tb_ptw drives it and checks every answer against the reference model.
// Timing: inputs are driven at the falling clock edge, outputs and handshakes are sampled one
//   time unit before the rising edge; the test flow acts one unit after the rising edge.
// Ends with PASS as the last line, or $fatal with the first mismatch.
module tb_elm_dcache_env #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_bus_pkg::*;
  import elm_mem_pkg::*;
  import dc_tb_pkg::*;

  localparam int unsigned NumPipes = Cfg.num_agus;
  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned NumMshrs = Cfg.mshr_entries;
  localparam int unsigned NumWbb = Cfg.wbb_entries;
  localparam int unsigned TagBits = TagWidth + 1;
  localparam u64 WatchdogCycles = 20000;
  localparam u64 MaxCycles = 4000000;  // a test that runs longer has hung

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;

  // Lookup ports on the LSU model's side of the walker port (lsu_*) and on the D-cache's side
  // (dc_*): elm_dcache_ptw sits between them as in elm_core, transparent while no walker
  // request is queued.
  dc_req_t [NumPipes-1:0]               lsu_req;
  // The physical page of each request follows in DC1, as from the LSU's translation.
  logic    [NumPipes-1:0][TagWidth-1:0] lsu_ppn;
  always_ff @(posedge clk) begin : dc1_page
    for (int p = 0; p < NumPipes; p++) lsu_ppn[p] <= lsu_req[p].pa[PAddrWidth-1:TagLsb];
  end
  logic                  [NumPipes-1:0]               lsu_kill;
  dc_rsp_t               [NumPipes-1:0]               lsu_rsp;
  dc_req_t               [NumPipes-1:0]               dc_req;
  logic                  [NumPipes-1:0][TagWidth-1:0] dc_ppn;
  logic                  [NumPipes-1:0]               dc_kill;
  dc_rsp_t               [NumPipes-1:0]               dc_rsp;
  elm_mmu_pkg::ptw_req_t                              ptw_req;
  logic                                               ptw_ready;
  elm_mmu_pkg::ptw_rsp_t                              ptw_rsp;
  logic                                               ptw_lock_gnt;
  logic                                               ptw_lock_valid;
  paddr_t                                             ptw_lock_line;
  logic                                               amo_window_gnt;
  logic                                               dc_clean_req;
  dc_status_t                                         dc_status;
  dc_dev_req_t                                        dev_req;
  logic                                               dev_ready;
  dc_dev_rsp_t                                        dev_rsp;
  elm_axi_req_t refill_req, wb_req, dev_axi_req;
  elm_axi_rsp_t refill_rsp, wb_rsp, dev_axi_rsp;
  elm_snoop_req_t             snoop_req;
  elm_snoop_rsp_t             snoop_rsp;
  dc_snoop_inv_t              snoop_inv;
  logic                       amo_window;
  logic                       bus_err_irq;
  elm_safety_pkg::err_event_t err;
  elm_safety_pkg::inj_req_t inj_tag, inj_data;
  logic inj_tag_fire, inj_data_fire;
  logic clean_req;
  logic clean_done;

  elm_dcache_ptw #(
      .Cfg(Cfg)
  ) u_ptw (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ptw_req_i   (ptw_req),
      .ptw_ready_o (ptw_ready),
      .ptw_rsp_o   (ptw_rsp),
      .hold_i      (1'b0),
      .clean_req_i (clean_req),
      .clean_req_o (dc_clean_req),
      .lock_gnt_i  (ptw_lock_gnt),
      .lock_valid_o(ptw_lock_valid),
      .lock_line_o (ptw_lock_line),
      .lsu_req_i   (lsu_req),
      .lsu_ppn_i   (lsu_ppn),
      .lsu_kill_i  (lsu_kill),
      .lsu_rsp_o   (lsu_rsp),
      .dc_req_o    (dc_req),
      .dc_ppn_o    (dc_ppn),
      .dc_kill_o   (dc_kill),
      .dc_rsp_i    (dc_rsp),
      .dc_status_i (dc_status)
  );

  elm_dcache #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dc_req_i        (dc_req),
      .dc_ppn_i        (dc_ppn),
      .dc_kill_i       (dc_kill),
      .dc_rsp_o        (dc_rsp),
      .dc_status_o     (dc_status),
      .clean_req_i     (dc_clean_req),
      .clean_done_o    (clean_done),
      .dev_req_i       (dev_req),
      .dev_ready_o     (dev_ready),
      .dev_rsp_o       (dev_rsp),
      .refill_axi_req_o(refill_req),
      .refill_axi_rsp_i(refill_rsp),
      .wb_axi_req_o    (wb_req),
      .wb_axi_rsp_i    (wb_rsp),
      .dev_axi_req_o   (dev_axi_req),
      .dev_axi_rsp_i   (dev_axi_rsp),
      .amo_window_i    (amo_window),
      .amo_window_gnt_o(amo_window_gnt),
      .ptw_lock_valid_i(ptw_lock_valid),
      .ptw_lock_gnt_o  (ptw_lock_gnt),
      .snoop_inv_o     (snoop_inv),
      .snoop_req_i     (snoop_req),
      .snoop_rsp_o     (snoop_rsp),
      .bus_err_irq_o   (bus_err_irq),
      .trap_i          (1'b0),
      .err_o           (err),
      .inj_tag_i       (inj_tag),
      .inj_data_i      (inj_data),
      .inj_tag_fire_o  (inj_tag_fire),
      .inj_data_fire_o (inj_data_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Fault injection through the RAM models' flip_bit (data: u_data.gen_bank[b].gen_way[w].u_data,
  // tags: u_tag.gen_tag_copy[p].gen_way[w].u_tag); one request flips a bit in every selected way
  // ---------------------------------------------------------------------------------------------
  int unsigned                fl_cnt = 0;
  bit                         fl_tag;
  int unsigned                fl_bank;
  int unsigned                fl_set;
  int unsigned                fl_bit;
  logic        [ NumWays-1:0] fl_ways;
  logic        [NumPipes-1:0] fl_pipes = '1;  // tag flips: the pipes' copies to change

  for (genvar gb = 0; gb < LineWords; gb++) begin : gen_flip_bank
    for (genvar gw = 0; gw < NumWays; gw++) begin : gen_flip_way
      always @(fl_cnt) begin
        if (!fl_tag && fl_bank == gb && fl_ways[gw]) begin
          u_dut.u_data.gen_bank[gb].gen_way[gw].u_data.flip_bit(fl_set, fl_bit);
        end
      end
    end
  end
  for (genvar gp = 0; gp < NumPipes; gp++) begin : gen_flip_pipe
    for (genvar gw = 0; gw < NumWays; gw++) begin : gen_flip_way
      always @(fl_cnt) begin
        if (fl_tag && fl_ways[gw] && fl_pipes[gp]) begin
          u_dut.u_tag.gen_tag_copy[gp].gen_way[gw].u_tag.flip_bit(fl_set, fl_bit);
        end
      end
    end
  end

  task automatic flip(bit tag, int unsigned set, int unsigned bank, logic [NumWays-1:0] ways,
                      int unsigned bitpos, logic [NumPipes-1:0] pipes = '1);
    fl_pipes = pipes;
    fl_tag   = tag;
    fl_set   = set;
    fl_bank  = bank;
    fl_ways  = ways;
    fl_bit   = bitpos;
    fl_cnt++;
    #1;
  endtask

  // Way of a line, read from the stored tags of the last pipe's copy through hierarchy (the
  // tests that must give a fault to one way of a set only; the tag entry holds PA[55:12] and
  // its parity bit). Returns -1 when no valid-looking copy matches.
  int unsigned pk_cnt = 0;
  int unsigned pk_set;
  logic [NumWays-1:0][TagBits-1:0] pk_tag;
  for (genvar gw = 0; gw < NumWays; gw++) begin : gen_peek_way
    always @(pk_cnt) begin
      pk_tag[gw] = u_dut.u_tag.gen_tag_copy[NumPipes-1].gen_way[gw].u_tag.mem[pk_set];
    end
  end

  task automatic way_of(u64 addr, output int way);
    logic [TagWidth-1:0] t;
    t = addr[PAddrWidth-1:TagLsb];
    pk_set = int'(addr[11:6]);
    pk_cnt++;
    #1;
    way = -1;
    for (int w = 0; w < int'(NumWays); w++) begin
      if (pk_tag[w][TagWidth-1:0] == t || pk_tag[w][TagBits-1:1] == t) way = w;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Testbench objects
  // ---------------------------------------------------------------------------------------------
  string test_name;
  int unsigned seed, cycles, resets, flips, lat, ready, drain_wait_fill, cleans;
  dc_tb_rng   rng;
  dc_tb_image axi_mem;
  dc_tb_image dev_mem;
  dc_tb_ref   rf;
  dc_tb_gen   gen;
  dc_tb_sb    sb;
  dc_tb_axi_slave refill_axi, wb_axi, dev_axi;
  dc_tb_lsu    lsu;
  dc_tb_snoop  snp;
  dc_tb_ptw    pw;
  // the snoop model's own random stream: the other models' streams stay as they were
  dc_tb_rng    snp_rng;
  bit          inj_data_fired = 1'b0;  // injection fired: disarm at the next falling edge
  bit          inj_tag_fired = 1'b0;
  int unsigned inj_data_fires = 0;  // injections fired
  int unsigned inj_tag_fires = 0;
  int unsigned snoops, lrsc;
  int unsigned poison_rule;  // writes into a poisoned line are not performed (default)
  u64 now = 0;
  bit in_reset = 1'b1;
  bit running = 1'b0;
  u64 flipped[u64];  // (set, bank, way) already given a fault

  // Clean request of the test flow, the request of the previous cycle, and the cycles
  // clean_done_o was seen high
  bit clean_on = 1'b0;
  logic clean_req_prev = 1'b0;
  u64 clean_done_cycles = 0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("flips=%d", flips)) flips = 0;
    if (!$value$plusargs("lat=%d", lat)) lat = 40;
    if (!$value$plusargs("ready=%d", ready)) ready = 70;
    if (!$value$plusargs("cleans=%d", cleans)) cleans = 0;
    if (!$value$plusargs("dbg_line=%h", dbg_line)) dbg_line = '1;
    // +poison_rule=0 turns the rule off in the model (for a planted-bug run only).
    if (!$value$plusargs("poison_rule=%d", poison_rule)) poison_rule = 1;
    rng = new(u64'(seed));
    snp_rng = new(u64'(seed) ^ 64'h5e00_9000_0000_0001);
    axi_mem = new(64'h0A11_0000_0000_0001);
    dev_mem = new(64'h0DE7_0000_0000_0002);
    rf = new(axi_mem.salt, dev_mem.salt);
    gen = new(rng, NumWays);
    sb = new(rf);
    sb.poison_rule = (poison_rule != 0);
    refill_axi = new(dc_tb_axi_slave::PortRefill, "refill", rng, axi_mem, sb, NumMshrs);
    wb_axi = new(dc_tb_axi_slave::PortWb, "write-back", rng, axi_mem, sb, NumWbb);
    dev_axi = new(dc_tb_axi_slave::PortDev, "device", rng, dev_mem, sb, 1);
    sb.refill = refill_axi;
    sb.wb = wb_axi;
    refill_axi.lat_max = lat;
    wb_axi.lat_max = lat;
    dev_axi.lat_max = lat;
    refill_axi.ready_pct = ready;
    wb_axi.ready_pct = ready;
    dev_axi.ready_pct = ready;
    lsu = new(rng, gen, rf, sb, dev_axi, NumPipes, Cfg.lq_entries, Cfg.sq_entries, Cfg.rob_entries);
    if (!$value$plusargs("drain_wait_fill=%d", drain_wait_fill)) drain_wait_fill = 0;
    lsu.drain_wait_fill = (drain_wait_fill != 0);
    snp = new(snp_rng, rf, sb, gen, axi_mem, refill_axi, wb_axi);
    pw = new(rf, sb, Cfg.num_walkers);
    if (!$value$plusargs("snoops=%d", snoops)) snoops = 0;
    if (!$value$plusargs("lrsc=%d", lrsc)) lrsc = 0;
    for (int unsigned k = 0; k < 2 * gen.num_sets; k++) sb.ro_line[gen.ro_line(k)>>6] = 1'b1;
    $display("tb_elm_dcache: %0d pipes, %0d ways, %0d MSHRs, %0d WBB entries; test %s seed %0d",
             NumPipes, NumWays, NumMshrs, NumWbb, test_name, seed);
    running = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle loop: drive at the falling edge, sample before the rising edge
  // ---------------------------------------------------------------------------------------------
  dc_req_t     t_req [MaxPipes];
  logic        t_kill[MaxPipes];
  dc_rsp_t     t_rsp [MaxPipes];
  dc_dev_req_t t_dev;

  // Raw lookups: with raw_on the test drives exact requests per pipe and cycle in place of the
  // LSU model (which must be idle): raw_req[p] is sent in the next AG (one shot) with the number
  // raw_tag[p], and its DC2 response is queued in raw_done.
  typedef struct {
    int      id;
    int      pipe;
    u64      cycle;
    dc_rsp_t rsp;
  } raw_out_t;
  bit raw_on = 1'b0;
  dc_req_t raw_req[MaxPipes];
  int raw_tag[MaxPipes];
  int raw_ag[MaxPipes];
  int raw_dc1[MaxPipes];
  int raw_dc2[MaxPipes];
  raw_out_t raw_done[$];

  // Walker lookups seen on the D-cache side of the walker port (a last-pipe request that is not
  // the LSU model's), and store writes on pipe 0, through DC2: cases of the walker tests.
  int unsigned w_ag = 0;  // 0 none, 1 read, 2 write (compare-and-set write step)
  int unsigned w_dc1 = 0;
  bit s0_dc1 = 1'b0;  // a store lookup on pipe 0 (not the last pipe)
  int unsigned w_wr_dc2[dc_status_e];  // DC2 outcomes of walker writes
  int unsigned w_wr_with_drain = 0;  // walker write and a pipe-0 drain both DcHit in one DC2
  int unsigned w_wr_and_drain = 0;  // walker write hit and a pipe-0 drain in one DC2 cycle
  u64 w_wr_nohit_cycle = 0;  // last cycle a walker write got no DcHit
  u64 w_rd_ag_cycle = 0;  // last cycle a walker read was in AG

  function automatic void observe_walker(u64 t);
    localparam int unsigned L = NumPipes - 1;
    bit walker;
    walker = dc_req[L].valid && (!lsu_req[L].valid || dc_req[L] != lsu_req[L]);
    // the DC2 response of a request seen here at sample t comes at sample t + 2, while the
    // request's kind is in w_dc1 (before the shift below)
    if (w_dc1 == 2) begin
      if (!w_wr_dc2.exists(dc_rsp[L].status)) w_wr_dc2[dc_rsp[L].status] = 0;
      w_wr_dc2[dc_rsp[L].status]++;
      if (dc_rsp[L].status != DcHit) w_wr_nohit_cycle = t;
      if (NumPipes > 1 && s0_dc1 && !dc_kill[0] && dc_rsp[L].status == DcHit) begin
        w_wr_and_drain++;
        if (dc_rsp[0].status == DcHit) w_wr_with_drain++;
        $display(
            "[%0d] walker compare-and-set write (pipe %0d, DcHit) and a store drain (pipe 0, %s) in the same DC2 cycle",
            t, L, dc_rsp[0].status.name());
      end
    end
    w_dc1 = w_ag;
    w_ag  = walker ? ((dc_req[L].op == DcOpStore) ? 2 : 1) : 0;
    if (w_ag == 1) w_rd_ag_cycle = t;
    s0_dc1 = (NumPipes > 1) && dc_req[0].valid && (dc_req[0].op == DcOpStore);
  endfunction

  initial begin
    clean_req = 1'b0;
    lsu_req = '0;
    lsu_kill = '0;
    dev_req = '0;
    refill_rsp = '0;
    wb_rsp = '0;
    dev_axi_rsp = '0;
    snoop_req = '0;
    ptw_req = '0;
    for (int p = 0; p < MaxPipes; p++) begin
      raw_req[p] = '0;
      raw_tag[p] = -1;
      raw_ag[p]  = -1;
      raw_dc1[p] = -1;
      raw_dc2[p] = -1;
    end
    amo_window = 1'b0;
    inj_tag = '0;
    inj_data = '0;
    wait (running);
    forever begin
      @(negedge clk);
      if (in_reset) begin
        clean_req = 1'b0;
        lsu_req = '0;
        lsu_kill = '0;
        ptw_req = '0;
        dev_req = '0;
        refill_rsp = '0;
        wb_rsp = '0;
        dev_axi_rsp = '0;
        snoop_req = '0;
      end else begin
        if (raw_on) begin
          for (int p = 0; p < MaxPipes; p++) begin
            t_req[p] = raw_req[p];
            t_kill[p] = 1'b0;
            raw_ag[p] = raw_req[p].valid ? raw_tag[p] : -1;
            raw_req[p].valid = 1'b0;
          end
          t_dev = '0;
        end else begin
          lsu.drive(now, t_req, t_kill, t_dev);
        end
        for (int p = 0; p < int'(NumPipes); p++) begin
          lsu_req[p]  = t_req[p];
          lsu_kill[p] = t_kill[p];
        end
        dev_req = t_dev;
        pw.drive(now);
        ptw_req   = pw.req;
        clean_req = clean_on;
        refill_axi.drive(now, refill_rsp);
        wb_axi.drive(now, wb_rsp);
        dev_axi.drive(now, dev_axi_rsp);
        snp.drive(now);
        snoop_req = snp.req;
        // the safety unit clears ARM at the edge of the corrupted write
        if (inj_data_fired) inj_data.arm = 1'b0;
        if (inj_tag_fired) inj_tag.arm = 1'b0;
        inj_data_fired = 1'b0;
        inj_tag_fired  = 1'b0;
      end
      #4;
      now++;
      sb.now = now;
      rf.now = now;
      if (!in_reset) begin
        for (int p = 0; p < MaxPipes; p++) t_rsp[p] = '0;
        for (int p = 0; p < int'(NumPipes); p++) t_rsp[p] = lsu_rsp[p];
        refill_axi.sample(now, refill_req, refill_rsp);
        wb_axi.sample(now, wb_req, wb_rsp);
        dev_axi.sample(now, dev_axi_req, dev_axi_rsp);
        if (raw_on) begin
          for (int p = 0; p < int'(NumPipes); p++) begin
            if (raw_dc2[p] >= 0) begin
              raw_done.push_back('{id: raw_dc2[p], pipe: p, cycle: now, rsp: t_rsp[p]});
            end
            raw_dc2[p] = raw_dc1[p];
            raw_dc1[p] = raw_ag[p];
            raw_ag[p]  = -1;
          end
        end else begin
          lsu.sample(now, t_rsp, dc_status, dev_ready, dev_rsp, dev_req);
        end
        pw.sample(now, ptw_ready, ptw_rsp);
        observe_walker(now);
        snp.sample(now, snoop_rsp, snoop_inv);
        if (inj_data_fire) begin
          if (!inj_data.arm) sb.fail("inj_data_fire_o without an armed request");
          inj_data_fired = 1'b1;
          inj_data_fires++;
        end
        if (inj_tag_fire) begin
          if (!inj_tag.arm) sb.fail("inj_tag_fire_o without an armed request");
          inj_tag_fired = 1'b1;
          inj_tag_fires++;
        end
        if (err.err.valid) sb.on_err(err);
        if (bus_err_irq) sb.irq_seen++;
        // clean_done_o may lag the request's fall by one cycle (a registered state)
        if (clean_done) begin
          clean_done_cycles++;
          if (!clean_req && !clean_req_prev) sb.fail("clean_done_o without a clean request");
        end
        clean_req_prev = clean_req;
        if (now > MaxCycles) sb.fail($sformatf("time-out: %0d cycles", MaxCycles));
        if (!lsu.idle() && now - lsu.last_progress > WatchdogCycles) begin
          $display("%s", lsu.dump());
          $display("MSHR busy %b, mshr_avail %b", dc_status.busy, dc_status.mshr_avail);
          sb.fail($sformatf(
                  "watchdog: no operation retired or drained for %0d cycles", WatchdogCycles));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test flow helpers (act one time unit after the rising edge)
  // ---------------------------------------------------------------------------------------------
  task automatic step(int unsigned n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic do_reset(int unsigned n);
    rst_n = 1'b0;
    in_reset = 1'b1;
    lsu.reset(now);
    refill_axi.reset();
    wb_axi.reset();
    dev_axi.reset();
    snp.reset();
    pw.reset();
    step(n);
    rf.resync(axi_mem, dev_mem);
    rst_n = 1'b1;
    step(1);
    in_reset = 1'b0;
    lsu.last_progress = now;
  endtask

  function automatic bit raw_busy();
    for (int p = 0; p < MaxPipes; p++) begin
      if (raw_req[p].valid || raw_ag[p] >= 0 || raw_dc1[p] >= 0 || raw_dc2[p] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit all_idle();
    return lsu.idle() && refill_axi.idle() && wb_axi.idle() && dev_axi.idle() &&
           dc_status.busy == '0 && snp.idle() && pw.idle() && !raw_busy();
  endfunction

  task automatic wait_idle(string what);
    u64 t0;
    t0 = now;
    while (!all_idle()) begin
      step();
      if (now - t0 > 200000) begin
        $display("%s", lsu.dump());
        sb.fail($sformatf(
                "%s: not idle after %0d cycles (MSHR busy %b, AXI idle %b%b%b)",
                what,
                now - t0,
                dc_status.busy,
                refill_axi.idle(),
                wb_axi.idle(),
                dev_axi.idle()
                ));
      end
    end
    step(4);
  endtask

  // Clean sweep (FENCE.I) on a quiet cache: clean_req_i held until clean_done_o. When it is
  // done every B response has been received, and the AXI memory equals the architectural image
  // of every line stored to. clean_wbs counts the write-backs the sweep made.
  int unsigned clean_wbs;  // write-backs of the last clean sweep
  bit          snoop_in_clean = 1'b0;  // send a snoop while the sweep runs

  task automatic do_clean(string what);
    u64 t0;
    int unsigned wb0;
    wait_idle({what, ": before the clean sweep"});
    wb0 = sb.writebacks;
    clean_done_cycles = 0;
    t0 = now;
    clean_on = 1'b1;
    if (snoop_in_clean) begin
      // a snoop during the sweep waits for at most one step of it (doc/units/dcache.rst,
      // Clean sweep)
      snp.directed = 1'b1;
      snp.start(elm_bus_pkg::SnoopCleanInvalidate, gen.pool_line(
                rng.below(gen.num_tags), gen.sets[rng.below(gen.num_sets)]) >> 6);
      snp.n_in_clean++;
    end
    while (clean_done_cycles == 0) begin
      step();
      if (!lsu.idle()) sb.fail({what, ": lookup traffic during the clean sweep"});
      if (now - t0 > 200000) begin
        sb.fail($sformatf(
                "%s: clean_done_o not raised %0d cycles after clean_req_i (WBB path idle %b)",
                what,
                now - t0,
                wb_axi.idle()
                ));
      end
    end
    // clean_done_o was sampled before this edge: the B responses it waits for are all taken
    if (!wb_axi.idle()) begin
      sb.fail($sformatf("%s: clean_done_o with write-backs still waiting for B", what));
    end
    // ... and every write-back has landed: memory is checked in the cycle of clean_done_o
    sb.final_compare(axi_mem);
    clean_on  = 1'b0;
    clean_wbs = sb.writebacks - wb0;
    sb.cleans++;
    $display("[%0d] %s: clean sweep done in %0d cycles, %0d write-backs", now, what, now - t0,
             clean_wbs);
    // the write-back buffer was empty: no write-back follows the done
    step(8);
    if (!wb_axi.idle() || sb.writebacks != wb0 + clean_wbs) begin
      sb.fail($sformatf("%s: write-back traffic after clean_done_o", what));
    end
  endtask

  // Eviction sweep after a clean sweep: no dirty line was left, so nothing is written back.
  task automatic sweep_after_clean(string what);
    int unsigned wb0;
    wb0 = sb.writebacks;
    sweep(touched_sets());
    if (sb.writebacks != wb0) begin
      sb.fail($sformatf(
              "%s: %0d lines written back by an eviction sweep after the clean sweep",
              what,
              sb.writebacks - wb0
              ));
    end
  endtask

  // Loads of 3 x ways clean lines into each set given: every dirty line there is written back.
  typedef int unsigned int_q_t[$];

  task automatic sweep(int_q_t sets);
    foreach (sets[i]) begin
      for (int unsigned k = 0; k < 3 * NumWays; k++) begin
        gen.push(TbLoad, SweepBase + 64'(k) * 4096 + 64'(sets[i]) * 64, 3, 0);
      end
    end
    wait_idle("eviction sweep");
  endtask

  // Sets of every line stored to.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int_q_t touched_sets();
    int_q_t q;
    bit     seen[int unsigned];
    foreach (rf.touched[l]) begin
      if (!seen.exists(int'(l[5:0]))) begin
        seen[int'(l[5:0])] = 1'b1;
        q.push_back(int'(l[5:0]));
      end
    end
    return q;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  task automatic run_op(op_kind_e kind, u64 addr, int size, u64 data, output dc_tb_op op);
    op = gen.make(kind, addr, size, data);
    gen.queue.push_back(op);
    wait_idle($sformatf("directed %s at %h", kind.name(), addr));
  endtask

  function automatic void check_events(string what, int unsigned min_n, bit unc, u64 dw,
                                       bit check_addr, logic [7:0] syn, bit check_syn);
    if (sb.err_log.size() < min_n) begin
      sb.fail($sformatf(
              "%s: %0d err_o events, expected at least %0d", what, sb.err_log.size(), min_n));
    end
    foreach (sb.err_log[i]) begin
      array_err_t e;
      e = sb.err_log[i].err;
      if (e.uncorrectable != unc || (check_addr && u64'(e.addr) >> 3 != dw) ||
          (check_syn && e.syndrome != syn)) begin
        sb.fail($sformatf(
                "%s: err_o event %p (cycle %0d); expected uncorrectable %b addr %h%s",
                what,
                e,
                sb.err_cycle[i],
                unc,
                dw << 3,
                check_syn ? $sformatf(
                    " syndrome %h", syn
                ) : ""
                ));
      end
    end
    $display("[%0d] %s: %0d err_o event(s) as expected", now, what, sb.err_log.size());
  endfunction

  function automatic void clear_events();
    sb.err_log.delete();
    sb.err_cycle.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_random();
    u64 reset_at[$];
    u64 flip_at [$];
    u64 clean_at[$];
    u64 t0;
    for (int i = 0; i < int'(resets); i++)
      reset_at.push_back(u64'(rng.range(cycles / 5, cycles * 4 / 5)));
    for (int i = 0; i < int'(cleans); i++)
      clean_at.push_back(u64'(rng.range(cycles / 10, cycles * 9 / 10)));
    clean_at.sort();
    for (int i = 0; i < int'(flips); i++) flip_at.push_back(u64'(rng.range(100, cycles)));
    reset_at.sort();
    gen.lrsc_pml = lrsc;
    if (snoops != 0) gen.ro_pct = 10;
    snp.pml = snoops;
    gen.random_on = 1'b1;
    t0 = now;
    while (now - t0 < u64'(cycles)) begin
      step();
      if (reset_at.size() != 0 && now - t0 >= reset_at[0]) begin
        void'(reset_at.pop_front());
        $display("[%0d] reset in the middle of traffic (%0d operations in flight)", now,
                 lsu.rob.size());
        do_reset(rng.range(1, 4));
      end
      if (clean_at.size() != 0 && now - t0 >= clean_at[0]) begin
        void'(clean_at.pop_front());
        gen.random_on = 1'b0;
        snp.pml = 0;
        snoop_in_clean = (snoops != 0);
        do_clean("clean sweep in random traffic");
        snoop_in_clean = 1'b0;
        snp.pml = snoops;
        gen.random_on = 1'b1;
      end
      foreach (flip_at[i]) begin
        if (now - t0 == flip_at[i]) begin
          int unsigned s, b, w, bt;
          u64 key;
          s   = gen.sets[rng.below(gen.num_sets)];
          b   = rng.below(LineWords);
          w   = rng.below(NumWays);
          bt  = rng.below(CodeWidth);
          key = 64'(s * 128) + 64'(b * 16) + 64'(w);
          if (!flipped.exists(key)) begin
            flipped[key] = 1;
            sb.record_flip(s, b, bt);
            flip(1'b0, s, b, NumWays'(1) << w, bt);
          end
        end
      end
    end
    gen.random_on = 1'b0;
    snp.pml = 0;
    wait_idle("end of random traffic");
    sb.report("random traffic");
    if (snoops != 0) begin
      snp.report("random snoops");
      if (snp.n_rsp == 0 || snp.n_inv == 0 || snp.n_cln == 0 || snp.n_cinv == 0 ||
          snp.n_hit == 0 || snp.n_dirty == 0 || snp.n_notices == 0 || snp.n_refilling == 0 ||
          snp.n_wb == 0 || sb.stale_checked == 0 || sb.ro_checked == 0 ||
          (lrsc != 0 && snp.n_resv == 0) || (cleans != 0 && snp.n_in_clean == 0)) begin
        sb.fail({
                "a snoop case (operation, hit, dirty, notice, refilling line, line in the ",
                "write-back path, reserved line, load after a notice) did not occur"
                });
      end
    end
    // FENCE.I clean sweep: memory equals the reference without any eviction, and an eviction
    // sweep afterwards finds no dirty line
    do_clean("clean sweep after random traffic");
    sweep_after_clean("random traffic");
    sb.final_compare(axi_mem);
    check_counts();
  endtask

  function automatic void check_counts();
    if (sb.loads_checked == 0 || sb.misses == 0 || sb.merges == 0 || sb.writebacks == 0 ||
        sb.drains == 0 || sb.conflicts == 0 || sb.nomshr == 0) begin
      sb.report("coverage");
      sb.fail({
              "an event class (hit, miss, merge, write-back, drain, conflict, no MSHR) ",
              "did not occur"
              });
    end
    if (lsu.num_pipes > 1 && sb.drain_low == 0) begin
      sb.fail("no store drain used the lookup port of a lower pipe");
    end
    if (sb.irq_seen != sb.irq_expected) begin
      sb.fail($sformatf(
              "bus_err_irq_o pulsed %0d cycles, %0d error responses to write-backs",
              sb.irq_seen,
              sb.irq_expected
              ));
    end
  endfunction

  // Loads of 3 x ways other lines into the set of addr: every line there is evicted.
  task automatic evict_set_of(u64 addr);
    for (int unsigned k = 0; k < 3 * NumWays; k++) begin
      gen.push(TbLoad, SweepBase + 64'(k) * 4096 + (addr & 64'hfc0), 3, 0);
    end
    wait_idle("eviction of a set");
    rf.evicted(addr);
  endtask

  // One SC in a quiet cache: the reservation model gives the expected sc_fail (checked in the
  // LSU model); here the test also checks the outcome it planned and that nothing was refilled.
  task automatic run_sc(u64 addr, u64 data, bit exp_fail, string what);
    dc_tb_op     op;
    int unsigned rd0;
    rd0 = refill_axi.reads_done;
    run_op(TbSc, addr, 3, data, op);
    if (op.state != StDone || op.sc_fail != exp_fail) begin
      sb.fail($sformatf(
              "SC, %s: %s, sc_fail %b, expected %b: %s",
              what,
              op.state.name(),
              op.sc_fail,
              exp_fail,
              op.describe()
              ));
    end
    if (exp_fail && refill_axi.reads_done != rd0) begin
      sb.fail($sformatf("SC, %s: a failing SC refilled a line: %s", what, op.describe()));
    end
    $display("[%0d] SC, %s: sc_fail %b as expected", now, what, op.sc_fail);
  endtask

  // LR reservation, SC success and failure (other address, no reservation, evicted line).
  task automatic lr_sc_directed();
    dc_tb_op op;
    u64 x;
    x = DirBase + 64'h40000 + 64'(20) * 64 + 16;
    run_op(TbLoad, x, 3, 0, op);
    run_op(TbLr, x, 3, 0, op);
    if (op.state != StDone || op.passes != 1)
      sb.fail($sformatf("LR did not hit: %s", op.describe()));
    run_sc(x, 64'h5c5c_0000_1111_2222, 1'b0, "reserved address");
    run_op(TbLoad, x, 3, 0, op);
    run_sc(x, 64'h5c5c_0000_3333_4444, 1'b1, "no reservation (the last SC cleared it)");
    run_op(TbLr, x, 3, 0, op);
    run_sc(x + 8, 64'h5c5c_0000_5555_6666, 1'b1, "other address of the reserved line");
    run_sc(x, 64'h5c5c_0000_7777_8888, 1'b1, "after a failed SC (reservation cleared)");
    run_op(TbLr, x, 3, 0, op);
    evict_set_of(x);
    run_sc(x, 64'h5c5c_0000_9999_aaaa, 1'b1, "reserved line evicted");
    run_op(TbLr, x, 3, 0, op);
    run_op(TbLr, x, 3, 0, op);
    run_sc(x, 64'h5c5c_0000_bbbb_cccc, 1'b0, "line refilled and reserved again");
    run_op(TbLoad, x, 3, 0, op);
    if (sb.sc_ok < 2 || sb.sc_failed < 4 || sb.lr_hits < 4) begin
      sb.fail("LR/SC: not every planned outcome was observed");
    end
  endtask

  // Clean sweep: dirty lines in two sets (no more than the ways), the sweep writes each back,
  // the lines stay valid (loads hit without refill), and no dirty line is left.
  task automatic clean_directed();
    dc_tb_op op;
    u64      a  [$];
    int unsigned rd0, irq0;
    for (int unsigned k = 0; k < NumWays; k++) begin
      int unsigned word;
      word = k % LineWords;
      a.push_back(DirBase + 64'h50000 + 64'(k) * 4096 + 64'(33) * 64 + 64'(word) * 8);
    end
    a.push_back(DirBase + 64'h58000 + 64'(34) * 64 + 40);
    // a dirty line in the last set: its write-back is the last of the sweep, so clean_done_o
    // must wait for its B response
    a.push_back(DirBase + 64'h5c000 + 64'(63) * 64 + 16);
    // a dirty line whose write-back is answered SLVERR: the one bus_err_irq_o pulse
    a.push_back(WrErrBase + 64'(35) * 64 + 8);
    foreach (a[i]) run_op(TbStore, a[i], 3, 64'hc1ea_0000_0000_0000 | 64'(i), op);
    irq0 = sb.irq_seen;
    do_clean("directed clean sweep");
    if (sb.irq_seen != irq0 + 1) begin
      sb.fail($sformatf(
              "bus_err_irq_o pulsed %0d cycles for one write-back error", sb.irq_seen - irq0));
    end
    if (clean_wbs < a.size()) begin
      sb.fail($sformatf(
              "clean sweep wrote back %0d lines, %0d lines were dirty", clean_wbs, a.size()));
    end
    rd0 = refill_axi.reads_done;
    foreach (a[i]) begin
      run_op(TbLoad, a[i], 3, 0, op);
      if (op.passes != 1 || op.hist.substr(0, 1) != "Hi") begin
        sb.fail($sformatf("line not valid after the clean sweep: %s", op.describe()));
      end
    end
    if (refill_axi.reads_done != rd0) sb.fail("the clean sweep invalidated lines (refills)");
    $display("[%0d] lines stay valid after the clean sweep", now);
    sweep_after_clean("directed");
    sb.final_compare(axi_mem);
  endtask


  // ---------------------------------------------------------------------------------------------
  // Double-bit errors in dirty data, fault-injection hooks, snoops (directed)
  // ---------------------------------------------------------------------------------------------
  task automatic ecc_dirty_directed();
    dc_tb_op op;
    u64 d, e;
    int unsigned r1, r2, eh0, wbs, n_unc;
    logic [NumWays-1:0] all_ways;
    all_ways = '1;
    d = DirBase + 64'h60000 + 64'(14) * 64 + 16;
    run_op(TbLoad, d, 3, 0, op);
    run_op(TbStore, d, 2, 64'h1111_2222, op);
    r1 = rng.below(CodeWidth);
    r2 = (r1 + 1 + rng.below(CodeWidth - 1)) % CodeWidth;
    flip(1'b0, 14, 2, all_ways, r1);
    flip(1'b0, 14, 2, all_ways, r2);
    sb.ecc_double_on = 1'b1;
    sb.ecc_double_dw = d >> 3;
    clear_events();
    eh0 = sb.ecc_err_hits;
    run_op(TbLoad, d, 3, 0, op);
    if (sb.ecc_err_hits != eh0 + 1) sb.fail("double-bit error in dirty data: no ecc_err");
    check_events("double-bit error, dirty data", 1, 1'b1, d >> 3, 1'b1, hsiao_column(r1
                 ) ^ hsiao_column(r2), 1'b1);
    sb.ecc_dirty_hits++;
    // a partial store merges into the word and keeps it poisoned
    clear_events();
    run_op(TbStore, d + 4, 2, 64'h3333_4444, op);
    check_events("partial store into a double-bit word", 1, 1'b1, d >> 3, 1'b1, hsiao_column(r1
                 ) ^ hsiao_column(r2), 1'b1);
    clear_events();
    run_op(TbLoad, d, 3, 0, op);
    if (sb.ecc_err_hits != eh0 + 2) sb.fail("a partial store re-encoded a double-bit word as good");
    // the syndrome of the poisoned word (the poison code) is checked by +test=poison_flip
    check_events("load after the partial store (still poisoned)", 1, 1'b1, d >> 3, 1'b1, 8'h00,
                 1'b0);
    // a store of the whole doubleword writes good data
    clear_events();
    run_op(TbStore, d, 3, 64'h5555_6666_7777_8888, op);
    sb.ecc_double_on = 1'b0;
    clear_events();
    run_op(TbLoad, d, 3, 0, op);
    if (sb.err_log.size() != 0) sb.fail("event after a full store replaced the poisoned word");
    $display("[%0d] double-bit error in dirty data: ecc_err, kept poisoned by a partial store",
             now);
    // a double-bit word of a dirty line written back: an uncontained event, never dropped
    e = DirBase + 64'h64000 + 64'(15) * 64 + 40;
    run_op(TbLoad, e, 3, 0, op);
    run_op(TbStore, e, 1, 64'h9abc, op);
    flip(1'b0, 15, 5, all_ways, r1);
    flip(1'b0, 15, 5, all_ways, r2);
    sb.lost[e>>6] = 1'b1;
    clear_events();
    wbs = sb.writebacks;
    evict_set_of(e);
    n_unc = 0;
    foreach (sb.err_log[i]) begin
      if (sb.err_log[i].err.uncorrectable && sb.err_log[i].uncontained &&
          sb.err_log[i].src == elm_safety_pkg::SrcDcData && (u64'(sb.err_log[i].err.addr) >> 3) ==
          (e >> 3)) begin
        n_unc++;
      end
    end
    if (sb.writebacks != wbs + 1 || n_unc != 1) begin
      sb.fail($sformatf(
              "write-back of a double-bit word: %0d write-backs, %0d uncontained events",
              sb.writebacks - wbs,
              n_unc
              ));
    end
    sb.wbb_uncontained++;
    $display("[%0d] double-bit word written back: one uncontained event", now);
  endtask

  task automatic inject_directed();
    dc_tb_op op;
    u64 x;
    int unsigned b, bt, f0, rd0;
    // data, one bit: the first word written after arming is the refill's critical word
    x = DirBase + 64'h68000 + 64'(16) * 64 + 32;
    b = rng.below(CodeWidth);
    f0 = inj_data_fires;
    inj_data = '{arm: 1'b1, bit0: 8'(b), double_flip: 1'b0, bit1: 8'd0};
    clear_events();
    run_op(TbLoad, x, 3, 0, op);
    if (inj_data_fires != f0 + 1 || inj_data.arm) sb.fail("data injection did not fire once");
    check_events("injected single-bit data error", 1, 1'b0, x >> 3, 1'b1, hsiao_column(b), 1'b1);
    // data, two bits in a clean line: dropped and refetched
    x = DirBase + 64'h68000 + 64'(17) * 64 + 32;
    rd0 = refill_axi.reads_done;
    inj_data = '{arm: 1'b1, bit0: 8'(b), double_flip: 1'b1, bit1: 8'((b + 1) % CodeWidth)};
    clear_events();
    run_op(TbLoad, x, 3, 0, op);
    if (inj_data_fires != f0 + 2 || refill_axi.reads_done != rd0 + 2) begin
      sb.fail($sformatf(
              "double-bit injection: %0d fires, %0d refills",
              inj_data_fires - f0,
              refill_axi.reads_done - rd0
              ));
    end
    check_events("injected double-bit data error, clean line", 1, 1'b0, x >> 3, 1'b1, hsiao_column(b
                 ) ^ hsiao_column((b + 1) % CodeWidth), 1'b1);
    // tag: the refill's tag is stored with a flipped bit; the next lookup drops and refetches
    x = DirBase + 64'h68000 + 64'(18) * 64;
    bt = rng.below(TagBits);
    f0 = inj_tag_fires;
    rd0 = refill_axi.reads_done;
    inj_tag = '{arm: 1'b1, bit0: 8'(bt), double_flip: 1'b0, bit1: 8'd0};
    run_op(TbLoad, x, 3, 0, op);
    clear_events();
    run_op(TbLoad, x, 3, 0, op);
    if (inj_tag_fires != f0 + 1 || refill_axi.reads_done != rd0 + 2) begin
      sb.fail(
          $sformatf(
          "tag injection: %0d fires, %0d refills", inj_tag_fires - f0, refill_axi.reads_done - rd0
          ));
    end
    check_events("injected tag parity error", 1, 1'b0, 0, 1'b0, 8'h01, 1'b1);
    if (sb.err_log[0].src != elm_safety_pkg::SrcDcTag) sb.fail("tag event with a data source");
    $display("[%0d] injection hooks: data (one and two bits) and tag, each fired once", now);
  endtask

  // One directed snoop on a quiet cache: the model checks the response; the test checks the
  // expected hit and dirty flags.
  task automatic snoop_run(elm_bus_pkg::snoop_op_e op, u64 addr, bit exp_hit, bit exp_dirty,
                           bit exp_err, string what);
    u64 t0;
    snp.directed = 1'b1;
    snp.start(op, addr >> 6);
    t0 = now;
    while (!snp.idle()) begin
      step();
      if (now - t0 > 50000) sb.fail({what, ": snoop not answered"});
    end
    if (snp.last_rsp.hit != exp_hit || snp.last_rsp.dirty != exp_dirty ||
        (snp.last_rsp.resp == elm_bus_pkg::SnoopRespError) != exp_err) begin
      sb.fail($sformatf(
              "%s: snoop %s of %h answered hit %b dirty %b resp %s",
              what,
              op.name(),
              addr,
              snp.last_rsp.hit,
              snp.last_rsp.dirty,
              snp.last_rsp.resp.name()
              ));
    end
    $display("[%0d] snoop, %s: hit %b dirty %b resp %s in %0d cycles", now, what, snp.last_rsp.hit,
             snp.last_rsp.dirty, snp.last_rsp.resp.name(), now - t0);
  endtask

  task automatic snoop_directed();
    dc_tb_op op;
    u64 y;
    int unsigned rd0, wbs, n0;
    y = DirBase + 64'h70000 + 64'(40) * 64 + 8;
    // Clean of a dirty line: written back, the line stays valid and clean
    run_op(TbStore, y, 3, 64'h0c1e_a000_0000_0001, op);
    snoop_run(elm_bus_pkg::SnoopClean, y, 1'b1, 1'b1, 1'b0, "clean of a dirty line");
    rd0 = refill_axi.reads_done;
    run_op(TbLoad, y, 3, 0, op);
    if (refill_axi.reads_done != rd0 || op.passes != 1) sb.fail("line left the cache on Clean");
    snoop_run(elm_bus_pkg::SnoopClean, y, 1'b1, 1'b0, 1'b0, "clean of the now clean line");
    // CleanInvalidate of a dirty line: written back and dropped; the next load refetches
    run_op(TbStore, y, 3, 64'h0c1e_a000_0000_0002, op);
    snoop_run(elm_bus_pkg::SnoopCleanInvalidate, y, 1'b1, 1'b1, 1'b0, "clean-invalidate, dirty");
    rd0 = refill_axi.reads_done;
    run_op(TbLoad, y, 3, 0, op);
    if (refill_axi.reads_done != rd0 + 1) sb.fail("line still valid after CleanInvalidate");
    // Invalidate of a dirty line: the dirty data is discarded, nothing is written back
    run_op(TbStore, y, 3, 64'h0c1e_a000_0000_0003, op);
    wbs = sb.writebacks;
    snoop_run(elm_bus_pkg::SnoopInvalidate, y, 1'b1, 1'b1, 1'b0, "invalidate of a dirty line");
    if (sb.writebacks != wbs) sb.fail("Invalidate wrote dirty data back");
    run_op(TbLoad, y, 3, 0, op);
    // A line not in the cache
    snoop_run(elm_bus_pkg::SnoopCleanInvalidate, y + 64'h1000, 1'b0, 1'b0, 1'b0, "absent line");
    // The LR reservation: cleared by an invalidation of its line, kept by a Clean
    run_op(TbLr, y, 3, 0, op);
    snoop_run(elm_bus_pkg::SnoopClean, y, 1'b1, 1'b0, 1'b0, "clean of the reserved line");
    run_sc(y, 64'h5c5c_0000_0000_0001, 1'b0, "reserved line cleaned by a snoop");
    run_op(TbLr, y, 3, 0, op);
    snoop_run(elm_bus_pkg::SnoopCleanInvalidate, y, 1'b1, 1'b1, 1'b0, "reserved line");
    // the line comes back: only the cleared reservation can make the SC fail now
    run_op(TbLoad, y, 3, 0, op);
    run_sc(y, 64'h5c5c_0000_0000_0002, 1'b1, "reserved line invalidated by a snoop");
    // A line being refilled: the snoop waits for the refill, then drops the line
    refill_axi.set_fixed(300);
    gen.push(TbLoad, y + 64'h2000, 3, 0);
    while (!refill_axi.line_busy(y + 64'h2000)) step();
    step(20);
    snoop_run(elm_bus_pkg::SnoopCleanInvalidate, y + 64'h2000, 1'b1, 1'b0, 1'b0,
              "line being refilled");
    wait_idle("refill under a snoop");
    refill_axi.lat_max   = 12;
    refill_axi.lat_min   = 2;
    refill_axi.ready_pct = ready;
    refill_axi.valid_pct = 75;
    refill_axi.reorder   = 1'b1;
    // A line in the write-back buffer (evicted, B not yet received): answered from it
    run_op(TbStore, y + 64'h3000, 3, 64'h0c1e_a000_0000_0004, op);
    wb_axi.set_fixed(400);
    for (int unsigned k = 0; k < 3 * NumWays; k++) begin
      gen.push(TbLoad, SweepBase + 64'(k) * 4096 + ((y + 64'h3000) & 64'hfc0), 3, 0);
    end
    while (!wb_axi.write_pending(y + 64'h3000)) step();
    n0 = snp.n_wb;
    snoop_run(elm_bus_pkg::SnoopClean, y + 64'h3000, 1'b1, 1'b1, 1'b0, "line in the WBB");
    if (snp.n_wb != n0 + 1) sb.fail("the snoop did not meet the line in the write-back path");
    wait_idle("eviction under a snoop");
    wb_axi.lat_max   = 40;
    wb_axi.lat_min   = 2;
    wb_axi.ready_pct = ready;
    wb_axi.valid_pct = 75;
    wb_axi.reorder   = 1'b1;
    // A dirty line whose write-back gets SLVERR: SnoopRespError
    run_op(TbStore, WrErrBase + 64'(41) * 64 + 8, 3, 64'h0e22, op);
    snoop_run(elm_bus_pkg::SnoopClean, WrErrBase + 64'(41) * 64, 1'b1, 1'b1, 1'b1,
              "write-back error");
    // An AMO's read-write window holds the snoop back
    run_op(TbStore, y, 3, 64'h0c1e_a000_0000_0005, op);
    amo_window   = 1'b1;
    snp.directed = 1'b1;
    snp.start(elm_bus_pkg::SnoopClean, y >> 6);
    n0 = snp.n_rsp;
    step(60);
    if (snp.n_rsp != n0) sb.fail("snoop answered while an AMO window was open");
    amo_window = 1'b0;
    snoop_run(elm_bus_pkg::SnoopClean, y + 64'h4000, 1'b0, 1'b0, 1'b0, "after the AMO window");
    if (snp.n_rsp != n0 + 2) sb.fail("snoop held by the AMO window not answered");
    // A snoop during the clean sweep waits for the sweep's end
    run_op(TbStore, y, 3, 64'h0c1e_a000_0000_0006, op);
    snoop_in_clean = 1'b1;
    do_clean("clean sweep with a snoop");
    snoop_in_clean = 1'b0;
    wait_idle("snoop after the clean sweep");
    $display("[%0d] snoop directed cases done", now);
    snp.report("directed snoops");
  endtask

  task automatic test_directed();
    dc_tb_op op;
    u64 a, b, cl;
    int unsigned sa, sb_set, sc, r1, r2, r3, tb;
    logic [NumWays-1:0] all_ways;
    int unsigned wbs, irq0, dwe, rd0, ecc0, lh0;
    all_ways = '1;
    sb.err_random = 1'b0;
    refill_axi.lat_max = 12;
    sa = 5;
    sb_set = 9;
    sc = 12;
    a = DirBase + 64'(sa) * 64 + 3 * 8;
    // Hit after a refill, and the hit latency
    run_op(TbLoad, a, 3, 0, op);
    run_op(TbLoad, a, 2, 0, op);
    if (op.passes != 1 || op.state != StDone)
      sb.fail($sformatf("no hit after refill: %s", op.describe()));
    $display("[%0d] hit latency: %0d cycles from request (AG) to data (DC2), load-to-use %0d", now,
             op.done_cycle - op.ag_cycle, op.done_cycle - op.ag_cycle + 1);
    if (op.done_cycle - op.ag_cycle != 2) sb.fail("hit latency is not two cycles (AG to DC2)");
    // Single-bit data error: corrected on the load, reported, and scrubbed (the corrected
    // word written back): the next load of the word finds no error
    r1 = rng.below(CodeWidth);
    flip(1'b0, sa, 3, all_ways, r1);
    clear_events();
    run_op(TbLoad, a, 3, 0, op);
    check_events("single-bit error, load", 1, 1'b0, a >> 3, 1'b1, hsiao_column(r1), 1'b1);
    clear_events();
    run_op(TbLoad, a + 4, 2, 0, op);
    if (sb.err_log.size() != 0 || op.passes != 1) begin
      sb.fail($sformatf(
              "single-bit error not scrubbed: %0d events on the next load: %s",
              sb.err_log.size(),
              op.describe()
              ));
    end
    $display("[%0d] single-bit error scrubbed: no event on the next load", now);
    // Double-bit data error in a clean line: the way is dropped (a corrected event), the load
    // replays, misses and refetches the line from memory, and its value is checked
    r1 = rng.below(CodeWidth);
    r2 = (r1 + 1 + rng.below(CodeWidth - 1)) % CodeWidth;
    flip(1'b0, sa, 3, all_ways, r1);
    flip(1'b0, sa, 3, all_ways, r2);
    clear_events();
    rd0  = refill_axi.reads_done;
    ecc0 = sb.ecc_err_hits;
    run_op(TbLoad, a, 3, 0, op);
    if (refill_axi.reads_done != rd0 + 1 || sb.ecc_err_hits != ecc0) begin
      sb.fail($sformatf(
              "double-bit error in a clean line: %0d refills, ecc_err %0d: %s",
              refill_axi.reads_done - rd0,
              sb.ecc_err_hits - ecc0,
              op.describe()
              ));
    end
    check_events("double-bit error, clean line", 1, 1'b0, a >> 3, 1'b1, hsiao_column(r1
                 ) ^ hsiao_column(r2), 1'b1);
    sb.ecc_clean_refetch++;
    clear_events();
    run_op(TbLoad, a, 3, 0, op);
    check_events("after the refetch", 0, 1'b0, a >> 3, 1'b1, 8'h00, 1'b0);
    if (sb.err_log.size() != 0) sb.fail("err_o event after the line was refetched");
    $display("[%0d] double-bit error in a clean line: dropped and refetched", now);
    // Store drain reads the word with a single-bit error: corrected, merged, written clean
    r1 = rng.below(CodeWidth);
    flip(1'b0, sa, 3, all_ways, r1);
    clear_events();
    run_op(TbStore, a + 2, 1, 64'hbeef, op);
    check_events("single-bit error, store drain", 1, 1'b0, a >> 3, 1'b1, hsiao_column(r1), 1'b1);
    clear_events();
    run_op(TbLoad, a, 3, 0, op);
    if (sb.err_log.size() != 0) sb.fail("err_o event on a word the store drain rewrote");
    $display("[%0d] store drain rewrote the corrected word: no event on the next load", now);
    // Dirty line with a single-bit error in another word, evicted: the write-back is corrected
    r3 = rng.below(CodeWidth);
    flip(1'b0, sa, 6, all_ways, r3);
    clear_events();
    wbs = sb.writebacks;
    for (int unsigned k = 1; k <= 3 * NumWays; k++) begin
      gen.push(TbLoad, DirBase + 64'(k) * 4096 + 64'(sa) * 64, 3, 0);
    end
    wait_idle("eviction of the dirty line");
    if (sb.writebacks == wbs) sb.fail("dirty line not written back by the eviction");
    check_events("single-bit error, write-back", 1, 1'b0, (a >> 6 << 3) + 6, 1'b1, hsiao_column(r3),
                 1'b1);
    for (int i = 0; i < 8; i++) begin
      if (axi_mem.get((a >> 6 << 6) + 64'(8 * i)) != rf.arch.get((a >> 6 << 6) + 64'(8 * i))) begin
        sb.fail($sformatf(
                "memory after the write-back of line %h differs from the reference", a >> 6 << 6));
      end
    end
    $display("[%0d] write-back of the dirty line corrected and equal to the reference", now);
    // Tag parity error on a clean line: the way misses, the event is correctable
    b = DirBase + 64'h10000 + 64'(sb_set) * 64;
    run_op(TbLoad, b, 3, 0, op);
    tb = rng.below(TagBits);
    flip(1'b1, sb_set, 0, all_ways, tb);
    clear_events();
    run_op(TbLoad, b, 3, 0, op);
    if (op.hist.substr(0, 1) == "Hi")
      sb.fail($sformatf("hit on a tag with a parity error: %s", op.describe()));
    check_events("tag parity error, clean line", 1, 1'b0, 0, 1'b0, 8'h00, 1'b0);
    // Poisoned line: a refill with a bus error
    run_op(TbLoad, ErrBase + 64'(sa) * 64 + 8, 3, 0, op);
    run_op(TbLoad, ErrBase + 64'h1000 + 64'(sa) * 64 + 16, 3, 0, op);
    if (sb.poisoned_hits < 2) sb.fail("loads of lines refilled with SLVERR/DECERR not poisoned");
    $display("[%0d] SLVERR and DECERR refills give poisoned hits", now);
    // Device loads and stores, with error responses
    run_op(TbDevStore, DevBase + 16 + 4, 2, 64'h1234_5678, op);
    run_op(TbDevLoad, DevBase + 16 + 4, 2, 0, op);
    run_op(TbDevLoad, DevBase + 8, 3, 0, op);
    irq0 = sb.irq_seen;
    dwe  = sb.dev_wr_err;
    run_op(TbDevStore, DevSlvErr + 2, 1, 64'h55aa, op);
    run_op(TbDevLoad, DevDecErr + 8, 3, 0, op);
    run_op(TbDevStore, DevDecErr + 1, 0, 64'h7, op);
    // the two error stores came back on the device response (checked there), not as interrupts
    if (sb.dev_wr_err != dwe + 2) sb.fail("device store error responses not given by the bus");
    if (sb.irq_seen != irq0) sb.fail("bus_err_irq_o pulsed for a device store error");
    $display("[%0d] device loads and stores with OKAY, SLVERR and DECERR checked", now);
    // MSHR and write-back buffer exhaustion: more misses at once than MSHRs
    for (int unsigned k = 0; k < 2 * NumMshrs + 4; k++) begin
      gen.push(TbLoad, DirBase + 64'h20000 + 64'(k) * 64, 3, 0);
    end
    wait_idle("MSHR exhaustion");
    // Final image of everything stored so far
    sweep(touched_sets());
    sb.final_compare(axi_mem);
    lr_sc_directed();
    clean_directed();
    // Tag parity error on a dirty line: uncorrectable (the line's data is lost)
    cl = DirBase + 64'h30000 + 64'(sc) * 64;
    run_op(TbLoad, cl, 3, 0, op);
    run_op(TbStore, cl + 8, 3, 64'h0123_4567_89ab_cdef, op);
    tb = rng.below(TagBits);
    flip(1'b1, sc, 0, all_ways, tb);
    sb.lost[cl>>6] = 1'b1;
    clear_events();
    lh0 = sb.lost_ecc_hits;
    run_op(TbLoad, cl + 8, 3, 0, op);
    check_events("tag parity error, dirty line", 1, 1'b1, 0, 1'b0, 8'h00, 1'b0);
    if (sb.err_log[0].src != elm_safety_pkg::SrcDcTag || sb.lost_ecc_hits != lh0 + 1) begin
      sb.fail($sformatf(
              "tag parity error, dirty line: event %p, ecc_err on the load %0d",
              sb.err_log[0],
              sb.lost_ecc_hits - lh0
              ));
    end
    // the way was dropped in every copy: an eviction of the set writes nothing back (never
    // through the bad tag), and no further event is reported
    clear_events();
    wbs = sb.writebacks;
    evict_set_of(cl);
    if (sb.writebacks != wbs || sb.err_log.size() != 0) begin
      sb.fail($sformatf(
              "after a tag parity error: %0d write-backs, %0d events",
              sb.writebacks - wbs,
              sb.err_log.size()
              ));
    end
    $display("[%0d] tag parity error on a dirty line: dropped, precise ecc_err, no write-back",
             now);
    ecc_dirty_directed();
    inject_directed();
    snoop_directed();
    do_reset(3);
    sb.report("directed");
    if (sb.irq_seen != sb.irq_expected) begin
      sb.fail($sformatf(
              "bus_err_irq_o pulsed %0d cycles, %0d error responses to write-backs",
              sb.irq_seen,
              sb.irq_expected
              ));
    end
    if (sb.nomshr == 0) sb.fail("MSHR exhaustion did not give DcNoMshr");
  endtask

  // Streaming loads against a 30-cycle memory: consecutive doublewords, two pipes
  task automatic stream(string what, int unsigned lq, int unsigned loads, u64 base);
    real bw;
    u64  t0;
    lsu.lq_entries = lq;
    lsu.rob_entries = lq + 64;
    lsu.started = 1'b0;
    for (int unsigned i = 0; i < loads; i++) gen.push(TbLoad, base + 64'(8 * i), 3, 0);
    wait_idle(what);
    t0 = lsu.first_ag;
    bw = real'(8 * loads) / real'(lsu.last_done - t0 + 1);
    $display("[%0d] streaming loads, %s: %0d bytes in %0d cycles = %0.2f bytes/cycle (target 12)",
             now, what, 8 * loads, lsu.last_done - t0 + 1, bw);
  endtask

  task automatic test_stream();
    dc_tb_op op;
    refill_axi.set_fixed(30);
    wb_axi.set_fixed(30);
    lsu.issue_pct = 100;
    lsu.kill_pml  = 0;
    stream($sformatf("load queue of %0d entries", Cfg.lq_entries), Cfg.lq_entries, 8192,
           StreamBase);
    stream("window of 256 loads", 256, 8192, StreamBase + 64'h10_0000);
    run_op(TbLoad, DirBase + 8, 3, 0, op);
    run_op(TbLoad, DirBase + 8, 3, 0, op);
    $display("[%0d] hit latency: %0d cycles from request (AG) to data (DC2), load-to-use %0d", now,
             op.done_cycle - op.ag_cycle, op.done_cycle - op.ag_cycle + 1);
    if (op.passes != 1 || op.done_cycle - op.ag_cycle != 2) sb.fail("hit latency is not 2");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Writes into lines whose refill failed (doc/units/dcache.rst, "Writes into a poisoned line")
  // ---------------------------------------------------------------------------------------------
  // Lines of RdErrBase: every refill answers SLVERR with zero data, write-backs are taken. A
  // store that write-allocates such a line, and a second store that hits it, must never put the
  // bytes the core never had (memory's bytes, which the refill did not deliver) into memory:
  // every byte of the line that no store wrote keeps its memory value after evictions and a
  // clean sweep. With +poison_rule=1 the rule of the specification: neither store is performed
  // (the line is never written back, each drain pulses bus_err_irq_o once), loads of the line
  // are poisoned, an SC after an LR of the line fails.
  task automatic test_poison_write();
    localparam int unsigned NumLines = 4;
    localparam int unsigned Sets[NumLines] = '{3, 17, 29, 45};
    dc_tb_op op;
    u64 la[NumLines];
    u64 orig[NumLines][8];
    be_t stored[NumLines][8];  // bytes a store wrote, per doubleword
    int unsigned irq0, drains0, wbs0;
    sb.err_random = 1'b0;
    lsu.kill_pml = 0;
    refill_axi.lat_max = 20;
    irq0 = sb.irq_seen;
    drains0 = sb.poison_drains;
    for (int unsigned i = 0; i < NumLines; i++) begin
      la[i] = RdErrBase + 64'(i) * 4096 + 64'(Sets[i]) * 64;
      for (int w = 0; w < 8; w++) begin
        orig[i][w]   = axi_mem.get(la[i] + 64'(8 * w));
        stored[i][w] = '0;
      end
    end
    for (int unsigned i = 0; i < NumLines; i++) begin
      // write-allocate: the drain misses, the refill fails, the drain meets the poisoned line
      run_op(TbStore, la[i] + 8, 3, 64'h5d5d_0000_0000_0001 + 64'(i), op);
      stored[i][1] = '1;
      // a load of the line: poisoned (checked by the scoreboard)
      run_op(TbLoad, la[i] + 16, 3, 0, op);
      // a store of four bytes that hits the poisoned line
      run_op(TbStore, la[i] + 36, 2, 64'h5e5e_0001 + 64'(i), op);
      stored[i][4] = 8'hf0;
    end
    wbs0 = sb.writebacks;
    for (int unsigned i = 0; i < NumLines; i++) evict_set_of(la[i]);
    $display("[%0d] poisoned lines evicted: %0d write-backs, %0d of lines whose refill failed",
             now, sb.writebacks - wbs0, sb.rd_err_wbs);
    // an SC after an LR of the poisoned line
    if (sb.poison_rule) begin
      for (int unsigned i = 0; i < NumLines; i++) begin
        run_op(TbLr, la[i], 3, 0, op);
        run_sc(la[i], 64'h5f5f_0000_0000_0001, 1'b1, "line whose refill failed");
      end
    end
    do_clean("after the writes into poisoned lines");
    for (int unsigned i = 0; i < NumLines; i++) begin
      for (int w = 0; w < 8; w++) begin
        u64 m;
        m = axi_mem.get(la[i] + 64'(8 * w));
        for (int b = 0; b < 8; b++) begin
          bit keep;
          keep = !stored[i][w][b] || sb.poison_rule;
          if (keep && m[8*b+:8] != orig[i][w][8*b+:8]) begin
            sb.fail($sformatf(
                    "memory byte %h of a line whose refill failed is %h, memory held %h%s",
                    la[i] + 64'(8 * w + b),
                    m[8*b+:8],
                    orig[i][w][8*b+:8],
                    stored[i][w][b] ? " (a store that must not be performed)" :
                        " (a byte the core never had)"
                    ));
          end
        end
      end
    end
    if (sb.poison_rule) begin
      if (sb.poison_drains - drains0 != 2 * NumLines) begin
        sb.fail(
            $sformatf(
            "%0d drains answered poisoned, expected %0d", sb.poison_drains - drains0, 2 * NumLines
            ));
      end
      if (sb.irq_seen - irq0 != 2 * NumLines) begin
        sb.fail($sformatf(
                "bus_err_irq_o pulsed %0d cycles for %0d stores into poisoned lines",
                sb.irq_seen - irq0,
                2 * NumLines
                ));
      end
    end
    if (sb.irq_seen != sb.irq_expected) begin
      sb.fail($sformatf(
              "bus_err_irq_o pulsed %0d cycles, %0d expected", sb.irq_seen, sb.irq_expected));
    end
    $display("[%0d] writes into poisoned lines: memory keeps its bytes of %0d lines", now,
             NumLines);
  endtask

  // ---------------------------------------------------------------------------------------------
  // AMO read-write window against a waiting snoop (doc/units/dcache.rst, "Line holds")
  // ---------------------------------------------------------------------------------------------
  // The test drives the head sequencer's side of the window: amo_window_i rises with no snoop
  // open (so the grant of the specification is given at once; the grant output itself is not
  // read), the AMO's read pass (a load) and its write pass (a drain) follow, and the window falls
  // after the write. A Clean or CleanInvalidate of the line accepted during the window, or in
  // the cycle the window rises, waits: it is not answered and gives no invalidation notice
  // before the window falls, the write pass is performed within AmoWriteBound cycles (the
  // freeze is lifted while the window holds the snoop), and the response, within
  // AmoRspBound cycles of the window's fall, is dirty with the AMO's value in memory (the snoop
  // model compares the memory image at every Clean or CleanInvalidate response). Cases: line
  // present and dirty, present and clean, absent (the read pass refills it), and the snoop
  // accepted in the cycle the window rises; each with Clean and CleanInvalidate.
  localparam int unsigned AmoWriteBound = 2000;
  localparam int unsigned AmoRspBound = 400;

  task automatic amo_snoop_case(u64 y, int unsigned kind, elm_bus_pkg::snoop_op_e sop, u64 newval,
                                string what);
    dc_tb_op op;
    u64 t0;
    int unsigned rsp0, not0;
    if (kind == 0) run_op(TbStore, y, 3, 64'h0a0a_0000_0000_0001, op);  // present, dirty
    if (kind == 1) begin  // present, clean: written, then cleaned
      run_op(TbStore, y, 3, 64'h0a0a_0000_0000_0002, op);
      snoop_run(elm_bus_pkg::SnoopClean, y, 1'b1, 1'b1, 1'b0, {what, ": cleaning first"});
    end
    if (kind == 2) begin  // absent
      run_op(TbLoad, y, 3, 0, op);
      snoop_run(elm_bus_pkg::SnoopCleanInvalidate, y, 1'b1, 1'b0, 1'b0, {what, ": drop first"});
    end
    wait_idle({what, ": before the window"});
    rsp0 = snp.n_rsp;
    not0 = snp.n_notices;
    if (kind == 3) begin
      // the snoop and the window in the same cycle: the window goes first
      snp.directed = 1'b1;
      snp.start(sop, y >> 6);
    end
    amo_window = 1'b1;
    snp.held = 1'b1;
    // read pass
    op = gen.make(TbLoad, y, 3, 0);
    gen.queue.push_back(op);
    if (kind != 3) begin
      step(2);
      snp.directed = 1'b1;
      snp.start(sop, y >> 6);
    end
    t0 = now;
    while (op.state != StDone) begin
      step();
      if (now - t0 > AmoWriteBound) sb.fail({what, ": AMO read pass not done under its window"});
    end
    // write pass
    op = gen.make(TbStore, y, 3, newval);
    gen.queue.push_back(op);
    t0 = now;
    while (!lsu.idle()) begin
      step();
      if (now - t0 > AmoWriteBound) begin
        sb.fail($sformatf(
                "%s: AMO write pass not performed %0d cycles after its read while its window holds a snoop of the line",
                what,
                AmoWriteBound
                ));
      end
    end
    step(2);
    if (snp.n_rsp != rsp0 || snp.n_notices != not0) begin
      sb.fail(
          $sformatf(
          "%s: snoop %s answered or invalidated the line inside the AMO window", what, sop.name()));
    end
    amo_window = 1'b0;
    snp.held = 1'b0;
    t0 = now;
    while (!snp.idle()) begin
      step();
      if (now - t0 > AmoRspBound) begin
        sb.fail($sformatf(
                "%s: snoop not answered %0d cycles after the AMO window closed", what, AmoRspBound
                ));
      end
    end
    if (snp.n_rsp != rsp0 + 1 || !snp.last_rsp.hit || !snp.last_rsp.dirty) begin
      sb.fail($sformatf(
              "%s: snoop %s after the AMO window answered hit %b dirty %b (the AMO wrote the line)",
              what,
              sop.name(),
              snp.last_rsp.hit,
              snp.last_rsp.dirty
              ));
    end
    $display("[%0d] AMO window, %s, %s: the write went first, answered %0d cycles after the window",
             now, what, sop.name(), now - t0);
    wait_idle({what, ": after the snoop"});
  endtask

  task automatic test_amo_snoop();
    string names[4] = '{"dirty line", "clean line", "absent line", "snoop in the grant cycle"};
    sb.err_random = 1'b0;
    lsu.kill_pml  = 0;
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        u64 y;
        y = DirBase + 64'h78000 + 64'(kind) * 4096 + 64'(8 + 2 * c) * 64 + 64'(8 * kind);
        amo_snoop_case(y, kind,
                       (c == 0) ? elm_bus_pkg::SnoopClean : elm_bus_pkg::SnoopCleanInvalidate,
                       64'ha3a3_0000_0000_0000 | 64'(16 * kind + c), names[kind]);
      end
    end
    do_clean("after the AMO windows");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Raw lookups (the LSU model idle): one request on a pipe in the next AG, its DC2 response
  // ---------------------------------------------------------------------------------------------
  int raw_next = 0;

  function automatic int raw_send(int p, dc_op_e op, u64 addr, be_t be, u64 wdata);
    raw_req[p] = '0;
    raw_req[p].valid = 1'b1;
    raw_req[p].op = op;
    raw_req[p].pa = paddr_t'(addr);
    raw_req[p].be = be;
    raw_req[p].wdata = wdata;
    raw_tag[p] = raw_next;
    raw_next++;
    return raw_tag[p];
  endfunction

  task automatic raw_wait(int id, output raw_out_t o);
    u64 t0;
    t0 = now;
    forever begin
      foreach (raw_done[i]) begin
        if (raw_done[i].id == id) begin
          o = raw_done[i];
          raw_done.delete(i);
          return;
        end
      end
      step();
      if (now - t0 > 20) sb.fail($sformatf("raw lookup %0d: no DC2 response", id));
    end
  endtask

  task automatic raw_start();
    while (!lsu.idle()) step();
    step(4);
    raw_done.delete();
    raw_on = 1'b1;
  endtask

  task automatic raw_stop();
    while (raw_busy()) step();
    raw_on = 1'b0;
    raw_done.delete();
  endtask

  // A raw store answered DcHit is performed (in DC3): the reference images follow it.
  function automatic void raw_store_done(u64 addr, be_t be, u64 wdata);
    rf.store(addr, be, wdata);
    rf.drain(addr, be, wdata);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests of the open defect cases, one per file
  // ---------------------------------------------------------------------------------------------
  `include "dc_test_poison_flip.svh"
  `include "dc_test_snoop_tag_wait.svh"
  `include "dc_test_clean_abort_snoop.svh"
  `include "dc_test_wbb_order.svh"
  `include "dc_test_tag_drop_drain.svh"
  `include "dc_test_ad_drain.svh"
  `include "dc_test_ad_evict.svh"
  `include "dc_test_snoop_evict_bound.svh"
  `include "dc_test_snoop_wb_hold.svh"
  `include "dc_test_ad_snoop.svh"
  `include "dc_test_clean_refill.svh"
  `include "dc_test_lock_refill_snoop.svh"
  `include "dc_test_snoop_sweep_bound.svh"
  `include "dc_test_ad_lsu.svh"


  initial begin
    wait (running);
    step(2);
    do_reset(3);
    case (test_name)
      "random": test_random();
      "directed": test_directed();
      "stream": test_stream();
      "poison_write": test_poison_write();
      "amo_snoop": test_amo_snoop();
      "poison_flip": test_poison_flip();
      "snoop_tag_wait": test_snoop_tag_wait();
      "clean_abort_snoop": test_clean_abort_snoop();
      "wbb_order": test_wbb_order();
      "tag_drop_drain": test_tag_drop_drain();
      "ad_drain": test_ad_drain();
      "ad_evict": test_ad_evict();
      "ad_snoop": test_ad_snoop();
      "ad_lsu": test_ad_lsu();
      "snoop_evict_bound": test_snoop_evict_bound();
      "snoop_wb_hold": test_snoop_wb_hold();
      "clean_refill": test_clean_refill();
      "lock_refill_snoop": test_lock_refill_snoop();
      "snoop_sweep_bound": test_snoop_sweep_bound();
      default: $fatal(1, "unknown +test=%s", test_name);
    endcase
    sb.report("end");
    $display("PASS");
    $finish;
  end

endmodule
