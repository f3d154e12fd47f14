// tb_elm_core: top-level testbench of elm_core.
//
// Function: runs one ELF program on the core, configuration chosen by name (CfgName
//   "application" or "management"). The program is loaded into the AXI slave model's memory;
//   the trace port feeds the commit scoreboard (against the Spike reference trace, +ref=),
//   the memory scoreboard, the HTIF handler (tohost, console, report marks) and the coverage
//   collector. The test ends at the program's exit through tohost; it fails on a nonzero exit
//   code, a scoreboard mismatch, an AXI protocol violation, no retirement for +watchdog=N
//   cycles (default 20000), +max_cycles=N cycles in all (default 5000000), or a trap when
//   +no_traps is given. The last line is PASS or FAIL; a failure also makes the exit status
//   nonzero.
// Plusargs: listed under Test set-up.
module tb_elm_core #(
    parameter string CfgName = "application"  // "application" or "management"
);
  timeunit 1ps; timeprecision 1ps;
  import elm_pkg::*;
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  localparam elm_cfg_pkg::elm_cfg_t Cfg = (CfgName == "management") ? elm_cfg_pkg::ElmCfgMgmt
                                                                      : elm_cfg_pkg::ElmCfgApp;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam longint unsigned BootAddr = 64'h8000_0000;
  localparam longint unsigned HtifBase = 64'h4000_0000;  // HTIF page (dv/sw/link.ld)

  if (CfgName != "application" && CfgName != "management") begin : gen_chk_cfg
    $fatal(1, "CfgName must be \"application\" or \"management\"");
  end

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets and the core
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic clk_ref;
  logic rst_ref_n;

  elm_tb_clk_rst u_clk_rst (
      .clk_o     (clk),
      .rst_no    (rst_n),
      .clk_ref_o (clk_ref),
      .rst_ref_no(rst_ref_n)
  );

  elm_axi_req_t                     axi_req;
  elm_axi_rsp_t                     axi_rsp;
  elm_snoop_req_t                   snoop_req;
  elm_snoop_rsp_t                   snoop_rsp;
  logic                             irq_m_ext;
  logic                             irq_m_timer;
  logic                             irq_m_soft;
  logic                             irq_s_ext;
  logic                             irq_s_timer;
  logic                             irq_s_soft;
  logic           [           63:0] time_cnt;
  logic                             fault_corrected;
  logic                             fault_corrected_ack;
  logic                             fault_uncorrected;
  logic                             fault_uncorrected_ack;
  logic                             fault_fatal;
  logic                             fault_fatal_ack;
  logic                             safe_state_req;
  logic                             safe_state_grant;
  trace_t         [RetireWidth-1:0] trace;
  int unsigned                      axi_open;

  elm_core #(
      .Cfg        (Cfg),
      .axi_req_t  (elm_axi_req_t),
      .axi_rsp_t  (elm_axi_rsp_t),
      .snoop_req_t(elm_snoop_req_t),
      .snoop_rsp_t(elm_snoop_rsp_t)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .clk_ref_i              (clk_ref),
      .rst_ref_ni             (rst_ref_n),
      .hart_id_i              (64'h0),
      .boot_addr_i            (BootAddr),
      .axi_req_o              (axi_req),
      .axi_rsp_i              (axi_rsp),
      .snoop_req_i            (snoop_req),
      .snoop_rsp_o            (snoop_rsp),
      .irq_m_ext_i            (irq_m_ext),
      .irq_m_timer_i          (irq_m_timer),
      .irq_m_soft_i           (irq_m_soft),
      .irq_s_ext_i            (irq_s_ext),
      .irq_s_timer_i          (irq_s_timer),
      .irq_s_soft_i           (irq_s_soft),
      .time_i                 (time_cnt),
      .fault_corrected_o      (fault_corrected),
      .fault_corrected_ack_i  (fault_corrected_ack),
      .fault_uncorrected_o    (fault_uncorrected),
      .fault_uncorrected_ack_i(fault_uncorrected_ack),
      .fault_fatal_o          (fault_fatal),
      .fault_fatal_ack_i      (fault_fatal_ack),
      .safe_state_req_i       (safe_state_req),
      .safe_state_grant_o     (safe_state_grant),
      .trace_o                (trace)
  );

  // A simulated flop applies an asynchronous reset on the reset's falling edge. With a random
  // initial state the core's reset synchronizers may start low, so their outputs would never
  // fall and the core's flops would keep random values until the first clock edge. Starting
  // the synchronizer flops high (one of the random states) makes the fall of rst_n at 1 ps
  // reach every flop of both clock domains as an edge, as the reset level does in silicon.
  initial begin : reset_sync_start
    u_dut.u_rst_sync_core.sync_q = '1;
    u_dut.u_rst_sync_ref.sync_q  = '1;
  end

  // ---------------------------------------------------------------------------------------------
  // Bus-functional models and checkers
  // ---------------------------------------------------------------------------------------------
  elm_tb_axi_slave #(
      .NumIds(16)
  ) u_axi (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // Observes the core's AXI master port (the wires between core and model).
  elm_axi_checker #(
      .NumIds(Cfg.axi_ids)
  ) u_axi_chk (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_i (axi_rsp),
      .open_o(axi_open)
  );

  elm_tb_snoop u_snoop (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (snoop_req),
      .rsp_i (snoop_rsp)
  );

  elm_tb_irq u_irq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .irq_m_ext_o  (irq_m_ext),
      .irq_m_timer_o(irq_m_timer),
      .irq_m_soft_o (irq_m_soft),
      .irq_s_ext_o  (irq_s_ext),
      .irq_s_timer_o(irq_s_timer),
      .irq_s_soft_o (irq_s_soft),
      .time_o       (time_cnt)
  );

  elm_tb_safety u_safety (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .fault_corrected_i      (fault_corrected),
      .fault_corrected_ack_o  (fault_corrected_ack),
      .fault_uncorrected_i    (fault_uncorrected),
      .fault_uncorrected_ack_o(fault_uncorrected_ack),
      .fault_fatal_i          (fault_fatal),
      .fault_fatal_ack_o      (fault_fatal_ack),
      .safe_state_req_o       (safe_state_req),
      .safe_state_grant_i     (safe_state_grant),
      .open_i                 (axi_open)
  );

  elm_tb_htif u_htif (.clk_i(clk));

  // Branch resolution to correct-path rename (signals of the core by hierarchical reference).
  logic [DecodeWidth*64-1:0] dis_pc;
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) dis_pc[64*i+:64] = u_dut.dis_uops[i].pc;
  end

  elm_tb_perf #(
      .Width(DecodeWidth)
  ) u_perf (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .resolve_i    (u_dut.br_redirect.valid),
      .target_i     (u_dut.br_redirect.target),
      .flush_i      (u_dut.flush),
      .dis_valid_i  (u_dut.dis_valid),
      .dis_pc_i     (dis_pc),
      .icache_read_i(u_dut.u_icache.axi_req_o.ar_valid)
  );

  elm_cov_trace u_cov ();

  // ---------------------------------------------------------------------------------------------
  // Test set-up
  // ---------------------------------------------------------------------------------------------
  // Plusargs: +elf=FILE (required), +ref=FILE (Spike reference trace; +compare=0 skips it),
  //   +axi_seed=N, +axi_random=1 (random latency 1-40 cycles, 70% ready/valid, interleaving),
  //   +axi_latency=N (every read and write answered N cycles after its address, no
  //   back-pressure: the fixed-latency memory of the streaming benchmark), +axi_slverr=LO:HI,
  //   +axi_decerr=LO:HI, +axi_drop_read=ADDR and +axi_drop_write=ADDR (hex: the first read, or
  //   the first write response, of a transaction at ADDR is lost), +axi_late=N (a lost response
  //   is given N cycles later instead), +no_traps, +snoop_pct=N, +irq_random=N, +safe_state_at=N,
  //   +reset_at=N (reset under traffic: from cycle N, the first cycle with an AXI read and an AXI
  //   write open, within 20000 cycles, asserts reset; the memory and the scoreboards restart and
  //   the program runs again from the start; the test fails if no such cycle comes).
  elm_tb_mem image;
  elm_commit_sb commit_sb;
  elm_mem_sb mem_sb;
  bit compare = 1'b1;
  bit no_traps = 1'b0;
  longint unsigned max_cycles = 5000000;
  longint unsigned watchdog = 20000;
  longint unsigned cycle = 0;
  longint unsigned last_retire = 0;
  longint unsigned retired = 0;
  longint unsigned traps = 0;
  int unsigned fails = 0;
  bit done = 1'b0;
  string elf_path = "";
  longint unsigned reset_at = 0;
  bit reset_armed = 1'b0;
  int unsigned resets = 0;
  longint unsigned load_cycle[$];  // retire cycle of every load (statistics per marks pair)

  function automatic longint unsigned symbol(string name, bit required);
    longint s = elm_elf_symbol(name);
    if (s < 0 && required) begin
      $display("tb: the ELF has no symbol %s", name);
      fails++;
    end
    return longint'(s);
  endfunction

  function automatic void add_error_range(string arg, axi_resp_e resp);
    string v;
    longint unsigned lo;
    longint unsigned hi;
    if ($value$plusargs({arg, "=%s"}, v)) begin
      if ($sscanf(v, "%h:%h", lo, hi) == 2) u_axi.add_error(lo, hi, resp);
      else begin
        $display("tb: +%s=%s is not LO:HI", arg, v);
        fails++;
      end
    end
  endfunction

  initial begin
    string elf;
    string ref_path;
    automatic int unsigned seed = 1;
    automatic int unsigned rnd = 0;
    automatic int unsigned cmp = 1;
    automatic int unsigned lat = 0;
    automatic int unsigned late = 0;
    automatic longint unsigned drop_addr = 0;
    if (!$value$plusargs("elf=%s", elf)) begin
      $display("tb: +elf=FILE missing");
      fails++;
      elf = "";
    end
    if ($value$plusargs("compare=%d", cmp)) compare = (cmp != 0);
    no_traps = $test$plusargs("no_traps");
    void'($value$plusargs("axi_seed=%d", seed));
    void'($value$plusargs("axi_random=%d", rnd));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    elf_path = elf;
    image = new();
    if (elf != "" && image.load_elf(elf) != 0) begin
      $display("tb: cannot load %s", elf);
      fails++;
    end
    u_axi.mem = image;
    if ($value$plusargs("axi_latency=%d", lat)) begin
      u_axi.configure(64'(seed), lat, lat, 100, 100, 1'b0);
    end else if (rnd != 0) begin
      u_axi.configure(64'(seed), 1, 40, 70, 70, 1'b1);
    end else begin
      u_axi.configure(64'(seed), 1, 1, 100, 100, 1'b0);
    end
    reset_armed = $value$plusargs("reset_at=%d", reset_at);
    if ($value$plusargs("axi_drop_read=%h", drop_addr)) u_axi.drop_read(drop_addr);
    if ($value$plusargs("axi_drop_write=%h", drop_addr)) u_axi.drop_write_rsp(drop_addr);
    if ($value$plusargs("axi_late=%d", late)) u_axi.late_cycles = late;
    u_axi.ram_base = 64'(Cfg.mem_base);
    u_axi.ram_size = 64'(Cfg.mem_size);
    u_axi.add_device_window(HtifBase, HtifBase + 64'hfff);
    add_error_range("axi_slverr", AxiRespSlverr);
    add_error_range("axi_decerr", AxiRespDecerr);
    u_axi.tohost_addr = symbol("tohost", 1'b1);
    u_htif.tohost_addr = u_axi.tohost_addr;
    u_htif.report_addr = symbol("elm_report", 1'b1);
    commit_sb = new();
    commit_sb.add_skip(symbol("htif_wait_begin", 1'b1), symbol("htif_wait_end", 1'b1));
    commit_sb.add_skip(symbol("mark_begin", 1'b1), symbol("mark_end", 1'b1));
    mem_sb = new(image);
    mem_sb.ram_base = 64'(Cfg.mem_base);
    mem_sb.ram_size = 64'(Cfg.mem_size);
    if (compare) begin
      if (!$value$plusargs("ref=%s", ref_path)) begin
        $display("tb: +ref=FILE missing (or give +compare=0)");
        fails++;
      end else if (commit_sb.load_ref(ref_path) <= 0) begin
        $display("tb: reference trace %s unusable", ref_path);
        fails++;
      end
    end
    $display("tb: %s configuration, %s, AXI seed %0d%s", CfgName, elf, seed,
             rnd != 0 ? ", random timing" : "");
  end

  // ---------------------------------------------------------------------------------------------
  // Reset under traffic (+reset_at=N)
  // ---------------------------------------------------------------------------------------------
  // The memory image goes back to the ELF and both scoreboards start again: the program runs
  // again from the reset address and every retired instruction is compared with Spike's trace
  // from its first entry.
  function automatic void restart_program();
    image.words.delete();
    if (image.load_elf(elf_path) != 0) begin
      $display("tb: cannot reload %s", elf_path);
      fails++;
    end
    mem_sb = new(image);
    mem_sb.ram_base = 64'(Cfg.mem_base);
    mem_sb.ram_size = 64'(Cfg.mem_size);
    commit_sb.ref_idx = 0;
    commit_sb.dut_hist.delete();
    u_htif.console = "";
  endfunction

  function automatic bit traffic_open();
    return u_axi.rd_q.size() != 0 && (u_axi.aw_q.size() + u_axi.b_q.size()) != 0;
  endfunction

  initial begin : reset_under_traffic
    @(posedge clk);
    if (reset_armed) begin
      wait (cycle >= reset_at);
      while (!traffic_open() && cycle < reset_at + 20000) @(posedge clk);
      if (!traffic_open()) begin
        $display("tb: no cycle with an AXI read and write open in cycles %0d-%0d", reset_at, cycle);
        fails++;
        done = 1'b1;
        finish_test();
      end else begin
        // Assert reset between clock edges (asynchronously), with the transactions open.
        #(617);
        $display("tb: reset under traffic at cycle %0d: %0d reads, %0d writes open (%0d %s)",
                 cycle, u_axi.rd_q.size(), u_axi.aw_q.size() + u_axi.b_q.size(),
                 commit_sb.compared, "instructions compared before it");
        u_clk_rst.assert_reset();
        restart_program();
        resets++;
        last_retire = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trace processing, one slot after the other (slot 0 is the oldest)
  // ---------------------------------------------------------------------------------------------
  function automatic elm_retire_t from_trace(trace_t t);
    elm_retire_t r;
    r = '{default: '0};
    r.trap = t.trap;
    r.interrupt = t.intr;
    r.pc = t.pc;
    r.insn = t.insn;
    r.priv = t.priv;
    r.rd_kind = !t.rd_valid ? 2'd0 : (t.rd_fp ? 2'd2 : 2'd1);
    if (t.rd_valid && !t.rd_fp && t.rd == 0) r.rd_kind = 2'd0;
    r.rd = t.rd;
    r.rd_val = t.rd_wdata;
    r.mem_kind = !t.mem_valid ? 2'd0 : (t.mem_we ? 2'd2 : 2'd1);
    r.mem_addr = t.mem_addr;
    r.mem_data = t.mem_wdata;
    r.mem_bytes = 1 << int'(t.mem_size);
    r.cause = 64'(t.cause);
    r.tval = t.tval;
    r.cycle = longint'(cycle);
    return r;
  endfunction

  // Hardware A/D updates (the walker port's compare-and-set writes) are implicit stores: the
  // shadow image takes each one in the cycle the D-cache performs it, before the access that
  // needed it retires.
  always @(posedge clk) begin
    if (mem_sb != null && rst_n && u_dut.u_dcache_ptw.ad_write) begin
      mem_sb.shadow.write64(64'(u_dut.u_dcache_ptw.ad_write_pa), u_dut.u_dcache_ptw.ad_write_data,
                            8'hFF);
    end
  end

  // Translation context of the memory scoreboard. The trace follows retirement by one cycle
  // and a CSR write (or a trap or xRET) takes effect at the edge that ends its retire cycle, so
  // the CSR state sampled one edge earlier is the one the instructions on the trace executed
  // with; the instructions after a CSR write retire later (it flushes the pipeline).
  bit        vm_sv39_q;
  bit [43:0] vm_ppn_q;
  bit        vm_mprv_q;
  bit [ 1:0] vm_mpp_q;
  bit        vm_sum_q;
  bit        vm_mxr_q;

  always @(posedge clk) begin
    if (mem_sb != null) begin
      mem_sb.set_context(vm_sv39_q, vm_ppn_q, vm_mprv_q, vm_mpp_q, vm_sum_q, vm_mxr_q);
    end
    vm_sv39_q <= (u_dut.u_commit.u_csr.satp_mode_q == 4'd8);
    vm_ppn_q  <= u_dut.u_commit.u_csr.satp_ppn_q;
    vm_mprv_q <= u_dut.u_commit.u_csr.mstatus_q.mprv;
    vm_mpp_q  <= u_dut.u_commit.u_csr.mstatus_q.mpp;
    vm_sum_q  <= u_dut.u_commit.u_csr.mstatus_q.sum;
    vm_mxr_q  <= u_dut.u_commit.u_csr.mstatus_q.mxr;
    if (rst_n && !done) begin
      cycle++;
      for (int i = 0; i < RetireWidth; i++) begin
        if (trace[i].valid && !u_htif.exited) begin
          automatic elm_retire_t r = from_trace(trace[i]);
          last_retire = cycle;
          u_cov.sample(r.trap, r.interrupt, r.cause, r.insn, r.priv);
          if (r.trap) begin
            traps++;
            if (no_traps) begin
              $display("tb: trap at pc %h (cause %0d) with +no_traps", r.pc, r.cause);
              fails++;
            end
          end else begin
            retired++;
          end
          if (compare && commit_sb.check(r)) done = 1'b1;
          if (compare) mem_sb.apply_ref(commit_sb.ref_q, commit_sb.ref_idx);
          if (mem_sb.check(r)) done = 1'b1;
          if (!r.trap && r.mem_kind[1]) u_htif.store(r.mem_addr, r.mem_data, cycle);
          if (!r.trap && r.mem_kind == 2'd1) load_cycle.push_back(cycle);
        end
      end
      if (u_htif.exited || u_htif.bad_command) done = 1'b1;
      if (cycle - last_retire > watchdog) begin
        $display("tb: no instruction retired for %0d cycles (cycle %0d)", watchdog, cycle);
        fails++;
        done = 1'b1;
      end
      if (cycle >= max_cycles) begin
        $display("tb: %0d cycles without the program's exit", max_cycles);
        fails++;
        done = 1'b1;
      end
      if (u_axi_chk.num_errors != 0 || u_safety.num_errors != 0 || u_snoop.num_errors != 0) begin
        fails++;
        done = 1'b1;
      end
      if (done) finish_test();
    end
  end

  // Loads retired between marks 2k and 2k+1: count, first and last retire cycle. For a chain of
  // dependent loads the spacing (last - first) / (count - 1) is the load-to-use latency, free
  // of the marks' own cycles.
  function automatic void report_loads(int unsigned k);
    int unsigned     n = 0;
    longint unsigned first = 0;
    longint unsigned last = 0;
    foreach (load_cycle[i]) begin
      if (load_cycle[i] > u_htif.mark_cycle[k] && load_cycle[i] < u_htif.mark_cycle[k+1]) begin
        if (n == 0) first = load_cycle[i];
        last = load_cycle[i];
        n++;
      end
    end
    $display("loads marks %0d-%0d: %0d loads, first retired in cycle %0d, last in cycle %0d", k,
             k + 1, n, first, last);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function automatic void finish_test();
    string verdict = "not run (+compare=0)";
    if (!u_htif.exited) fails++;
    else if (u_htif.exit_code != 0) begin
      $display("tb: program exit code %0d", u_htif.exit_code);
      fails++;
    end
    if (u_htif.bad_command) fails++;
    if (compare) begin
      if (commit_sb.errors != 0) begin
        verdict = {"MISMATCH: ", commit_sb.first_error};
        fails++;
      end else if (commit_sb.compared == 0) begin
        verdict = "nothing compared";
        fails++;
      end else begin
        verdict = $sformatf("match (%0d instructions and traps)", commit_sb.compared);
        // Reference entries past the trace's last retirement (after the exit) use its context.
        mem_sb.apply_ref(commit_sb.ref_q, commit_sb.ref_q.size());
        if (mem_sb.compare(
                mem_sb.shadow, mem_sb.ref_img, "committed stores vs Spike", 8
            ) != 0) begin
          fails++;
        end
      end
    end
    if (mem_sb.errors != 0) fails++;
    if (reset_armed && resets == 0) begin
      $display("tb: +reset_at=%0d given, but the program ended before the reset", reset_at);
      fails++;
    end
    u_htif.print_marks();
    void'(u_perf.report("(whole run)", 0, cycle));
    for (int i = 0; i < 16; i += 2) begin
      if (u_htif.mark_seen[i] && u_htif.mark_seen[i+1]) begin
        void'(u_perf.report($sformatf("marks %0d-%0d", i, i + 1), u_htif.mark_cycle[i],
                            u_htif.mark_cycle[i+1]));
      end
    end
    for (int i = 0; i < 16; i += 2) begin
      if (u_htif.mark_seen[i] && u_htif.mark_seen[i+1]) report_loads(i);
    end
    if (reset_armed) $display("resets under traffic: %0d", resets);
    $display("cycles: %0d", cycle);
    $display("retired: %0d (traps %0d)", retired, traps);
    $display("IPC: %0.3f", (cycle == 0) ? 0.0 : real'(retired) / real'(cycle));
    $display("loads checked: %0d", mem_sb.loads_checked);
    mem_sb.report();
    $display("AXI: %0d reads, %0d writes, %0d error responses", u_axi.num_reads, u_axi.num_writes,
             u_axi.num_errors);
    $display("Spike check: %s", verdict);
    if (fails == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "test failed");
    end
  endfunction

endmodule : tb_elm_core
