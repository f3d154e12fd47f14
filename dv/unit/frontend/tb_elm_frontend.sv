// Unit test of the front end: elm_frontend and elm_icache together, against a reference model
// of the correct instruction stream written from doc/units/frontend.rst and
// doc/units/icache.rst. The configuration is the parameter Cfg (Application by default; the
// top tb_elm_frontend_mgmt sets Management).
//
// Plusargs: +test=random|measure|ras, +seed=N, +cycles=N, +ready=PCT (fetch_ready), +prog_kb=N,
// +rvc=PCT, +err_lines=N (lines answering SLVERR/DECERR), +flips=N (parity bits flipped in the
// tag and data RAMs), +reset_at=N (reset in the middle of traffic, 0: none), +lat=N (largest
// AXI latency), +arready=PCT, +flush_out=PCT (correct-path updates followed by a commit flush in
// the cycle the update buffer offers them to gshare and the BTB).
//
// random: a random program larger than the cache, random back-pressure, branch resolution,
// mispredicts, commit redirects (traps, refetch, FENCE.I with modified code, during misses, in
// the cycle of a branch redirect), fetch faults, parity errors and a reset under traffic; every
// consumed slot is checked. measure: the back end is always ready; straight-line loops give
// the fetch rate, a loop of data-dependent branches the redirect-to-slot latency (also from
// the resume buffer), and a call/return loop the return-stack prediction. ras: a loop whose
// random branch sends fetch, on every mispredict, down a wrong path that returns twice and
// calls (pop, pop, push) before the branch resolves 12 cycles after decode; every correct-path
// return after the warm-up must be predicted. random also sends, as the core's branch unit
// does, updates of wrong-path branches (masked by the older mispredicted one) and updates in
// the cycle of a commit flush: none of them may reach gshare or the BTB; nor may an update sent
// before a commit flush that has not reached them by the cycle before it (with +flush_out, the
// flush comes in the cycle the buffer's output register offers the update).
// Pass: the last line is PASS; the first mismatch stops the test with $fatal.
module tb_elm_frontend #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import elm_bus_pkg::*;
  import fe_tb_pkg::*;

  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned NumWays = Cfg.icache_ways;
  localparam int unsigned NumSets = elm_cfg_pkg::icache_sets(Cfg);
  localparam int unsigned DataWords = NumSets * 4;  // one word per 16-byte block
  localparam int unsigned TagWordWidth = 46;  // page number (44) and two interleaved parity bits
  localparam int unsigned DataWordWidth = 168;  // data, predecode and interleaved parity

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  xlen_t boot_addr;
  icache_req_t ic_req;
  logic ic_ready;
  logic ic_kill;
  icache_rsp_t ic_rsp;
  logic [MaxWinParcels/2-1:0] ic_pmp_fault;  // PMP fault per 4-byte granule of the window
  elm_mmu_pkg::mmu_ctrl_t mmu_ctrl;
  logic ic_invalidate;
  elm_axi_req_t axi_req;
  elm_axi_rsp_t axi_rsp;
  array_err_t ic_err;
  logic fetch_valid;
  logic fetch_ready;
  fetch_slot_t [FetchWidth-1:0] fetch_slots;
  redirect_t br_redirect;
  redirect_t commit_redirect;
  bp_update_t bp_update;
  br_update_t br_update;
  logic rob_head_valid;
  bp_meta_t rob_head_bp_meta;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_frontend #(
      .Cfg(Cfg)
  ) u_frontend (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .boot_addr_i       (boot_addr),
      .ic_req_o          (ic_req),
      .ic_ready_i        (ic_ready),
      .ic_kill_o         (ic_kill),
      .ic_rsp_i          (ic_rsp),
      .ic_pmp_fault_i    (ic_pmp_fault),
      .fetch_valid_o     (fetch_valid),
      .fetch_ready_i     (fetch_ready),
      .fetch_slots_o     (fetch_slots),
      .br_redirect_i     (br_redirect),
      .commit_redirect_i (commit_redirect),
      .bp_update_i       (bp_update),
      .br_update_i       (br_update),
      .rob_head_valid_i  (rob_head_valid),
      .rob_head_bp_meta_i(rob_head_bp_meta)
  );

  // Machine mode, translation off, no PMP region: every fetch passes PMP.
  always_comb begin : mmu_ctrl_bare
    mmu_ctrl      = '0;
    mmu_ctrl.priv = PrivM;
  end

  // Bare-mode instruction micro-TLB: every lookup is answered in the next cycle with the
  // physical address equal to the virtual one (doc/units/mmu.rst, translation off).
  elm_mmu_pkg::tlb_lookup_req_t itlb_req;
  elm_mmu_pkg::tlb_lookup_rsp_t itlb_rsp;

  always_ff @(posedge clk) begin
    itlb_rsp        <= '0;
    itlb_rsp.valid  <= itlb_req.valid;
    itlb_rsp.status <= elm_mmu_pkg::TlbHit;
    itlb_rsp.pa     <= elm_mmu_pkg::pa_t'(itlb_req.vaddr);
  end

  elm_icache #(
      .Cfg      (Cfg),
      .axi_req_t(elm_axi_req_t),
      .axi_rsp_t(elm_axi_rsp_t)
  ) u_icache (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (ic_req),
      .ready_o        (ic_ready),
      .kill_i         (ic_kill),
      .rsp_o          (ic_rsp),
      .rsp_pmp_fault_o(ic_pmp_fault),
      .tlb_req_o      (itlb_req),
      .tlb_rsp_i      (itlb_rsp),
      .mmu_ctrl_i     (mmu_ctrl),
      .invalidate_i   (ic_invalidate),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .err_o          (ic_err),
      // The safety unit's injection hooks are not used here (the RAM models flip the bits).
      .inj_tag_arm_i  (1'b0),
      .inj_data_arm_i (1'b0),
      .inj_bit0_i     (8'd0),
      .inj_double_i   (1'b0),
      .inj_bit1_i     (8'd0),
      .inj_tag_fire_o (),
      .inj_data_fire_o()
  );

  // ---------------------------------------------------------------------------------------------
  // Parity fault injection through the RAM models' flip_bit task, between clock edges
  // ---------------------------------------------------------------------------------------------
  logic        inj_valid;
  logic        inj_all;  // flip the same word in every way
  logic        inj_tag;
  int unsigned inj_way;
  int unsigned inj_word;
  int unsigned inj_bit;

  // A data word {set, block} is word {set, block[1]} of bank block[0] (even and odd blocks).
  for (genvar w = 0; w < NumWays; w++) begin : gen_inj
    always @(negedge clk) begin
      #2;
      if (inj_valid && (inj_all || inj_way == w)) begin
        if (inj_tag) u_icache.gen_way[w].u_tag_ram.flip_bit(inj_word, inj_bit);
        else if (inj_word % 2 == 0)
          u_icache.gen_way[w].gen_bank[0].u_data_ram.flip_bit(inj_word / 2, inj_bit);
        else u_icache.gen_way[w].gen_bank[1].u_data_ram.flip_bit(inj_word / 2, inj_bit);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  fe_tb_rng rng;
  fe_tb_image img;
  fe_tb_gen gen;
  fe_tb_ref ref_m;
  fe_tb_axi_mem axi;
  fe_tb_scoreboard sb;
  fe_tb_backend be;

  string test;
  int unsigned seed;
  longint num_cycles;
  int unsigned ready_pct;
  int unsigned prog_kb;
  int unsigned rvc_pct;
  int unsigned err_lines;
  int unsigned flips;
  longint reset_at;
  int unsigned max_lat;
  int unsigned arready_pct;
  longint cycle;
  addr_t ras_br_pc;
  longint n_ras_wait;  // cycles an F1 call waited for return-stack room
  int unsigned flush_out;
  longint n_out_flush;  // commit-flush cycles with an update in the update buffer's output
  int unsigned n_flips;
  int unsigned n_err;
  int unsigned n_resets;
  bit flipped[string];
  logic [64:0] exp_err[$];  // directed flips: {tag, line address}

  // Measurement segments
  localparam int unsigned NumSeg = 7;
  addr_t       seg_start [NumSeg];
  addr_t       seg_mark  [NumSeg];
  longint      seg_len   [NumSeg];
  string       seg_name  [NumSeg];
  real         seg_ipc   [NumSeg];
  real         seg_bubble[NumSeg];  // extra I-cache requests per taken jump
  int unsigned seg_idx;
  longint      seg_end;

  function automatic void drive_idle();
    fetch_ready      = 1'b0;
    br_redirect      = '0;
    commit_redirect  = '0;
    bp_update        = '0;
    br_update        = '0;
    rob_head_valid   = 1'b0;
    rob_head_bp_meta = '0;
    ic_invalidate    = 1'b0;
    axi_rsp          = '0;
    inj_valid        = 1'b0;
    inj_all          = 1'b0;
  endfunction

  task automatic build_image();
    addr_t lay  [$];
    addr_t base;
    img   = new(addr_t'(Cfg.mem_base), addr_t'(Cfg.mem_size), 64'(seed) * 64'h1_0001);
    gen   = new(img, rng);
    ref_m = new(img);
    if (test == "ras") begin
      gen.gen_ras_repair(addr_t'(Cfg.mem_base) + 'h2_0000, ras_br_pc, base);
      gen.starts.push_back(base);
    end else if (test == "measure") begin
      for (int k = 0; k < NumSeg; k++) begin
        seg_start[k] = addr_t'(Cfg.mem_base) + 'h10_0000 + k * 'h1000 + 6;
      end
      seg_start[5] = seg_start[5] + 2 * rng.below(8);
      seg_start[6] = seg_start[6] + 2 * rng.below(8);
      seg_mark[0]  = gen.gen_straight(seg_start[0], 256, 0);
      seg_mark[1]  = gen.gen_straight(seg_start[1], 512, 1);
      seg_mark[2]  = gen.gen_straight(seg_start[2], 340, 2);
      gen.gen_random(seg_start[3], 768, 50, 1'b1, lay);
      seg_mark[3] = 0;
      gen.gen_call_return(seg_start[4]);
      seg_mark[4] = 0;
      seg_mark[5] = gen.gen_taken6(seg_start[5], 64, 0);
      seg_mark[6] = gen.gen_taken6(seg_start[6], 64, 2);
      seg_name = '{
          "straight 32-bit",
          "straight RVC",
          "straight mixed",
          "branch loop",
          "call/return loop",
          "taken jump every 6, 32-bit",
          "taken jump every 6, mixed"
      };
      seg_len = '{3000, 3000, 3000, 24000, 3000, 3000, 3000};
      gen.starts = lay;
      base = seg_start[0];
    end else begin
      base = addr_t'(Cfg.mem_base) + 'h1_0000 + 2 * rng.below(32);
      gen.gen_random(base, prog_kb * 1024, rvc_pct, 1'b0, gen.starts);
      gen.gen_bad_lines(base, base + prog_kb * 1024, err_lines);
    end
    axi              = new(img, 64'(seed), Cfg.icache_misses, arready_pct, max_lat);
    sb               = new(FetchWidth);
    be               = new(FetchWidth, test != "random", img, ref_m, sb, axi, 64'(seed));
    be.num_tags      = Cfg.checkpoints;
    be.flush_out_pct = flush_out;
    if (test == "ras") begin
      be.fixed_res_delay = 12;
      be.ras_check       = 1'b1;
      be.ras_br_pc       = ras_br_pc;
    end
    be.ready_pct    = ready_pct;
    be.win_bytes    = Cfg.fetch_bytes;
    be.trap_targets = gen.starts;
    be.tail_pc      = gen.gen_region_tail();
    be.boot         = base;
    boot_addr       = base;
    $display("tb_elm_frontend: %s, fetch width %0d, %0d-way %0d sets, test %s, seed %0d",
             FetchWidth == 4 ? "Application" : "Management", FetchWidth, NumWays, NumSets, test,
             seed);
    $display("  program at %h, %0d instructions, %0d bad lines, %0d cycles", base,
             gen.starts.size(), img.bad_line.size(), num_cycles);
  endtask

  // One parity flip per call in a tag or data word not flipped before.
  function automatic void plan_flip();
    string key;
    inj_tag  = rng.chance(1, 3);
    inj_way  = rng.below(NumWays);
    inj_word = inj_tag ? rng.below(NumSets) : rng.below(DataWords);
    inj_bit  = inj_tag ? rng.below(TagWordWidth) : rng.below(DataWordWidth);
    key      = $sformatf("%0d.%0d.%0d", inj_tag, inj_way, inj_word);
    if (flipped.exists(key)) return;
    flipped[key] = 1'b1;
    inj_valid    = 1'b1;
    n_flips++;
    sb.note($sformatf(
            "cyc %0d flip %s way %0d word %0d bit %0d",
            cycle,
            inj_tag ? "tag" : "data",
            inj_way,
            inj_word,
            inj_bit
            ));
  endfunction

  // Measurement test, straight 32-bit loop (lines in distinct sets, one valid way each): a data
  // bit of one block and a tag bit of another line, flipped in every way, must give exactly one
  // err_o event each (data: syndrome[3:0], tag: syndrome[4]; addr the line address) and a
  // refetch with correct data, checked by the scoreboard.
  function automatic void directed_flip();
    longint t = cycle - (seg_end - seg_len[0]);
    addr_t  d_pc = seg_start[0] + 512;
    addr_t  t_pc = seg_start[0] + 256;
    if (t == 1500) begin
      inj_valid = 1'b1;
      inj_all   = 1'b1;
      inj_tag   = 1'b0;
      inj_word  = int'((d_pc >> 4) & addr_t'(DataWords - 1));
      inj_bit   = rng.below(DataWordWidth);
      n_flips++;
      exp_err.push_back({1'b0, d_pc & ~addr_t'(63)});
    end else if (t == 1501) begin
      inj_valid = 1'b1;
      inj_all   = 1'b1;
      inj_tag   = 1'b1;
      inj_word  = int'((t_pc >> 6) & addr_t'(NumSets - 1));
      inj_bit   = rng.below(TagWordWidth);
      n_flips++;
      exp_err.push_back({1'b1, t_pc & ~addr_t'(63)});
    end else if (t == 2900) begin
      if (n_err != 2)
        sb.fail($sformatf("directed parity flips: %0d err_o events, expected 2", n_err));
    end
  endfunction

  function automatic void check_err();
    if (!ic_err.valid) return;
    n_err++;
    if (test == "measure") begin
      bit found = 1'b0;
      foreach (exp_err[k]) begin
        if (exp_err[k][63:0] == addr_t'(ic_err.addr) && exp_err[k][64] == ic_err.syndrome[4]) begin
          found = 1'b1;
        end
      end
      if (!found)
        sb.fail($sformatf(
                "err_o: unexpected event addr %h syndrome %b", ic_err.addr, ic_err.syndrome));
      if (ic_err.syndrome[4] && ic_err.syndrome[3:0] != 0) sb.fail("err_o: tag and data syndrome");
    end
    sb.note($sformatf("cyc %0d err_o addr %h syndrome %b", cycle, ic_err.addr, ic_err.syndrome));
    if (ic_err.uncorrectable) sb.fail("err_o: parity error reported uncorrectable");
    if (ic_err.syndrome[4:0] == 0 || ic_err.syndrome[7:5] != 0) begin
      sb.fail($sformatf("err_o: syndrome %b", ic_err.syndrome));
    end
    if (n_err > n_flips) sb.fail($sformatf("err_o: %0d events for %0d flips", n_err, n_flips));
  endfunction

  function automatic void report();
    $display(
        "  slots: %0d correct path, %0d wrong path, %0d packets, %0d dropped in redirect cycle",
        be.n_correct, be.n_wrong, be.n_packets, be.n_dropped);
    $display("  correct path: %0d RVC, 32-bit crossing a block %0d, a line %0d, a page %0d",
             be.n_rvc, be.n_cross_blk, be.n_cross_line, be.n_cross_page);
    $display("  faults %0d (fault_hi %0d); traps %0d", be.n_fault, be.n_fault_hi, be.n_trap);
    for (int k = 1; k < 6; k++) begin
      $display("  %-10s %0d resolved, %0d mispredicted", cf_kind_e'(k), be.n_branch[k], be.n_mp[k]);
    end
    $display("  br_redirect %0d; commit_redirect %0d (%0d with from_branch, %0d with a miss",
             be.n_br_redirect, be.n_commit, be.n_commit_fb, be.n_commit_miss);
    $display("    outstanding, %0d in a br_redirect cycle, %0d FENCE.I); resume-buffer hits %0d",
             be.n_both, be.n_fence, be.n_resume);
    $display("  AXI: %0d AR, %0d error beats, at most %0d outstanding, interleaved beats %0d",
             axi.ar_count, axi.err_beats, axi.max_outstanding, axi.interleaved);
    $display("  parity flips %0d, err_o events %0d; resets under traffic %0d", n_flips, n_err,
             n_resets);
    $display("  redirect latency, br_redirect cycle to first correct-path slot leaving the fetch");
    $display("  queue (cycles with fetch_ready high and no refill in flight throughout):");
    $display("    I-cache request of the target: %s", be.lat_str(0));
    $display("    resume buffer:                 %s", be.lat_str(1));
    $display("  resume buffer: %0d of %0d redirects the model expects resumed hit",
             be.n_rs_exp_hit, be.n_rs_exp);
    $display("  predictor updates sent: %0d correct path, %0d wrong path, %0d in a commit flush",
             be.n_upd_ok, be.n_upd_wp, be.n_upd_cf);
    $display("  training applied: %0d from correct-path updates, %0d from squashed branches,",
             be.n_train_ok, be.n_train_sq);
    $display("    %0d from updates never sent; %0d sent updates squashed before training",
             be.n_train_unknown, be.n_sq_pending);
    $display("  commit flushes with an update in the update buffer's output register: %0d",
             n_out_flush);
    $display("    (%0d flushes made in the cycle the buffer offers an update sent 2 cycles before)",
             be.n_fo);
    $display("  return stack: %0d cycles a predicted call waited in F1 for room", n_ras_wait);
    if (test == "ras") begin
      $display("  return stack: %0d correct-path returns, %0d mispredicted after warm-up;",
               be.n_ret_cp, be.n_ret_mp_late);
      $display("    %0d wrong paths fetched return, return, call", be.n_ppp);
    end
  endfunction

  // Figures of doc/units/frontend.rst ("What the unit tests must show"), Application only.
  function automatic void measure_checks();
    if (FetchWidth != 4) return;
    for (int k = 5; k < NumSeg; k++) begin
      if (seg_bubble[k] > 1.0)
        sb.fail($sformatf(
                "%s: %.2f bubbles per taken jump, target at most 1", seg_name[k], seg_bubble[k]));
      if (seg_ipc[k] < 3.0)
        sb.fail($sformatf(
                "%s: %.2f instructions per cycle, target at least 3.0", seg_name[k], seg_ipc[k]));
    end
    // The call/return loop makes about 900 calls in its 3000 cycles: a front end that waits
    // for return-stack room it never gets makes a handful.
    if (be.n_branch[CfCall] < 500)
      sb.fail($sformatf("call/return loop: only %0d calls resolved", be.n_branch[CfCall]));
    if (be.n_rs_exp == 0 || be.n_rs_exp_hit * 100 < be.n_rs_exp * 80)
      sb.fail($sformatf(
              "resume buffer: %0d of %0d expected fall-through redirects hit",
              be.n_rs_exp_hit,
              be.n_rs_exp
              ));
    for (int k = 0; k < 2; k++) begin
      if (be.lat[k].n_le * 100 < be.lat[k].n * 95)
        sb.fail($sformatf(
                "redirect latency class %0d: fewer than 95%% within %0d cycles (%s)",
                k,
                be.lat_limit[k],
                be.lat_str(
                    k
                )
                ));
    end
  endfunction

  function automatic void final_checks();
    if (be.n_correct < num_cycles / 20) sb.fail($sformatf("only %0d correct slots", be.n_correct));
    if (be.n_train_sq != 0)
      sb.fail($sformatf("%0d predictor updates trained from squashed branches", be.n_train_sq));
    if (be.n_train_unknown != 0)
      sb.fail($sformatf("%0d predictor updates trained that were never sent", be.n_train_unknown));
    if (be.n_upd_ok != 0 && be.n_train_ok == 0) sb.fail("no correct-path update trained");
    if (flush_out != 0 && (be.n_fo < 100 || n_out_flush < 100))
      sb.fail($sformatf(
              "%0d output-cycle flushes made, %0d found an update in the output: not exercised",
              be.n_fo,
              n_out_flush
              ));
    if (test == "ras") begin
      if (be.n_ret_mp_late != 0)
        sb.fail(
            $sformatf(
            "%0d correct-path returns mispredicted after the return stack repair", be.n_ret_mp_late
            ));
      if (be.n_ppp < 20 || be.n_ret_cp < 200)
        sb.fail($sformatf(
                "%0d pop-pop-push wrong paths, %0d returns: scenario not exercised",
                be.n_ppp,
                be.n_ret_cp
                ));
      return;
    end
    if (test == "measure") begin
      if (be.lat[0].n == 0 || be.lat[1].n == 0) sb.fail("latency not measured in both cases");
      return;
    end
    if (be.n_mp[CfCond] == 0 || be.n_br_redirect == 0) sb.fail("no mispredict resolved");
    if (be.n_upd_wp == 0 || be.n_upd_cf == 0) sb.fail("no wrong-path or commit-flush update sent");
    if (be.n_commit == 0 || be.n_fence == 0) sb.fail("no commit redirect or FENCE.I");
    if (be.n_cross_blk == 0 || be.n_cross_line == 0) sb.fail("no block or line crossing");
    if (axi.ar_count == 0) sb.fail("no refill");
  endfunction

  initial begin : main
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 60000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 75;
    if (!$value$plusargs("prog_kb=%d", prog_kb)) prog_kb = (FetchWidth == 4) ? 48 : 16;
    if (!$value$plusargs("rvc=%d", rvc_pct)) rvc_pct = 50;
    if (!$value$plusargs("err_lines=%d", err_lines)) err_lines = 4;
    if (!$value$plusargs("flips=%d", flips)) flips = 40;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = num_cycles * 2 / 5;
    if (!$value$plusargs("lat=%d", max_lat)) max_lat = 24;
    if (!$value$plusargs("arready=%d", arready_pct)) arready_pct = 70;
    if (!$value$plusargs("flush_out=%d", flush_out)) flush_out = 0;
    if (test != "random" && test != "measure" && test != "ras") $fatal(1, "unknown +test=%s", test);
    if (test == "ras") begin
      if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 20000;
      flips    = 0;
      reset_at = 0;
      max_lat  = 8;
    end
    if (test == "measure") begin
      flips    = 0;
      reset_at = 0;
      max_lat  = 8;
    end
    rng = new(64'(seed));
    build_image();
    drive_idle();
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    be.reset(0);
    seg_idx = 0;
    seg_end = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_at != 0 && cycle == reset_at) begin
        // Asynchronous reset between clock edges, in the middle of traffic.
        #3 rst_n = 1'b0;
        drive_idle();
        axi.reset();
        n_resets++;
        sb.note($sformatf("cyc %0d reset", cycle));
        repeat (3) @(negedge clk);
        cycle += 3;
        rst_n = 1'b1;
        be.reset(cycle);
        continue;
      end
      if (test == "measure" && cycle >= seg_end) begin
        if (seg_idx > 0) begin
          seg_ipc[seg_idx-1] = be.seg_ipc;
          seg_bubble[seg_idx-1] = (be.seg_jumps == 0) ? 99.0 :
              real'(be.seg_reqs - be.seg_wins) / real'(be.seg_jumps);
        end
        if (seg_idx == NumSeg) break;
        be.start_segment(seg_start[seg_idx], seg_mark[seg_idx], 1'b1);
        seg_end = cycle + seg_len[seg_idx];
        seg_idx++;
      end
      if (ic_req.valid && ic_ready) be.req_count++;
      be.drive(cycle);
      axi.drive(cycle, axi_rsp);
      fetch_ready      = be.fetch_ready;
      br_redirect      = be.br;
      commit_redirect  = be.cr;
      bp_update        = be.upd;
      br_update        = be.bru;
      rob_head_valid   = be.head_valid;
      rob_head_bp_meta = be.head_meta;
      ic_invalidate    = be.inv;
      inj_valid        = 1'b0;
      inj_all          = 1'b0;
      if (flips != 0 && rng.chance(flips, int'(num_cycles))) plan_flip();
      if (test == "measure" && seg_idx == 1) directed_flip();
      #1;
      begin
        fetch_slot_t pkt[$];
        pkt.delete();
        for (int k = 0; k < FetchWidth; k++) pkt.push_back(fetch_slots[k]);
        be.sample(fetch_valid, pkt, ic_req);
      end
      axi.sample(cycle, axi_req, axi_rsp);
      check_err();
      if (cycle - be.last_progress > 20000)
        sb.fail("watchdog: no correct-path slot for 20000 cycles");
      if (u_frontend.upd_train.valid) be.trained(u_frontend.upd_train);
      if (u_frontend.u_upd_buf.out_valid_q && commit_redirect.valid) n_out_flush++;
      if (u_frontend.f1_ras_wait) n_ras_wait++;
      if (test != "measure" && cycle >= num_cycles) break;
    end
    report();
    if (test == "measure") begin
      for (int k = 0; k < 3; k++) begin
        $display("  fetch rate, %s, I-cache hits, back end ready: %.2f instructions per cycle",
                 seg_name[k], seg_ipc[k]);
      end
      for (int k = 5; k < NumSeg; k++) begin
        $display("  delivered rate, %s: %.2f instructions per cycle, %.2f bubbles per jump",
                 seg_name[k], seg_ipc[k], seg_bubble[k]);
      end
      measure_checks();
    end
    final_checks();
    $display("PASS");
    $finish;
  end

endmodule
