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
  import elm_cosim_pkg::*;

  localparam elm_cfg_pkg::elm_cfg_t Cfg = (CfgName == "management") ? elm_cfg_pkg::ElmCfgMgmt
                                                                      : elm_cfg_pkg::ElmCfgApp;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam longint unsigned BootAddr = 64'h8000_0000;
  localparam longint unsigned HtifBase = 64'h4000_0000;  // HTIF page (dv/sw/link.ld)
  localparam longint unsigned HtifSize = 64'h1000;
  // The core's ISA for the co-simulation: RV64GC with the counters, and misaligned loads and
  // stores performed in hardware.
  localparam string CosimIsa = "rv64gc_zicntr_zihpm_zicclsm";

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
  logic                             trace_any;  // a trace slot is valid
  int unsigned                      axi_open;
  logic           [           63:0] boot_addr = BootAddr;  // the ELF's entry point once loaded
  logic           [           15:0] axi_open_ids;  // IDs open on the master (safe-state grant)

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
      .boot_addr_i            (boot_addr),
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
      .axi_open_ids_o         (axi_open_ids),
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

  // Path of every AR and AW for the AxPROT rule (the bus interface's requester ports and the
  // walker's D-cache port of the core, and its privilege state, by hierarchical reference).
  logic [2:0] prot_ar_path;
  logic [2:0] prot_aw_path;
  logic prot_priv;
  logic [15:0] port_open_ids;  // IDs open at the master port (protocol checker)
  elm_axi_req_t prot_port_req[4];
  elm_axi_rsp_t prot_port_rsp[4];
  for (genvar p = 0; p < 4; p++) begin : gen_prot_port
    assign prot_port_req[p] = u_dut.biu_req[p];
    assign prot_port_rsp[p] = u_dut.biu_rsp[p];
  end

  elm_tb_prot_paths u_prot_paths (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .port_req_i  (prot_port_req),
      .port_rsp_i  (prot_port_rsp),
      .axi_req_i   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .walk_valid_i(u_dut.ptw_req.valid && u_dut.ptw_ready),
      .walk_pa_i   (56'(u_dut.ptw_req.pa)),
      .priv_i      (2'(u_dut.u_commit.u_csr.priv_q)),
      .mprv_i      (u_dut.u_commit.u_csr.mstatus_q.mprv),
      .mpp_i       (2'(u_dut.u_commit.u_csr.mstatus_q.mpp)),
      .ar_path_o   (prot_ar_path),
      .aw_path_o   (prot_aw_path),
      .priv_o      (prot_priv)
  );

  // Observes the core's AXI master port (the wires between core and model).
  elm_axi_checker #(
      .NumIds   (Cfg.axi_ids),
      .ProtCheck(1'b1)
  ) u_axi_chk (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .req_i     (axi_req),
      .rsp_i     (axi_rsp),
      .ar_path_i (prot_ar_path),
      .aw_path_i (prot_aw_path),
      .priv_i    (prot_priv),
      .open_o    (axi_open),
      .open_ids_o(port_open_ids)
  );

  elm_tb_snoop u_snoop (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_o    (snoop_req),
      .rsp_i    (snoop_rsp),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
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

  // Open AXI transactions the safe-state check counts: those the slave model dropped for good
  // are never answered by anyone; the core abandons them (doc/integration.rst).
  int unsigned safety_open;
  assign safety_open = axi_open - u_axi.num_lost_open;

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
      .open_i                 (safety_open),
      .retire_i               (trace_any)
  );

  // IDs of the transactions whose response the AXI model dropped and has not given yet: the
  // only ones the specification lets stay open at the safe-state grant.
  logic [15:0] dropped_open_ids;
  always @(negedge clk) begin
    dropped_open_ids = '0;
    foreach (u_axi.rd_q[i]) if (u_axi.rd_q[i].dropped) dropped_open_ids[u_axi.rd_q[i].ax.id] = 1'b1;
    foreach (u_axi.b_q[i]) if (u_axi.b_q[i].dropped) dropped_open_ids[u_axi.b_q[i].ax.id] = 1'b1;
  end

  elm_tb_safe_check u_safe_chk (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fault_fatal_i    (fault_fatal),
      .fault_fatal_ack_i(fault_fatal_ack),
      .clk_stopped_i    (u_clk_rst.core_stopped),
      .grant_i          (safe_state_grant),
      .port_open_ids_i  (port_open_ids),
      .expect_open_ids_i(dropped_open_ids)
  );

  // Detection to fault output per path (the safety unit's inputs by hierarchical reference).
  // The number of array error ports is a constant here, checked against the unit's port at
  // time 0: a parameter computed as $bits of a hierarchical reference (not a constant
  // expression in SystemVerilog) made Verilator size elm_safety's arr_err_i from its default
  // NumErrPorts (2 ports), so the events of ports 2-7 never reached the unit.
  localparam int unsigned FaultLatPorts = 8;  // elm_core's NumErrPorts

  localparam int unsigned FaultLatBits = FaultLatPorts * $bits(elm_safety_pkg::err_event_t);

  initial begin : fault_lat_ports_check
    automatic int unsigned port_bits = $bits(u_dut.u_safety.arr_err_i);
    if (port_bits != FaultLatBits) begin
      $fatal(1, "tb: elm_safety's arr_err_i holds %0d bits, not %0d", port_bits, FaultLatBits);
    end
  end

  elm_tb_fault_latency #(
      .NumPorts(FaultLatPorts)
  ) u_fault_lat (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .arr_err_i     (u_dut.u_safety.arr_err_i),
      .bus_timeout_i (u_dut.u_safety.bus_timeout_i.valid),
      .wb_err_i      (u_dut.u_safety.wb_err_i),
      .wdt_expired_i (u_dut.u_safety.u_wdt.expired_o),
      .fault_i       ({fault_fatal, fault_uncorrected, fault_corrected}),
      .head_blocked_i(u_dut.u_lsu.dev_ld_out_q),
      .hw_err_ack_i  (u_dut.u_safety.hw_err_ack_i),
      .core_halt_i   (u_dut.u_safety.core_halt_o)
  );

  // +clk_stop: the core clock stops after the AXI model's dropped response (elm_tb_clk_rst).
  always @(posedge clk) if (u_axi.drop_taken) u_clk_rst.arm_stop();

  // +safe_state_at_mark=K: the safety manager requests the safe state in the cycle after the
  // program's report mark K (elm_mark), held to the end.
  int safe_mark = -1;
  longint unsigned safe_req_cycle = 0;
  initial void'($value$plusargs("safe_state_at_mark=%d", safe_mark));
  always @(posedge clk) begin
    if (safe_mark >= 0 && safe_mark < 16 && safe_req_cycle == 0 && u_htif.mark_seen[safe_mark]) begin
      safe_req_cycle   = cycle;
      u_safety.safe_at = u_safety.cycle + 1;
    end
  end

  elm_tb_htif u_htif (.clk_i(clk));

  logic trace_irq;  // a trace slot takes an interrupt
  always_comb begin
    trace_any = 1'b0;
    trace_irq = 1'b0;
    for (int i = 0; i < RetireWidth; i++) trace_any |= trace[i].valid;
    for (int i = 0; i < RetireWidth; i++)
    trace_irq |= trace[i].valid && trace[i].trap && trace[i].intr;
  end

  // Branch resolution to correct-path rename (signals of the core by hierarchical reference).
  logic [DecodeWidth*64-1:0] dis_pc;
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) dis_pc[64*i+:64] = u_dut.dis_uops[i].pc;
  end

  // Race and ordering-violation counters (elm_tb_perf; encodings of elm_dcache_snoop's SnpWait
  // and elm_mmu_walker's states).
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumWalkers = Cfg.num_walkers;
  logic [NumAgus-1:0] race_ecc_replay;
  logic [NumWalkers-1:0] race_wk_busy;
  logic [NumWalkers-1:0] race_wk_respond;
  logic [NumWalkers-1:0] race_wk_data;
  logic [NumWalkers-1:0] race_wk_cas;
  elm_mmu_pkg::vpn_t [NumWalkers-1:0] race_wk_vpn;
  always_comb begin
    for (int unsigned p = 0; p < NumAgus; p++) begin
      race_ecc_replay[p] = u_dut.u_dcache.u_dc2.dc_rsp_o[p].valid &&
          (u_dut.u_dcache.u_dc2.dc_rsp_o[p].status == elm_mem_pkg::DcConflict) &&
          (u_dut.u_dcache.u_dc2.ecc[p] || u_dut.u_dcache.u_dc2.ecc_fill[p]);
    end
  end
  for (genvar w = 0; w < NumWalkers; w++) begin : gen_race_wk
    assign race_wk_busy[w] = 4'(u_dut.u_mmu.u_l2.gen_walker[w].u_walker.state_q) != 4'd0;
    assign race_wk_respond[w] = 4'(u_dut.u_mmu.u_l2.gen_walker[w].u_walker.state_q) == 4'd9;
    assign race_wk_cas[w] = 4'(u_dut.u_mmu.u_l2.gen_walker[w].u_walker.state_q) inside {4'd6, 4'd7};
    assign race_wk_data[w] = u_dut.u_mmu.u_l2.gen_walker[w].u_walker.side_q;
    assign race_wk_vpn[w] = u_dut.u_mmu.u_l2.gen_walker[w].u_walker.req_q.vpn;
  end

  elm_tb_perf #(
      .Width     (DecodeWidth),
      .NumAgus   (NumAgus),
      .NumWalkers(NumWalkers),
      .NumSq     (Cfg.sq_entries)
  ) u_perf (
      .clk_i(clk),
      .rst_ni(rst_n),
      .resolve_i(u_dut.br_redirect.valid),
      .target_i(u_dut.br_redirect.target),
      .flush_i(u_dut.flush),
      .dis_valid_i(u_dut.dis_valid),
      .dis_pc_i(dis_pc),
      .icache_read_i(u_dut.u_icache.axi_req_o.ar_valid),
      .flush_cmt_i(u_dut.flush),
      .ev_viol_i(u_dut.lsu_ev_viol),
      .ev_snoop_i(u_dut.u_lsu.ev_snoop_o),
      .snp_open_i(u_dut.u_dcache.u_snoop.open_o),
      .snp_wait_i(3'(u_dut.u_dcache.u_snoop.state_q) == 3'd1),
      .snp_refill_i(u_dut.u_dcache.u_snoop.refilling),
      .snp_line_i({u_dut.u_dcache.u_snoop.line_q, 6'b000000}),
      .snoop_inv_i(u_dut.dc_snoop_inv),
      .s2_vld_i(u_dut.u_lsu.s2_vld_q),
      .s2_i(u_dut.u_lsu.s2_q),
      .lsu_rsp_i(u_dut.u_lsu.dc_rsp_i),
      .ecc_replay_i(race_ecc_replay),
      .wk_busy_i(race_wk_busy),
      .wk_respond_i(race_wk_respond),
      .wk_data_i(race_wk_data),
      .wk_cas_i(race_wk_cas),
      .wk_vpn_i(race_wk_vpn),
      .ptw_lock_i(u_dut.ptw_lock_valid),
      .sfence_i(u_dut.sfence.valid),
      .sq_valid_i(u_dut.u_lsu.u_sq.valid_q),
      .sq_addr_i(u_dut.u_lsu.u_sq.addr_valid_q),
      .sq_phase_i(u_dut.u_lsu.u_sq.phase_q),
      .sq_pa_i(u_dut.u_lsu.u_sq.pa_q),
      .sq_be_i(u_dut.u_lsu.u_sq.be_q),
      .hu_ld_split_i(u_dut.u_lsu.hu_kind == elm_mem_pkg::HkLdSplit),
      .dev_ld_out_i(u_dut.u_lsu.dev_ld_out_q),
      .irq_valid_i(u_dut.u_commit.u_trap.irq_valid_o),
      // {event, LQ head state, head hold, device busy, head load waiting, interruptible,
      // registered interrupt, device load sent, device load candidate, committed stores written}
      .irq_ctx_i({
        4'(u_dut.u_commit.event_sel),
        4'(u_dut.u_lsu.u_lq.state_q[u_dut.u_lsu.u_lq.head_idx_o]),
        u_dut.u_commit.head_hold_q,
        u_dut.u_commit.dev_busy_q,
        u_dut.u_commit.ld_head_wait,
        u_dut.u_commit.interruptible,
        u_dut.u_commit.irq_valid_q,
        u_dut.u_lsu.dev_ld_out_q,
        u_dut.u_lsu.dev_ld_valid,
        u_dut.u_lsu.sq_drained
      }),
      .irq_taken_i(trace_irq),
      .tlb_park_i(|(u_dut.u_lsu.lq_res_valid & u_dut.u_lsu.lq_res_tlb_wait)),
      .ad_mark_i(u_dut.u_lsu.u_lq.ad_lock_valid_i && (|u_dut.u_lsu.u_lq.snoop_mark))
  );

  // Device-space reads, fence order and LSU case counters (elm_tb_lsu_check).
  elm_tb_lsu_check #(
      .RetireWidth(RetireWidth),
      .NumAgus    (NumAgus),
      .NumLq      (Cfg.lq_entries),
      .MemBase    (64'(Cfg.mem_base)),
      .MemSize    (64'(Cfg.mem_size))
  ) u_lsu_chk (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .trace_i  (trace)
  );

  elm_cov_trace u_cov ();

  // Queue occupancy and MSHR states (signals of the core by hierarchical reference).
  localparam int unsigned CovFqCntW = $clog2(Cfg.fetch_queue_entries * Cfg.fetch_width + 1);
  logic [CovFqCntW-1:0] cov_fq_count;  // fetch-queue instructions held
  assign cov_fq_count = u_dut.u_frontend.u_fetch_queue.count_q;
  logic [Cfg.mshr_entries-1:0][1:0] cov_mshr_state;
  always_comb begin
    for (int m = 0; m < Cfg.mshr_entries; m++) begin
      cov_mshr_state[m] = 2'(u_dut.u_dcache.u_mshr.state_q[m]);
    end
  end

  elm_cov_core #(
      .Cfg    (Cfg),
      .FqCntW (CovFqCntW),
      .RobCntW($bits(u_dut.u_commit.rob_free_o)),
      .LqCntW ($bits(u_dut.u_lsu.lq_free_o)),
      .SqCntW ($bits(u_dut.u_lsu.sq_free_o))
  ) u_cov_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fq_count_i(cov_fq_count),
      .int_iq_free_i(u_dut.u_issue.int_free),
      .mem_iq_free_i(u_dut.u_issue.mem_free),
      .fp_iq_free_i(u_dut.u_issue.fp_free),
      .rob_free_i(u_dut.u_commit.rob_free_o),
      .lq_free_i(u_dut.u_lsu.lq_free_o),
      .sq_free_i(u_dut.u_lsu.sq_free_o),
      .mshr_state_i(cov_mshr_state)
  );

  // ---------------------------------------------------------------------------------------------
  // Test set-up
  // ---------------------------------------------------------------------------------------------
  // Plusargs: +elf=FILE (required), +ref=FILE (Spike reference trace; +compare=0 skips it),
  //   +axi_seed=N, +axi_random=1 (random latency 1-40 cycles, 70% ready/valid, interleaving),
  //   +axi_latency=N (every read and write answered N cycles after its address, no
  //   back-pressure: the fixed-latency memory of the streaming benchmark), +axi_slverr=LO:HI,
  //   +axi_decerr=LO:HI, +axi_drop_read=ADDR and +axi_drop_write=ADDR (hex: the first read, or
  //   the first write response, of a transaction to the line of ADDR is lost), +axi_late=N (a
  //   lost response is given N cycles later instead), +fault_timeout=N, +fault_slack=N,
  //   +fault_cause=N, +fault_irq=N (the trap window of a lost response, elm_tb_axi_slave),
  //   +skip_file=FILE (poll loops the commit scoreboard skips), +no_traps, +snoop_pct=N,
  //   +snoop_clean=LO:HI, +snoop_inval=LO:HI, +wb_check=N, +agent=1 and +agent_seed=N (the
  //   second coherent agent of elm_tb_snoop; with it the caches are cleaned at the exit and the
  //   AXI memory compared with the memory scoreboard's shadow), +irq_random=N, +safe_state_at=N,
  //   +reset_at=N (reset under traffic: from cycle N, the first cycle with an AXI read and an AXI
  //   write open, within 20000 cycles, asserts reset; the memory and the scoreboards restart and
  //   the program runs again from the start; the test fails if no such cycle comes),
  //   +clk_stop=D:H and +clk_restart_ps=P (the core clock stops D core cycles after the AXI
  //   model's dropped response for H reference cycles and restarts with period P,
  //   elm_tb_clk_rst), +fatal_in_stop (fault_fatal_o must rise while the core clock is stopped),
  //   +safe_open=none (no AXI ID may be open at the ports while the safe state is granted; by
  //   default exactly the IDs of the dropped, unanswered transactions, elm_tb_safe_check),
  //   +prot_check (AxPROT of every AR and AW against the bus interface's rule, by path),
  //   +prot_paths (the same, and the check must have seen every path and device accesses from U
  //   and from S or M), +safe_state_at_mark=K (the safety manager requests the safe state after the
  //   program's report mark K; with +safe_state_end no fatal fault is then required),
  //   +cosim=0 (no lock-step co-simulation with Spike; it is on unless this or +compare=0 is
  //   given), +offline=0 (no comparison with the reference trace: the co-simulation only),
  //   +cosim_isa=ISA (Spike's ISA string, default CosimIsa), +cosim_irq_limit=N
  //   (cycles an interrupt may stay pending and enabled without being taken, default 1000),
  //   +safe_state_end (the test ends when the core grants the safe state, which must follow a
  //   fatal fault within elm_biu_pkg::BiuDrainCycles + SafeGrantSlack cycles and an
  //   uncorrected one; the safety model's checks run for SafeHoldCycles of the grant; the
  //   program does not exit).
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
  bit cosim = 1'b1;
  string cosim_isa = CosimIsa;
  longint unsigned cosim_irq_limit = 1000;
  localparam longint unsigned SafeGrantSlack = 100;  // grant after the drain bound (specified)
  localparam longint unsigned SafeHoldCycles = 16;  // cycles of the grant checked at the end
  bit safe_end = 1'b0;
  bit safe_reached = 1'b0;
  longint unsigned fatal_cycle = 0;
  longint unsigned safe_cycle = 0;

  function automatic longint unsigned symbol(string name, bit required);
    longint s = elm_elf_symbol(name);
    if (s < 0 && required) begin
      $display("tb: the ELF has no symbol %s", name);
      fails++;
    end
    return longint'(s);
  endfunction

  // A skip region of the commit scoreboard between two symbols, when the ELF has both.
  function automatic void add_skip_symbols(string lo, string hi);
    longint s_lo = elm_elf_symbol(lo);
    longint s_hi = elm_elf_symbol(hi);
    if (s_lo >= 0 && s_hi >= 0) commit_sb.add_skip(s_lo, s_hi);
  endfunction

  // Skip regions from +skip_file=FILE ("lo hi" in hex per line: the poll loops on the HTIF
  // words that the runner found in Spike's trace).
  function automatic void add_skip_file();
    string path;
    int fd;
    longint unsigned lo;
    longint unsigned hi;
    if (!$value$plusargs("skip_file=%s", path)) return;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb: cannot open %s", path);
      fails++;
      return;
    end
    while ($fscanf(fd, "%h %h", lo, hi) == 2) commit_sb.add_skip(lo, hi);
    $fclose(fd);
  endfunction

  // The HTIF host writes into the bus memory and the memory scoreboard's images.
  function automatic void connect_htif();
    u_htif.bus_mem  = image;
    u_htif.arch_mem = mem_sb.shadow;
    u_htif.ref_mem  = compare ? mem_sb.ref_img : null;
  endfunction

  // Host snoops and host writes, from the HTIF host to the snoop model.
  always @(posedge clk) begin : htif_snoop_glue
    while (u_htif.snoop_line_q.size() != 0) begin
      u_snoop.host_request(snoop_op_e'(u_htif.snoop_op_q.pop_front()),
                           u_htif.snoop_line_q.pop_front());
    end
    while (u_htif.wrote_addr_q.size() != 0) begin
      u_snoop.host_wrote(u_htif.wrote_addr_q.pop_front(), u_htif.wrote_data_q.pop_front(), 8);
    end
    u_htif.snoop_answered = u_snoop.host_answered;
  end

  // File name of a path without its folder and extension.
  function automatic string elf_base(string path);
    int b = 0;
    int e = path.len();
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "/") b = i + 1;
      if (path[i] == ".") e = i;
    end
    if (e <= b) e = path.len();
    return path.substr(b, e - 1);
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
    if ($value$plusargs("cosim=%d", cmp)) cosim = (cmp != 0);
    cosim = cosim && compare;
    // +offline=0: the co-simulation only (programs whose reference run on Spike alone differs,
    // such as interrupt tests).
    if ($value$plusargs("offline=%d", cmp)) compare = compare && (cmp != 0);
    void'($value$plusargs("cosim_isa=%s", cosim_isa));
    void'($value$plusargs("cosim_irq_limit=%d", cosim_irq_limit));
    no_traps = $test$plusargs("no_traps");
    safe_end = $test$plusargs("safe_state_end");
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
    if (elf != "") boot_addr = elm_elf_entry();
    // HTIF words by physical address (tohost is required; the project's symbols are not).
    u_axi.tohost_addr = symbol("tohost", 1'b1);
    u_htif.tohost_addr = u_axi.tohost_addr;
    u_htif.fromhost_addr = symbol("fromhost", 1'b0);
    u_htif.report_addr = symbol("elm_report", 1'b0);
    u_htif.ram_base = 64'(Cfg.mem_base);
    u_htif.ram_size = 64'(Cfg.mem_size);
    u_snoop.ram_base = 64'(Cfg.mem_base);
    u_snoop.ram_size = 64'(Cfg.mem_size);
    u_snoop.init_img = new();
    u_snoop.init_img.copy_from(image);
    u_snoop.bus_mem = image;
    commit_sb = new();
    add_skip_symbols("htif_wait_begin", "htif_wait_end");
    add_skip_symbols("mark_begin", "mark_end");
    add_skip_file();
    mem_sb = new(image);
    mem_sb.ram_base = 64'(Cfg.mem_base);
    mem_sb.ram_size = 64'(Cfg.mem_size);
    connect_htif();
    if (compare) begin
      if (!$value$plusargs("ref=%s", ref_path)) begin
        $display("tb: +ref=FILE missing (or give +compare=0)");
        fails++;
      end else if (commit_sb.load_ref(ref_path) <= 0) begin
        $display("tb: reference trace %s unusable", ref_path);
        fails++;
      end
    end
    if (cosim) cosim_start();
    // Coverage data (a build with --coverage-user): one file per program and configuration.
    begin
      automatic string cov_file = {"coverage_", elf_base(elf), "_", CfgName, ".dat"};
      void'($value$plusargs("cov_file=%s", cov_file));
      elm_cov_file(cov_file);
    end
    $display("tb: %s configuration, %s, AXI seed %0d%s%s", CfgName, elf, seed,
             rnd != 0 ? ", random timing" : "", cosim ? ", co-simulation with Spike" : "");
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
    mem_sb.agent_on = u_snoop.agent_on;
    rob_ring.delete();
    connect_htif();
    commit_sb.ref_idx = 0;
    commit_sb.dut_hist.delete();
    u_htif.console = "";
    if (cosim) cosim_start();
  endfunction

  function automatic bit traffic_open();
    return u_axi.rd_q.size() != 0 && (u_axi.aw_q.size() + u_axi.b_q.size()) != 0;
  endfunction

  // From cycle reset_at on (reset_fire, set by the main block at each edge after its checks), the
  // reset is asserted 617 ps after the first rising edge that leaves an AXI read and an AXI
  // write open (reset_assert below); none within 20000 cycles fails the test.
  bit reset_fire = 1'b0;  // the reset under traffic is due
  bit restart_pending = 1'b0;  // a reset of the testbench is asserted, the restart is owed

  function automatic void reset_decide();
    if (!reset_armed || resets != 0 || restart_pending || cycle < reset_at) return;
    reset_fire = 1'b1;
    if (cycle >= reset_at + 20000) begin
      $display("tb: no cycle with an AXI read and write open in cycles %0d-%0d", reset_at, cycle);
      fails++;
      done = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Repeated power-up (+powerup_runs=N)
  // ---------------------------------------------------------------------------------------------
  // After each of the program's first N exits the core is reset and the program runs again
  // from the start (memory and scoreboards restart as for +reset_at), so N + 1 starts are
  // checked in one test. Before each reset is released the payload registers of the LSU's
  // pipe stages (AG to DC1 and DC1 to DC2, datapath loaded only under a valid, not reset) take
  // random values from +powerup_seed (default the AXI seed): each start begins from another
  // state of those registers, as a power-up would leave them.
  int unsigned powerup_runs = 0;
  int unsigned powerups = 0;
  bit powerup_req = 1'b0;
  elm_tb_rng powerup_rng;

  // Random bits for every pipe-stage payload of the LSU.
  function automatic void powerup_deposit();
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic [$bits(elm_lsu_pkg::stage_t)-1:0] v1;
      logic [$bits(elm_lsu_pkg::stage_t)-1:0] v2;
      for (int unsigned b = 0; b < $bits(v1); b += 32) begin
        v1 = (v1 << 32) | $bits(v1)'(powerup_rng.next() >> 32);
        v2 = (v2 << 32) | $bits(v2)'(powerup_rng.next() >> 32);
      end
      u_dut.u_lsu.s1_q[p] = elm_lsu_pkg::stage_t'(v1);
      u_dut.u_lsu.s2_q[p] = elm_lsu_pkg::stage_t'(v2);
    end
  endfunction

  initial begin : powerup_setup
    automatic int unsigned seed = 1;
    void'($value$plusargs("powerup_runs=%d", powerup_runs));
    if (!$value$plusargs("powerup_seed=%d", seed)) void'($value$plusargs("axi_seed=%d", seed));
    powerup_rng = new(64'(seed));
  end

  // ---------------------------------------------------------------------------------------------
  // Resets of +reset_at and +powerup_runs
  // ---------------------------------------------------------------------------------------------
  // The main block asks for a reset at a rising edge (reset_fire, powerup_req); this process
  // asserts both resets 617 ps later, between clock edges (asynchronously), and elm_tb_clk_rst
  // releases them after its reset cycles. The process writes no variable but the resets, and
  // waits on no variable the main block writes: Verilator evaluates a variable that a suspended
  // process writes or waits on, with all the logic that reads it, in its region for clock
  // changes, which runs at every clock edge and delay; a write of the LSU's stage registers
  // from here made it evaluate most of the core's combinational logic there as well. The
  // payloads are written when the reset falls (reset_entry) and the program restarts when both
  // resets have risen again (reset_exit), in blocks of their own.
  initial begin : reset_assert
    @(posedge clk);
    if (reset_armed || powerup_runs != 0) begin
      forever begin
        @(posedge clk);
        #(617);
        if (powerup_req) begin
          u_clk_rst.assert_reset();
        end else if (reset_fire && resets == 0 && traffic_open()) begin
          $display("tb: reset under traffic at cycle %0d: %0d reads, %0d writes open (%0d %s)",
                   cycle, u_axi.rd_q.size(), u_axi.aw_q.size() + u_axi.b_q.size(),
                   commit_sb.compared, "instructions compared before it");
          u_clk_rst.assert_reset();
        end
      end
    end
  end

  always @(negedge rst_n) begin : reset_entry
    if (powerup_req) begin
      powerup_deposit();
      restart_pending = 1'b1;
    end else if (reset_fire && resets == 0) begin
      restart_pending = 1'b1;
    end
  end

  always @(posedge rst_n or posedge rst_ref_n) begin : reset_exit
    if (rst_n && rst_ref_n && restart_pending) begin
      restart_pending = 1'b0;
      restart_program();
      last_retire = cycle;
      if (powerup_req) begin
        u_htif.exited = 1'b0;
        powerups++;
        powerup_req = 1'b0;
      end else begin
        resets++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lock-step co-simulation with Spike (dv/cosim/elm_cosim.cc)
  // ---------------------------------------------------------------------------------------------
  // Every trace slot steps Spike by one instruction or trap and is compared there; after a
  // cycle with retirements the core's CSR state (read from the CSR file by hierarchical
  // reference, sampled like the translation context above: the state the slots on the trace
  // left) is compared with Spike's. The first divergence ends the test.
  bit    cosim_stepped = 1'b0;  // a slot was compared in this cycle
  bit    cosim_synced = 1'b0;  // the core's CSR reset state has been written into Spike
  string cosim_error = "";
  bit    cosim_final_done = 1'b0;

  function automatic void cosim_start();
    cosim_synced = 1'b0;
    if (elm_cosim_init(
            elf_path, cosim_isa, boot_addr, 64'(Cfg.mem_base), 64'(Cfg.mem_size), HtifBase, HtifSize
        ) != 0) begin
      // The first slot or tick reports the failure (elm_cosim_message).
      $display("tb: co-simulation not started: %s", elm_cosim_message());
    end
    elm_cosim_set_irq_limit(cosim_irq_limit);
  endfunction

  function automatic void cosim_fail();
    if (cosim_error == "") begin
      cosim_error = elm_cosim_message();
      $display("COSIM MISMATCH at cycle %0d, trace slot %0d: %s", cycle, elm_cosim_stat(0),
               cosim_error);
      fails++;
    end
  endfunction

  // One trace slot; returns 0 on a divergence.
  function automatic bit cosim_slot(trace_t t);
    if (elm_cosim_step(
            t.pc,
            t.insn,
            int'(t.priv),
            int'(t.trap),
            int'(t.intr),
            int'(t.cause),
            t.tval,
            int'(t.rd_valid),
            int'(t.rd_fp),
            int'(t.rd),
            t.rd_wdata,
            int'(t.mem_valid),
            int'(t.mem_we),
            t.mem_addr,
            t.mem_wdata,
            int'(t.mem_size)
        ) != 0) begin
      cosim_fail();
      return 1'b0;
    end
    cosim_stepped = 1'b1;
    return 1'b1;
  endfunction

  // The CSR state of the core, as software reads it (mip: the software-written bits only).
  function automatic void cosim_core_csrs();
    elm_cosim_core_csr('h300, u_dut.u_commit.u_csr.mstatus_rd);
    elm_cosim_core_csr('h302, 64'(u_dut.u_commit.u_csr.medeleg_q));
    elm_cosim_core_csr('h303, 64'(u_dut.u_commit.u_csr.mideleg_q));
    elm_cosim_core_csr('h304, 64'(u_dut.u_commit.u_csr.mie_q) & 64'hfff);
    elm_cosim_core_csr('h305, u_dut.u_commit.u_csr.mtvec_q);
    elm_cosim_core_csr('h306, 64'(u_dut.u_commit.u_csr.mcounteren_q));
    elm_cosim_core_csr('h340, u_dut.u_commit.u_csr.mscratch_q);
    elm_cosim_core_csr('h341, u_dut.u_commit.u_csr.mepc_q);
    elm_cosim_core_csr('h342, u_dut.u_commit.u_csr.mcause_q);
    elm_cosim_core_csr('h343, u_dut.u_commit.u_csr.mtval_q);
    elm_cosim_core_csr('h344,
                       (64'(u_dut.u_commit.u_csr.ssip_sw_q) << 1) |
                                    (64'(u_dut.u_commit.u_csr.stip_sw_q) << 5) |
                                    (64'(u_dut.u_commit.u_csr.seip_sw_q) << 9));
    elm_cosim_core_csr('h105, u_dut.u_commit.u_csr.stvec_q);
    elm_cosim_core_csr('h106, 64'(u_dut.u_commit.u_csr.scounteren_q));
    elm_cosim_core_csr('h140, u_dut.u_commit.u_csr.sscratch_q);
    elm_cosim_core_csr('h141, u_dut.u_commit.u_csr.sepc_q);
    elm_cosim_core_csr('h142, u_dut.u_commit.u_csr.scause_q);
    elm_cosim_core_csr('h143, u_dut.u_commit.u_csr.stval_q);
    elm_cosim_core_csr('h180, {
                       u_dut.u_commit.u_csr.satp_mode_q,
                       u_dut.u_commit.u_csr.satp_asid_q,
                       u_dut.u_commit.u_csr.satp_ppn_q
                       });
    elm_cosim_core_csr('h001, 64'(u_dut.u_commit.u_csr.fflags_q));
    elm_cosim_core_csr('h002, 64'(u_dut.u_commit.u_csr.frm_q));
    cosim_core_pmp(1'b0);
    elm_cosim_core_csr('hfff, 64'(u_dut.u_commit.u_csr.priv_q));  // privilege level
  endfunction

  // PMP registers: compared (sync = 0) or written into Spike directly (sync = 1).
  function automatic void cosim_core_pmp(bit sync);
    elm_mmu_pkg::pmp_csr_t p = u_dut.u_commit.u_csr.pmp;
    for (int i = 0; i < 2; i++) begin
      longint unsigned v = 64'(p.cfg[8*i+:8]);
      if (sync) elm_cosim_sync_csr('h3a0 + 2 * i, v);
      else elm_cosim_core_csr('h3a0 + 2 * i, v);
    end
    for (int i = 0; i < 16; i++) begin
      if (sync) elm_cosim_sync_csr('h3b0 + i, 64'(p.addr[i]));
      else elm_cosim_core_csr('h3b0 + i, 64'(p.addr[i]));
    end
  endfunction

  // Once per cycle, after the slots: the CSR state, the interrupt lines.
  function automatic void cosim_cycle();
    int lines;
    if (!cosim_synced) begin
      // Reset values the privileged specification leaves open are the core's.
      cosim_core_csrs();
      elm_cosim_sync_core_csrs();
      cosim_synced = 1'b1;
    end
    if (cosim_stepped) begin
      cosim_core_csrs();
      if (elm_cosim_check_state(longint'(cycle)) != 0) begin
        cosim_fail();
        done = 1'b1;
      end
    end
    cosim_stepped = 1'b0;
    lines = (int'(irq_m_ext) << 11) | (int'(irq_s_ext) << 9) | (int'(irq_m_timer) << 7) |
        (int'(irq_s_timer) << 5) | (int'(irq_m_soft) << 3) | (int'(irq_s_soft) << 1);
    if (elm_cosim_tick(
            lines, int'(safe_state_req || safe_state_grant || u_htif.exited), longint'(cycle)
        ) != 0) begin
      cosim_fail();
      done = 1'b1;
    end
  endfunction

  function automatic string cosim_verdict();
    if (cosim_error != "") return {"MISMATCH: ", cosim_error};
    if (elm_cosim_stat(0) == 0) return "nothing compared";
    return $sformatf(
        {
          "match (%0d slots, %0d traps, %0d interrupts; %0d state checks; forced ",
          "from the core: %0d CSR reads, %0d loads, %0d SC results, %0d custom CSR ",
          "instructions)"
        },
        elm_cosim_stat(
            0
        ),
        elm_cosim_stat(
            1
        ),
        elm_cosim_stat(
            2
        ),
        elm_cosim_stat(
            7
        ),
        elm_cosim_stat(
            3
        ),
        elm_cosim_stat(
            4
        ),
        elm_cosim_stat(
            5
        ),
        elm_cosim_stat(
            6
        )
    );
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Final memory image (co-simulation)
  // ---------------------------------------------------------------------------------------------
  // After the program's exit the testbench halts the core (it forces the safety unit's halt
  // net: no fetch, no retirement, no trap, while the bus interface keeps granting), so that an
  // exit loop that stores to tohost again and again adds no store; the committed stores drain,
  // then the D-cache's clean sweep (the one FENCE.I uses; the testbench forces the walker
  // port's hold and then the request net, in the order a FENCE.I raises them) writes every
  // dirty line back, and once no AXI transaction is open the AXI model's memory is compared with Spike's, doubleword by
  // doubleword over every page either of them holds (RAM only; the host words tohost and
  // fromhost excepted).
  // The sequence takes one step per rising edge (clean_step, called by the main block after its
  // exit handling) and forces the nets from there, not from a suspended process (see
  // reset_assert).
  localparam int unsigned CleanLimit = 50000;  // cycles for the drain and the sweep
  typedef enum int unsigned {
    CleanIdle,   // before the exit
    CleanDrain,  // core halted, committed stores draining
    CleanHold,   // walker port held, the sweep requested at the next edge
    CleanSweep,  // sweep requested, waiting for it and for the open transactions
    CleanTail,   // released, two edges to wait
    CleanLast,   // one edge to wait
    CleanEnd     // clean_done set
  } clean_state_e;
  clean_state_e clean_state = CleanIdle;
  bit clean_start = 1'b0;
  bit clean_done = 1'b0;
  bit clean_ok = 1'b0;
  int unsigned clean_cycles = 0;

  // The drain's end (or its limit): as a FENCE.I at the head does, the walker port is held before
  // the sweep is requested: a compare-and-set that holds the A/D lock outside the pipe drops it
  // (the walk retries it after the hold), so snoops do not wait on the lock for the whole sweep.
  function automatic void clean_drain();
    if (!u_dut.u_lsu.u_sq.drained_o && clean_cycles < CleanLimit) return;
    force u_dut.u_dcache_ptw.hold_i = 1'b1;
    clean_state = CleanHold;
  endfunction

  // The sweep's end with no AXI transaction open (or the limit).
  function automatic void clean_sweep();
    if (!(u_dut.dc_clean_done && axi_open == 0) && clean_cycles < CleanLimit) return;
    clean_ok = u_dut.dc_clean_done && axi_open == 0;
    release u_dut.dc_clean_req;
    release u_dut.u_dcache_ptw.hold_i;
    clean_state = CleanTail;
  endfunction

  function automatic void clean_step();
    unique case (clean_state)
      CleanIdle: begin
        if (clean_start) begin
          force u_dut.core_halt = 1'b1;
          clean_state = CleanDrain;
          clean_drain();
        end
      end
      CleanDrain: begin
        clean_cycles++;
        clean_drain();
      end
      CleanHold: begin
        clean_cycles++;
        force u_dut.dc_clean_req = 1'b1;
        clean_state = CleanSweep;
        clean_sweep();
      end
      CleanSweep: begin
        clean_cycles++;
        clean_sweep();
      end
      CleanTail: clean_state = CleanLast;
      CleanLast: begin
        clean_done  = 1'b1;
        clean_state = CleanEnd;
      end
      default:   clean_state = CleanEnd;
    endcase
  endfunction

  function automatic bit host_word(longint unsigned a);
    return a == (u_htif.tohost_addr & ~64'h7) ||
        (elm_elf_symbol("fromhost") >= 0 && a == (elm_elf_symbol("fromhost") & ~64'h7));
  endfunction

  // Returns the number of differing doublewords (the first few are printed).
  function automatic int unsigned final_image_compare();
    int unsigned bad = 0;
    int unsigned words = 0;
    bit seen[bit [63:0]];
    int unsigned n = elm_cosim_num_pages();
    if (!clean_ok) begin
      $display("MEMORY SCOREBOARD: the clean sweep did not finish in %0d cycles", CleanLimit);
      return 1;
    end
    for (int i = 0; i < int'(n); i++) begin
      longint unsigned base = elm_cosim_page_base(i);
      for (int w = 0; w < 512; w++) begin
        longint unsigned a = base + 64'(8 * w);
        seen[a>>3] = 1'b1;
        if (!mem_sb.in_ram(a) || host_word(a)) continue;
        words++;
        if (image.read64(a) != elm_cosim_mem64(a)) begin
          if (bad < 8) begin
            $display("MEMORY SCOREBOARD: final image differs at %h: AXI memory %h, Spike %h", a,
                     image.read64(a), elm_cosim_mem64(a));
          end
          bad++;
        end
      end
    end
    foreach (image.words[k]) begin
      longint unsigned a = k << 3;
      if (seen.exists(k) || !mem_sb.in_ram(a) || host_word(a)) continue;
      words++;
      if (image.words[k] != 0) begin
        if (bad < 8) begin
          $display("MEMORY SCOREBOARD: final image differs at %h: AXI memory %h, Spike 0", a,
                   image.words[k]);
        end
        bad++;
      end
    end
    $display("memory scoreboard: final image, AXI memory after the clean sweep vs Spike: %0d %s",
             words, bad == 0 ? "doublewords match" : $sformatf("doublewords, %0d differ", bad));
    return bad;
  endfunction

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

  // Second agent (elm_tb_snoop, +agent=1): its memory writes enter the memory scoreboard in the
  // cycle they are seen, before this cycle's trace; a load's window starts at the trace cycle of
  // the instruction a ROB size older (it had left the ROB before the load was dispatched), less
  // AgentWindowSlack cycles for the one-cycle lag of the trace and of this hand-over.
  localparam int unsigned AgentWindowSlack = 2;
  longint unsigned rob_ring[$];  // trace cycles of the last Cfg.rob_entries instructions

  // The memory scoreboard takes the agent's presence from elm_tb_snoop here, each cycle before
  // the trace is checked: elm_tb_snoop reads +agent in its own initial block, which may run
  // after the one that builds the scoreboard.
  function automatic void agent_glue();
    if (!u_snoop.agent_on || u_snoop.agent == null) return;
    mem_sb.agent_on = 1'b1;
    if (u_dut.u_lsu.u_sq.empty_o) mem_sb.sq_empty_cycle = cycle;
    while (u_snoop.agent.wr_q.size() != 0) begin
      automatic elm_tb_l2_agent::wr_t w = u_snoop.agent.wr_q.pop_front();
      mem_sb.agent_write(w.addr, w.data, cycle);
    end
  endfunction

  function automatic void set_load_window();
    mem_sb.now = cycle;
    mem_sb.window_lo = 0;
    if (rob_ring.size() >= Cfg.rob_entries && rob_ring[0] > 64'(AgentWindowSlack)) begin
      mem_sb.window_lo = rob_ring[0] - 64'(AgentWindowSlack);
    end
  endfunction

  // AXI memory after the clean sweep against the memory scoreboard's shadow (which holds the
  // second agent's writes), for runs without the co-simulation's final image; returns the
  // number of differing doublewords (RAM only, the host words excepted).
  function automatic int unsigned shadow_image_compare();
    int unsigned bad = 0;
    int unsigned words = 0;
    bit [63:0] keys[$];
    if (!clean_ok) begin
      $display("MEMORY SCOREBOARD: the clean sweep did not finish in %0d cycles", CleanLimit);
      return 1;
    end
    foreach (image.words[k]) keys.push_back(k);
    foreach (mem_sb.shadow.words[k]) if (!image.words.exists(k)) keys.push_back(k);
    foreach (keys[i]) begin
      automatic longint unsigned a = keys[i] << 3;
      if (!mem_sb.in_ram(a) || host_word(a)) continue;
      words++;
      if (image.read64(a) != mem_sb.shadow.read64(a)) begin
        if (bad < 8) begin
          $display("MEMORY SCOREBOARD: final image differs at %h: AXI memory %h, shadow %h", a,
                   image.read64(a), mem_sb.shadow.read64(a));
        end
        bad++;
      end
    end
    $display("memory scoreboard: final image, AXI memory after the clean sweep vs shadow: %0d %s",
             words, bad == 0 ? "doublewords match" : $sformatf("doublewords, %0d differ", bad));
    return bad;
  endfunction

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
      agent_glue();
      for (int i = 0; i < RetireWidth; i++) begin
        if (trace[i].valid && !u_htif.exited) begin
          automatic elm_retire_t r = from_trace(trace[i]);
          set_load_window();
          rob_ring.push_back(cycle);
          if (rob_ring.size() > Cfg.rob_entries) void'(rob_ring.pop_front());
          last_retire = cycle;
          u_cov.sample(r.trap, r.interrupt, r.cause, r.insn, r.priv, r.rd_kind, r.rd, r.mem_kind,
                       r.mem_addr, r.mem_bytes);
          if (r.trap && r.interrupt) u_irq.taken(int'(r.cause));
          if (!r.trap) check_time_read(r);
          if (r.trap) begin
            traps++;
            u_axi.note_trap(r.interrupt, int'(r.cause));
            if (no_traps) begin
              $display("tb: trap at pc %h (cause %0d) with +no_traps", r.pc, r.cause);
              fails++;
            end
          end else begin
            retired++;
          end
          if (cosim && !cosim_slot(trace[i])) done = 1'b1;
          if (compare && commit_sb.check(r)) done = 1'b1;
          if (compare) mem_sb.apply_ref(commit_sb.ref_q, commit_sb.ref_idx);
          // A load of a host word in cacheable RAM (the program's poll of tohost or fromhost)
          // may return the value before or after a host write until the host's Invalidate of
          // the line is answered (elm_tb_htif): its value is not checked here (the
          // co-simulation forces it from the core).
          if (!(r.mem_kind == 2'd1 && host_word(r.mem_addr & ~64'h7)) && mem_sb.check(r)) begin
            done = 1'b1;
          end
          if (!r.trap && r.mem_kind[1]) begin
            automatic bit [63:0] pa;
            automatic bit virt;
            if (!mem_sb.translate(
                    mem_sb.shadow, r.mem_addr, r.priv, 1'b1, r.mem_bytes, pa, virt
                )) begin
              pa = r.mem_addr;
            end
            u_htif.store(pa, r.mem_data, r.mem_bytes, cycle);
            u_snoop.store_committed(pa, r.mem_data, r.mem_bytes);
          end
          if (!r.trap && r.mem_kind == 2'd1) load_cycle.push_back(cycle);
        end
      end
      if (cosim && !done) cosim_cycle();
      if (u_htif.bad_command) done = 1'b1;
      if (u_htif.exited && (powerup_req || powerups < powerup_runs)) begin
        // Another start (+powerup_runs): the program runs again after a reset.
        powerup_req = 1'b1;
        last_retire = cycle;
      end else if (u_htif.exited) begin
        // With the co-simulation the caches are cleaned first and the AXI memory compared.
        // So are they with the second agent, whose writes the shadow image holds.
        if (u_snoop.agent_on && u_snoop.agent != null) u_snoop.agent.freeze();
        if ((cosim && cosim_error == "" || u_snoop.agent_on) && !clean_done) clean_start = 1'b1;
        else done = 1'b1;
        last_retire = cycle;
      end
      clean_step();
      if (fault_fatal && fatal_cycle == 0) fatal_cycle = cycle;
      if (safe_end && safe_state_grant) begin
        if (!safe_reached) begin
          safe_reached = 1'b1;
          safe_cycle   = cycle;
        end else if (cycle - safe_cycle >= SafeHoldCycles) begin
          done = 1'b1;
        end
      end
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
      if (u_axi_chk.num_errors != 0 || u_safety.num_errors != 0 || u_snoop.num_errors != 0 ||
          u_safe_chk.num_errors != 0 || u_fault_lat.num_errors != 0 ||
          u_axi.num_check_errors != 0 ||
          (u_snoop.agent_on && u_snoop.agent != null && u_snoop.agent.num_errors != 0)) begin
        fails++;
        done = 1'b1;
      end
      if (!done) reset_decide();
      if (done) finish_test();
    end
  end

  // A read of the time CSR executes at the ROB head and retires in the next cycle, unless the
  // safe state halts the core in between: the halted core retires nothing and resumes where it
  // stopped when the request falls (doc/integration.rst, "Fault reporting and safe state"),
  // and time_i is read without latency (a clk_i input, no crossing), so the value is as old as
  // the halt is long. The window therefore counts the ticks of the time input seen while the
  // core was not halted (request low in this and the previous cycle): a read returns at least
  // the time input of TimeReadWindow such ticks ago, at most the current one, and never less
  // than the previous read.
  localparam int unsigned TimeReadWindow = 4;  // ticks
  longint unsigned last_time_read = 0;
  int unsigned time_reads = 0;
  int unsigned time_reads_halted = 0;  // reads older than the window only because of a halt
  longint unsigned run_tick_time[$];  // time input after each of the last ticks seen running
  logic [63:0] time_prev_q;
  logic halt_prev_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_tick_time.delete();
      time_prev_q <= time_cnt;
      halt_prev_q <= 1'b0;
    end else begin
      if (time_cnt != time_prev_q && !safe_state_req && !halt_prev_q) begin
        run_tick_time.push_back(time_cnt);
        if (run_tick_time.size() > TimeReadWindow + 1) void'(run_tick_time.pop_front());
      end
      time_prev_q <= time_cnt;
      halt_prev_q <= safe_state_req;
    end
  end

  function automatic void check_time_read(elm_retire_t r);
    bit is_time = r.insn[6:0] == 7'h73 && r.insn[13:12] != 2'b00 && r.insn[31:20] == 12'hc01;
    longint unsigned floor;
    if (!is_time || r.rd_kind != 2'd1) return;
    time_reads++;
    floor = time_cnt >= TimeReadWindow ? time_cnt - TimeReadWindow : 0;
    if (run_tick_time.size() == TimeReadWindow + 1 && run_tick_time[0] < floor) begin
      floor = run_tick_time[0];
    end
    if (r.rd_val > time_cnt || r.rd_val < floor || r.rd_val < last_time_read) begin
      $display("tb: time read at pc %h returned %0d; time input %0d, oldest allowed %0d, %s %0d",
               r.pc, r.rd_val, time_cnt, floor, "previous read", last_time_read);
      fails++;
      done = 1'b1;
    end
    if (time_cnt - r.rd_val > TimeReadWindow) time_reads_halted++;
    last_time_read = r.rd_val;
  endfunction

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
    if (safe_end) begin
      if (!safe_reached) begin
        $display("tb: +safe_state_end given, but no safe state was granted");
        fails++;
      end else if ((safe_mark < 0 && fatal_cycle == 0) ||
                   (u_axi.num_lost_open != 0 && u_safety.num_uncorrected == 0)) begin
        // A fatal fault requests the safe state unless the safety manager did (at a mark); a
        // transaction dropped for good is abandoned or timed out: a bus-timeout record.
        $display("tb: safe state granted without a %s",
                 (safe_mark < 0 && fatal_cycle == 0) ? "fatal fault" : "uncorrected fault");
        fails++;
      end else begin
        automatic longint unsigned from = (safe_mark >= 0) ? safe_req_cycle : fatal_cycle;
        $display("tb: safe state granted %0d cycles after the %s, %0d %s", safe_cycle - from,
                 (safe_mark >= 0) ? "request" : "fatal fault", u_axi.num_lost_open,
                 "transactions dropped for good left open");
        if (safe_cycle - from > 64'(elm_biu_pkg::BiuDrainCycles) + SafeGrantSlack) begin
          $display("tb: safe state granted later than %0d cycles after the %s",
                   64'(elm_biu_pkg::BiuDrainCycles) + SafeGrantSlack,
                   (safe_mark >= 0) ? "request" : "fatal fault");
          fails++;
        end
      end
    end else if (!u_htif.exited) fails++;
    else if (u_htif.exit_code != 0) begin
      $display("tb: program exit code %0d", u_htif.exit_code);
      fails++;
    end
    if (u_htif.bad_command) fails++;
    if (u_axi.final_check() != 0) fails++;
    if (u_safe_chk.final_check() != 0) fails++;
    if (u_fault_lat.final_check() != 0) fails++;
    if (u_clk_rst.stop_given && !u_clk_rst.stop_done) begin
      $display("tb: +clk_stop given, but the core clock was not stopped and restarted");
      fails++;
    end
    if (u_axi_chk.prot_on) u_axi_chk.prot_report();
    if ($test$plusargs("prot_paths")) begin
      for (int unsigned k = 1; k < 6; k++) begin
        if (u_axi_chk.prot_count[k] == 0) begin
          $display("tb: +prot_paths given, but no %s was checked", u_axi_chk.path_name(3'(k)));
          fails++;
        end
      end
      if (u_axi_chk.prot_dev_user == 0 || u_axi_chk.prot_dev_user == u_axi_chk.prot_count[5]) begin
        $display("tb: +prot_paths given, but device accesses from U and from S or M not both seen");
        fails++;
      end
    end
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
    if (cosim) begin
      if (cosim_error == "" && elm_cosim_stat(0) == 0) fails++;
      if (cosim_error == "" && u_htif.exited && final_image_compare() != 0) fails++;
    end else if (u_snoop.agent_on && u_htif.exited && shadow_image_compare() != 0) fails++;
    if (u_snoop.agent_on) begin
      if (u_snoop.agent == null || !u_snoop.agent_loaded ||
          u_snoop.agent.num_writes + u_snoop.agent.num_reads + u_snoop.agent.num_polls == 0) begin
        $display("tb: +agent=1 given, but the second agent made no access");
        fails++;
      end
    end
    if (reset_armed && resets == 0) begin
      $display("tb: +reset_at=%0d given, but the program ended before the reset", reset_at);
      fails++;
    end
    u_htif.print_marks();
    if (u_lsu_chk.report() != 0) fails++;
    if (u_axi.dev_count_addr != '1) begin
      $display("read-sensitive device register %h: %0d reads", u_axi.dev_count_addr,
               u_axi.dev_count_reads);
    end
    if (powerup_runs != 0) begin
      $display("power-up starts: %0d of %0d", powerups + 1, powerup_runs + 1);
      if (powerups < powerup_runs) begin
        $display("tb: %0d of %0d power-up starts completed", powerups + 1, powerup_runs + 1);
        fails++;
      end
    end
    if (u_perf.race_report(retired) != 0) fails++;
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
    if (u_irq.random_permille != 0) begin
      $display("interrupt lines: %0d rises, %0d taken, %0d withdrawn; %0d time reads (%0d %s)",
               u_irq.num_rises, u_irq.num_taken, u_irq.num_withdrawn, time_reads,
               time_reads_halted, "older than the window across a safe-state halt");
      if (u_irq.num_taken == 0) begin
        $display("tb: +irq_random given, but the core took no interrupt from the lines");
        fails++;
      end
    end
    if (u_safety.random_max != 0) begin
      $display("safe state: %0d random requests, %0d granted", u_safety.num_requests,
               u_safety.num_grants);
      if (u_safety.num_grants == 0) begin
        $display("tb: +safe_state_random given, but no safe state was granted");
        fails++;
      end
    end
    $display("cycles: %0d", cycle);
    $display("retired: %0d (traps %0d)", retired, traps);
    $display("IPC: %0.3f", (cycle == 0) ? 0.0 : real'(retired) / real'(cycle));
    $display("loads checked: %0d", mem_sb.loads_checked);
    mem_sb.report();
    $display("AXI: %0d reads, %0d writes, %0d error responses", u_axi.num_reads, u_axi.num_writes,
             u_axi.num_errors);
    u_snoop.report();
    $display("Spike check: %s", verdict);
    $display("Co-simulation: %s", cosim ? cosim_verdict() : "off");
    if (cosim && elm_cosim_stat(2) != 0)
      $display("Co-simulation interrupts: %s", elm_cosim_irq_report());
    if (fails == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "test failed");
    end
  endfunction

endmodule : tb_elm_core
