// elm_core: top level of the Elmwood-CPU core.
//
// Function: a four-wide (Application) or two-wide (Management) out-of-order RV64GC hart. The units
// are connected here by name; the protocols between them are specified in doc/architecture.rst.
// Clocks: clk_i (core clock, 400 MHz) and clk_ref_i (safety reference clock, 100 MHz, unrelated).
// Resets: rst_ni and rst_ref_ni, active low, asserted asynchronously, released synchronously to
// their clock inside (elm_rst_sync).
// Handshakes: AXI4 (valid/ready per channel); snoop request and response valid/ready, one response
// per request in order; fault outputs are levels held until their acknowledge; safe state is
// requested by the safety manager and granted by the core once it waits for no AXI transaction;
// axi_open_ids_o lists the transactions still open then (abandoned ones).
module elm_core
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 master request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI4 master response channels
    parameter type snoop_req_t = elm_bus_pkg::elm_snoop_req_t,  // snoop request (from L2)
    parameter type snoop_rsp_t = elm_bus_pkg::elm_snoop_rsp_t  // snoop response (to L2)
) (
    // ---- Clocks and resets ----
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low, asynchronous
    input logic clk_ref_i,  // safety reference clock (commit watchdog)
    input logic rst_ref_ni,  // reference-clock reset, active low, asynchronous
    // ---- Static configuration ----
    input xlen_t hart_id_i,  // mhartid value
    input xlen_t boot_addr_i,  // reset PC
    // ---- AXI4 master ----
    output axi_req_t axi_req_o,  // AW, W, AR channels and B, R ready
    input axi_rsp_t axi_rsp_i,  // B, R channels and AW, W, AR ready
    // ---- Snoop channel from the cluster L2 ----
    input snoop_req_t snoop_req_i,  // snoop request and response ready
    output snoop_rsp_t snoop_rsp_o,  // request ready and snoop response
    // ---- Interrupts and time ----
    input logic irq_m_ext_i,  // machine external interrupt (level)
    input logic irq_m_timer_i,  // machine timer interrupt (level)
    input logic irq_m_soft_i,  // machine software interrupt (level)
    input logic irq_s_ext_i,  // supervisor external interrupt (level)
    input logic irq_s_timer_i,  // supervisor timer interrupt (level)
    input logic irq_s_soft_i,  // supervisor software interrupt (level)
    input xlen_t time_i,  // platform time (read through the time CSR)
    // ---- Fault reporting and safe state ----
    output logic fault_corrected_o,  // a corrected error was recorded (level until ack)
    input logic fault_corrected_ack_i,  // safety manager acknowledges fault_corrected_o
    output logic fault_uncorrected_o,  // an uncorrected, contained error was recorded
    input logic fault_uncorrected_ack_i,  // acknowledges fault_uncorrected_o
    output logic fault_fatal_o,  // a fatal error (the watchdog) was recorded
    input logic fault_fatal_ack_i,  // acknowledges fault_fatal_o
    input logic safe_state_req_i,  // safety manager requests the safe state
    output logic safe_state_grant_o,  // core halted, quiesced; open: only axi_open_ids_o
    output logic [elm_biu_pkg::BiuMaxIds-1:0] axi_open_ids_o,  // AXI IDs open on the master
    // ---- Retire trace ----
    output trace_t [Cfg.retire_width-1:0] trace_o  // one entry per retire slot; may be left open
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumFpuPorts = 2;  // FPU result ports (FMA pipe, other pipes)

  // Bus interface requester ports (arbitrated round-robin per channel).
  localparam int unsigned BiuPortDcRefill = 0;  // D-cache line refills
  localparam int unsigned BiuPortDcWb = 1;  // D-cache write-backs
  localparam int unsigned BiuPortDevice = 2;  // device (non-cacheable) loads and stores
  localparam int unsigned BiuPortIcache = 3;  // I-cache line refills
  localparam int unsigned NumBiuPorts = 4;

  // Array error ports of the safety unit.
  localparam int unsigned ErrPortIcache = 0;  // I-cache tag and data parity
  localparam int unsigned ErrPortDcache = 1;  // D-cache tag parity and data SECDED
  localparam int unsigned ErrPortL2tlb = 2;  // L2 TLB check code (recovered by re-walk)
  localparam int unsigned ErrPortIntPrf = 3;  // integer register-file parity
  localparam int unsigned ErrPortFpPrf = 4;  // FP register-file parity
  localparam int unsigned ErrPortItlb = 5;  // instruction micro-TLB check code
  localparam int unsigned ErrPortDtlb = 6;  // data micro-TLB check code
  localparam int unsigned ErrPortWalkCache = 7;  // walk cache check code
  localparam int unsigned NumErrPorts = 8;

  // Injection array IDs with a hook (elm_safety_pkg source IDs 0..15).
  localparam int unsigned InjIcTag = 32'(elm_safety_pkg::SrcIcTag);
  localparam int unsigned InjIcData = 32'(elm_safety_pkg::SrcIcData);
  localparam int unsigned InjDcTag = 32'(elm_safety_pkg::SrcDcTag);
  localparam int unsigned InjDcData = 32'(elm_safety_pkg::SrcDcData);
  localparam int unsigned InjItlb = 32'(elm_safety_pkg::SrcItlb);
  localparam int unsigned InjDtlb = 32'(elm_safety_pkg::SrcDtlb);
  localparam int unsigned InjL2tlb = 32'(elm_safety_pkg::SrcL2tlb);
  localparam int unsigned InjWalkCache = 32'(elm_safety_pkg::SrcWalkCache);

  // ---------------------------------------------------------------------------------------------
  // Resets: asynchronous assertion, release synchronized to each clock
  // ---------------------------------------------------------------------------------------------
  logic rst_core_n;  // core-clock reset
  logic rst_ref_n;  // reference-clock reset

  elm_rst_sync u_rst_sync_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  elm_rst_sync u_rst_sync_ref (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_ni),
      .rst_no(rst_ref_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Signals between units
  // ---------------------------------------------------------------------------------------------
  // Front end <-> I-cache
  icache_req_t ic_req;
  logic ic_ready;
  logic ic_kill;
  icache_rsp_t ic_rsp;
  logic [MaxWinParcels/2-1:0] ic_pmp_fault;  // per 4-byte granule of the window: PMP fails
  logic ic_invalidate;
  array_err_t ic_err;

  // Address translation: I-cache and LSU <-> MMU <-> D-cache walker port
  elm_mmu_pkg::tlb_lookup_req_t itlb_req;
  elm_mmu_pkg::tlb_lookup_rsp_t itlb_rsp;
  elm_mmu_pkg::tlb_status_t itlb_status;
  elm_mmu_pkg::tlb_lookup_req_t [NumAgus-1:0] dtlb_req;
  elm_mmu_pkg::tlb_lookup_rsp_t [NumAgus-1:0] dtlb_rsp;
  logic [NumAgus-1:0] dtlb_kill;
  elm_mmu_pkg::tlb_status_t dtlb_status;
  logic [NumAgus-1:0] dtlb_wait;  // a parked load waits for the data miss slot
  elm_mmu_pkg::ptw_req_t ptw_req;
  logic ptw_ready;
  elm_mmu_pkg::ptw_rsp_t ptw_rsp;
  elm_mmu_pkg::mmu_ctrl_t mmu_ctrl;
  logic mmu_flush;
  elm_mmu_pkg::sfence_req_t sfence;
  array_err_t mmu_err;  // L2 TLB
  array_err_t itlb_err;
  array_err_t dtlb_err;
  array_err_t wc_err;
  elm_mmu_prot_pkg::mmu_inj_t [elm_mmu_prot_pkg::NumMmuArrays-1:0] mmu_inj;
  logic [elm_mmu_prot_pkg::NumMmuArrays-1:0] mmu_inj_fire;
  logic mmu_busy;
  logic ptw_lock_valid;  // A/D update holds a line
  elm_mem_pkg::paddr_t ptw_lock_line;

  // Front end -> decode -> rename
  logic fetch_valid;
  logic fetch_ready;
  fetch_slot_t [FetchWidth-1:0] fetch_slots;
  logic [DecodeWidth-1:0] dec_valid;
  uop_t [DecodeWidth-1:0] dec_uops;
  logic dec_ready;

  // Dispatch (rename -> commit, issue, LSU) and the resources it consumes
  logic [DecodeWidth-1:0] dis_valid;
  uop_t [DecodeWidth-1:0] dis_uops;
  rob_idx_t rob_tail;
  logic [RobIdxWidth:0] rob_free;
  logic [4:0] int_iq_free;
  logic [4:0] mem_iq_free;
  logic [4:0] fp_iq_free;
  lq_idx_t lq_tail;
  sq_idx_t sq_tail;
  logic [LqIdxWidth:0] lq_free;
  logic [SqIdxWidth:0] sq_free;

  // Issue -> execution units
  issue_t [NumAlus-1:0] alu_issue;
  issue_t [NumAgus-1:0] mem_issue;
  logic [NumAgus-1:0] agu_ready;
  issue_t [1:0] fp_issue;
  fpu_ready_t fpu_ready;

  // Issue <-> safety unit: register-file parity events and injection (0 integer, 1 FP)
  logic [1:0] rf_inj_arm;
  preg_t [1:0] rf_inj_preg;
  logic [15:0] rf_inj_bit0;  // {FP, integer}
  logic [1:0] rf_inj_double;
  logic [15:0] rf_inj_bit1;
  logic [1:0] rf_inj_fire;
  array_err_t [1:0] rf_err;
  logic [1:0] rf_err_trap;
  br_mask_t [1:0] rf_err_mask;

  // Divider state (exec -> issue)
  logic div_busy;
  logic div_wb_req;
  logic muldiv_stall;

  // Results, wakeups and completions
  prf_write_t [NumAlus-1:0] int_wr;
  prf_write_t muldiv_wr;
  wakeup_t muldiv_wakeup;
  complete_t [NumAlus-1:0] int_cpl;
  load_result_t [NumAgus-1:0] ld_res;
  wakeup_t [NumAgus-1:0] ld_wakeup;
  wakeup_t [NumAgus-1:0] ld_cancel;
  complete_t [NumAgus-1:0] mem_cpl;
  fpu_result_t [NumFpuPorts-1:0] fpu_res;
  wakeup_t [NumFpuPorts-1:0] fpu_wakeup;
  wakeup_t fma_wakeup;

  // Branch resolution and redirects
  br_update_t br_update;
  redirect_t br_redirect;
  bp_update_t bp_update;
  redirect_t commit_redirect;
  logic rob_head_valid;  // ROB not empty
  bp_meta_t rob_head_bp_meta;  // predictor state recorded with the ROB head
  logic flush;

  // Load-store unit <-> walker port <-> D-cache
  elm_mem_pkg::dc_req_t [NumAgus-1:0] dc_req;
  logic [NumAgus-1:0][elm_mem_pkg::TagWidth-1:0] dc_ppn;
  logic [NumAgus-1:0][elm_mem_pkg::TagWidth-1:0] dcp_ppn;
  logic [NumAgus-1:0] dc_kill;
  elm_mem_pkg::dc_rsp_t [NumAgus-1:0] dc_rsp;
  elm_mem_pkg::dc_req_t [NumAgus-1:0] dcp_req;
  logic [NumAgus-1:0] dcp_kill;
  elm_mem_pkg::dc_rsp_t [NumAgus-1:0] dcp_rsp;
  elm_mem_pkg::dc_status_t dc_status;
  elm_mem_pkg::dc_dev_req_t dev_req;
  logic dev_ready;
  elm_mem_pkg::dc_dev_rsp_t dev_rsp;
  elm_safety_pkg::err_event_t dc_err;
  elm_mem_pkg::dc_snoop_inv_t dc_snoop_inv_from_dc;
  logic dc_amo_window;  // LSU head sequencer: an AMO asks for its read-write window
  logic dc_amo_window_gnt;  // D-cache: the window is open, snoops wait
  logic lsu_walker_hold;  // LSU head sequencer: an LR, SC or AMO owns the pipes
  logic ptw_lock_gnt;  // D-cache: the walker port may take its A/D lock (no snoop open)
  elm_safety_pkg::inj_req_t dc_inj_tag;
  elm_safety_pkg::inj_req_t dc_inj_data;
  logic dc_inj_tag_fire;
  logic dc_inj_data_fire;

  // Commit
  retire_map_t [RetireWidth-1:0] retire_map;
  commit_lsu_t commit_lsu;
  logic sq_drained;
  logic dc_clean;  // FENCE.I waits at the head
  logic dc_clean_req;  // LSU: write back dirty lines
  logic dc_clean_done;  // D-cache: no dirty line left
  logic dcp_clean_req;  // walker port: sweep may start
  csr_req_t csr_req;
  csr_rsp_t csr_rsp;
  sfence_ops_t sfence_ops;  // SFENCE.VMA rs1, rs2 values
  rm_e frm;
  logic fp_enabled;
  logic bus_err_irq;
  logic [elm_commit_pkg::NumHpmExtEvents-1:0] hpm_event;  // performance event pulses

  // Bus interface ports
  axi_req_t [NumBiuPorts-1:0] biu_req;
  axi_rsp_t [NumBiuPorts-1:0] biu_rsp;
  logic biu_idle;
  elm_biu_pkg::biu_timeout_t biu_timeout;
  logic [NumBiuPorts-1:0] biu_b_err;
  elm_bus_pkg::axi_addr_t biu_b_err_addr;

  // Safety unit
  logic core_halt;
  logic bus_quiesce;
  logic [15:0] bus_timeout;
  csr_req_t safe_csr_req;
  elm_safety_pkg::safety_csr_t safe_csr_view;
  logic hw_err_valid;
  xlen_t hw_err_tval;
  logic hw_err_ack;
  logic wfi_wait;
  logic ic_inj_tag_fire;
  logic ic_inj_data_fire;
  logic ic_inj_tag_arm;
  logic ic_inj_data_arm;
  logic [7:0] ic_inj_bit0;
  logic ic_inj_double;
  logic [7:0] ic_inj_bit1;
  icache_req_t ic_req_gated;
  logic ic_ready_gated;

  // ---------------------------------------------------------------------------------------------
  // Front end and L1 instruction cache
  // ---------------------------------------------------------------------------------------------
  elm_frontend #(
      .Cfg(Cfg)
  ) u_frontend (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .boot_addr_i(boot_addr_i),
      .ic_req_o(ic_req),
      .ic_ready_i(ic_ready_gated),
      .ic_kill_o(ic_kill),
      .ic_rsp_i(ic_rsp),
      .ic_pmp_fault_i(ic_pmp_fault),
      .fetch_valid_o(fetch_valid),
      .fetch_ready_i(fetch_ready),
      .fetch_slots_o(fetch_slots),
      .br_redirect_i(br_redirect),
      .commit_redirect_i(commit_redirect),
      .bp_update_i(bp_update),
      .br_update_i(br_update),
      .rob_head_valid_i(rob_head_valid),
      .rob_head_bp_meta_i(rob_head_bp_meta)
  );

  // Safe state: no new fetch while the core is halted (request and ready both held low, so the
  // front end sees a busy cache and retries).
  always_comb begin : fetch_halt
    ic_req_gated = ic_req;
    ic_req_gated.valid = ic_req.valid && !core_halt;
    ic_ready_gated = ic_ready && !core_halt;
  end

  elm_icache #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_icache (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .req_i(ic_req_gated),
      .ready_o(ic_ready),
      .kill_i(ic_kill),
      .rsp_o(ic_rsp),
      .rsp_pmp_fault_o(ic_pmp_fault),
      .tlb_req_o(itlb_req),
      .tlb_rsp_i(itlb_rsp),
      .mmu_ctrl_i(mmu_ctrl),
      .invalidate_i(ic_invalidate),
      .axi_req_o(biu_req[BiuPortIcache]),
      .axi_rsp_i(biu_rsp[BiuPortIcache]),
      .err_o(ic_err),
      .inj_tag_arm_i(ic_inj_tag_arm),
      .inj_data_arm_i(ic_inj_data_arm),
      .inj_bit0_i(ic_inj_bit0),
      .inj_double_i(ic_inj_double),
      .inj_bit1_i(ic_inj_bit1),
      .inj_tag_fire_o(ic_inj_tag_fire),
      .inj_data_fire_o(ic_inj_data_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Decode and rename
  // ---------------------------------------------------------------------------------------------
  elm_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_slots_i(fetch_slots),
      .dec_valid_o(dec_valid),
      .dec_uops_o(dec_uops),
      .dec_ready_i(dec_ready),
      .flush_i(flush | br_redirect.valid),
      .fp_enabled_i(fp_enabled)
  );

  elm_rename #(
      .Cfg(Cfg)
  ) u_rename (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .dec_valid_i(dec_valid),
      .dec_uops_i(dec_uops),
      .dec_ready_o(dec_ready),
      .dis_valid_o(dis_valid),
      .dis_uops_o(dis_uops),
      .rob_tail_i(rob_tail),
      .rob_free_i(rob_free),
      .int_iq_free_i(int_iq_free),
      .mem_iq_free_i(mem_iq_free),
      .fp_iq_free_i(fp_iq_free),
      .lq_tail_i(lq_tail),
      .sq_tail_i(sq_tail),
      .lq_free_i(lq_free),
      .sq_free_i(sq_free),
      .br_update_i(br_update),
      .retire_i(retire_map),
      .flush_i(flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue queues, register files and integer execution
  // ---------------------------------------------------------------------------------------------
  elm_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .dis_valid_i    (dis_valid),
      .dis_uops_i     (dis_uops),
      .int_iq_free_o  (int_iq_free),
      .mem_iq_free_o  (mem_iq_free),
      .fp_iq_free_o   (fp_iq_free),
      .alu_issue_o    (alu_issue),
      .mem_issue_o    (mem_issue),
      .agu_ready_i    (agu_ready),
      .fp_issue_o     (fp_issue),
      .fpu_ready_i    (fpu_ready),
      .int_wr_i       (int_wr),
      .muldiv_wr_i    (muldiv_wr),
      .muldiv_wakeup_i(muldiv_wakeup),
      .muldiv_stall_i (muldiv_stall),
      .ld_res_i       (ld_res),
      .ld_wakeup_i    (ld_wakeup),
      .ld_cancel_i    (ld_cancel),
      .fpu_res_i      (fpu_res),
      .fpu_wakeup_i   (fpu_wakeup),
      .fma_wakeup_i   (fma_wakeup),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .commit_i       (commit_lsu),
      .frm_i          (frm),
      .div_busy_i     (div_busy),
      .div_wb_req_i   (div_wb_req),
      .rf_inj_arm_i   (rf_inj_arm),
      .rf_inj_preg_i  (rf_inj_preg),
      .rf_inj_bit0_i  (rf_inj_bit0),
      .rf_inj_double_i(rf_inj_double),
      .rf_inj_bit1_i  (rf_inj_bit1),
      .rf_inj_fire_o  (rf_inj_fire),
      .rf_err_o       (rf_err),
      .rf_err_trap_o  (rf_err_trap),
      .rf_err_mask_o  (rf_err_mask)
  );

  elm_exec #(
      .Cfg(Cfg)
  ) u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .alu_issue_i    (alu_issue),
      .int_wr_o       (int_wr),
      .muldiv_wr_o    (muldiv_wr),
      .muldiv_wakeup_o(muldiv_wakeup),
      .muldiv_stall_o (muldiv_stall),
      .int_cpl_o      (int_cpl),
      .br_update_o    (br_update),
      .br_redirect_o  (br_redirect),
      .bp_update_o    (bp_update),
      .csr_req_o      (csr_req),
      .sfence_ops_o   (sfence_ops),
      .csr_rsp_i      (csr_rsp),
      .flush_i        (flush),
      .div_busy_o     (div_busy),
      .div_wb_req_o   (div_wb_req)
  );

  // ---------------------------------------------------------------------------------------------
  // Floating-point unit
  // ---------------------------------------------------------------------------------------------
  elm_fpu #(
      .Cfg(Cfg)
  ) u_fpu (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .issue_i(fp_issue),
      .ready_o(fpu_ready),
      .res_o(fpu_res),
      .wakeup_o(fpu_wakeup),
      .fma_wakeup_o(fma_wakeup),
      .br_update_i(br_update),
      .flush_i(flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Load-store unit and L1 data cache
  // ---------------------------------------------------------------------------------------------
  elm_mem_pkg::dc_snoop_inv_t dc_snoop_inv;  // line invalidated by a snoop (to the LSU)
  logic lsu_ev_viol;  // LSU: ordering violation mark sent
  logic lsu_ev_snoop;  // LSU: loads marked for refetch by a line invalidation

  elm_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .dis_valid_i    (dis_valid),
      .dis_uops_i     (dis_uops),
      .lq_tail_o      (lq_tail),
      .sq_tail_o      (sq_tail),
      .lq_free_o      (lq_free),
      .sq_free_o      (sq_free),
      .mem_issue_i    (mem_issue),
      .agu_ready_o    (agu_ready),
      .ld_res_o       (ld_res),
      .ld_wakeup_o    (ld_wakeup),
      .ld_cancel_o    (ld_cancel),
      .mem_cpl_o      (mem_cpl),
      .br_update_i    (br_update),
      .flush_i        (flush),
      .commit_i       (commit_lsu),
      .clean_req_i    (dc_clean),
      .sq_drained_o   (sq_drained),
      .dtlb_req_o     (dtlb_req),
      .dtlb_kill_o    (dtlb_kill),
      .dtlb_rsp_i     (dtlb_rsp),
      .dtlb_status_i  (dtlb_status),
      .dtlb_wait_o    (dtlb_wait),
      .dc_req_o       (dc_req),
      .dc_ppn_o       (dc_ppn),
      .dc_kill_o      (dc_kill),
      .dc_rsp_i       (dc_rsp),
      .dc_status_i    (dc_status),
      .dc_clean_req_o (dc_clean_req),
      .dc_clean_done_i(dc_clean_done),
      .amo_win_req_o  (dc_amo_window),
      .amo_win_gnt_i  (dc_amo_window_gnt),
      .walker_hold_o  (lsu_walker_hold),
      .dev_req_o      (dev_req),
      .dev_ready_i    (dev_ready),
      .dev_rsp_i      (dev_rsp),
      .snoop_inv_i    (dc_snoop_inv),
      .ad_lock_valid_i(ptw_lock_valid),
      .ad_lock_line_i (ptw_lock_line),
      .ev_viol_o      (lsu_ev_viol),
      .ev_snoop_o     (lsu_ev_snoop)
  );

  // Line invalidations by snoops, from the D-cache to the LSU's load-load ordering search.
  assign dc_snoop_inv = dc_snoop_inv_from_dc;
  // LSU event pulses for the test report (ordering violations, load-load refetches on snoops).
  logic unused_lsu_ev;
  assign unused_lsu_ev = ^{lsu_ev_viol, lsu_ev_snoop};

  // Walker port: page-table reads in the idle lookup slots of the last address pipe.
  elm_dcache_ptw #(
      .Cfg(Cfg)
  ) u_dcache_ptw (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .ptw_req_i(ptw_req),
      .ptw_ready_o(ptw_ready),
      .ptw_rsp_o(ptw_rsp),
      .hold_i(dc_clean || lsu_walker_hold),
      .clean_req_i(dc_clean_req),
      .clean_req_o(dcp_clean_req),
      .lock_gnt_i(ptw_lock_gnt),
      .lock_valid_o(ptw_lock_valid),
      .lock_line_o(ptw_lock_line),
      .lsu_req_i(dc_req),
      .lsu_ppn_i(dc_ppn),
      .lsu_kill_i(dc_kill),
      .lsu_rsp_o(dc_rsp),
      .dc_req_o(dcp_req),
      .dc_ppn_o(dcp_ppn),
      .dc_kill_o(dcp_kill),
      .dc_rsp_i(dcp_rsp),
      .dc_status_i(dc_status)
  );

  // An exception on the retire trace (not an interrupt): the D-cache drops its clean poisoned
  // lines, so the access retried after the trap refetches a line whose refill failed.
  logic exc_taken;
  always_comb begin : exc_taken_reduce
    exc_taken = 1'b0;
    for (int unsigned s = 0; s < Cfg.retire_width; s++) begin
      exc_taken |= trace_o[s].valid & trace_o[s].trap & ~trace_o[s].intr;
    end
  end

  elm_dcache #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .snoop_req_t(snoop_req_t),
      .snoop_rsp_t(snoop_rsp_t)
  ) u_dcache (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .dc_req_i(dcp_req),
      .dc_ppn_i(dcp_ppn),
      .dc_kill_i(dcp_kill),
      .dc_rsp_o(dcp_rsp),
      .dc_status_o(dc_status),
      .clean_req_i(dcp_clean_req),
      .clean_done_o(dc_clean_done),
      .dev_req_i(dev_req),
      .dev_ready_o(dev_ready),
      .dev_rsp_o(dev_rsp),
      .refill_axi_req_o(biu_req[BiuPortDcRefill]),
      .refill_axi_rsp_i(biu_rsp[BiuPortDcRefill]),
      .wb_axi_req_o(biu_req[BiuPortDcWb]),
      .wb_axi_rsp_i(biu_rsp[BiuPortDcWb]),
      .dev_axi_req_o(biu_req[BiuPortDevice]),
      .dev_axi_rsp_i(biu_rsp[BiuPortDevice]),
      .amo_window_i(dc_amo_window),
      .amo_window_gnt_o(dc_amo_window_gnt),
      .ptw_lock_valid_i(ptw_lock_valid),
      .ptw_lock_gnt_o(ptw_lock_gnt),
      .snoop_inv_o(dc_snoop_inv_from_dc),
      .snoop_req_i(snoop_req_i),
      .snoop_rsp_o(snoop_rsp_o),
      .bus_err_irq_o(bus_err_irq),
      .trap_i(exc_taken),
      .err_o(dc_err),
      .inj_tag_i(dc_inj_tag),
      .inj_data_i(dc_inj_data),
      .inj_tag_fire_o(dc_inj_tag_fire),
      .inj_data_fire_o(dc_inj_data_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Reorder buffer, commit, traps and CSRs
  // ---------------------------------------------------------------------------------------------
  elm_commit #(
      .Cfg(Cfg)
  ) u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .hart_id_i(hart_id_i),
      .dis_valid_i(dis_valid),
      .dis_uops_i(dis_uops),
      .rob_tail_o(rob_tail),
      .rob_free_o(rob_free),
      .int_cpl_i(int_cpl),
      .mem_cpl_i(mem_cpl),
      .fpu_res_i(fpu_res),
      .br_update_i(br_update),
      .csr_req_i(csr_req),
      .sfence_ops_i(sfence_ops),
      .csr_rsp_o(csr_rsp),
      .safe_csr_req_o(safe_csr_req),
      .safe_csr_view_i(safe_csr_view),
      .hw_err_i(hw_err_valid),
      .hw_err_tval_i(hw_err_tval),
      .hw_err_ack_o(hw_err_ack),
      .halt_i(core_halt),
      .wfi_o(wfi_wait),
      .retire_o(retire_map),
      .lsu_o(commit_lsu),
      .sq_drained_i(sq_drained),
      .dc_clean_o(dc_clean),
      .dev_start_i(dev_req.valid && dev_ready),
      .flush_o(flush),
      .redirect_o(commit_redirect),
      .ic_invalidate_o(ic_invalidate),
      .head_valid_o(rob_head_valid),
      .head_bp_meta_o(rob_head_bp_meta),
      .mmu_ctrl_o(mmu_ctrl),
      .mmu_flush_o(mmu_flush),
      .sfence_o(sfence),
      .frm_o(frm),
      .fp_enabled_o(fp_enabled),
      .irq_m_ext_i(irq_m_ext_i),
      .irq_m_timer_i(irq_m_timer_i),
      .irq_m_soft_i(irq_m_soft_i),
      .irq_s_ext_i(irq_s_ext_i),
      .irq_s_timer_i(irq_s_timer_i),
      .irq_s_soft_i(irq_s_soft_i),
      .bus_err_irq_i(bus_err_irq),
      .time_i(time_i),
      .hpm_event_i(hpm_event),
      .trace_o(trace_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Memory management unit: micro-TLBs, L2 TLB, walk cache, walkers, PMP
  // ---------------------------------------------------------------------------------------------
  elm_mmu #(
      .Cfg(Cfg)
  ) u_mmu (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .ctrl_i(mmu_ctrl),
      .flush_i(mmu_flush),
      .sfence_i(sfence),
      .if_req_i(itlb_req),
      .if_kill_i(ic_kill),
      .if_rsp_o(itlb_rsp),
      .if_status_o(itlb_status),
      .ls_req_i(dtlb_req),
      .ls_kill_i(dtlb_kill),
      .ls_rsp_o(dtlb_rsp),
      .ls_status_o(dtlb_status),
      .ls_wait_i(dtlb_wait),
      .ptw_req_o(ptw_req),
      .ptw_ready_i(ptw_ready),
      .ptw_rsp_i(ptw_rsp),
      .inj_i(mmu_inj),
      .inj_fire_o(mmu_inj_fire),
      .err_o(mmu_err),
      .itlb_err_o(itlb_err),
      .dtlb_err_o(dtlb_err),
      .wc_err_o(wc_err),
      .busy_o(mmu_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Bus interface: one AXI4 master shared by the caches and the device path
  // ---------------------------------------------------------------------------------------------
  // AxPROT (doc/units/biu.rst): instruction bit for I-cache refills; device accesses take the
  // privilege of the instruction at the ROB head (MPRV applied), cache-line transfers are
  // privileged.
  localparam logic [NumBiuPorts-1:0] BiuInstrPorts = NumBiuPorts'(1) << BiuPortIcache;
  localparam logic [NumBiuPorts-1:0] BiuPrivPorts = NumBiuPorts'(1) << BiuPortDevice;
  logic biu_dev_priv;

  assign biu_dev_priv = (elm_mmu_pkg::eff_priv(mmu_ctrl, 1'b0) != elm_pkg::PrivU);

  elm_biu #(
      .Cfg(Cfg),
      .NumPorts(NumBiuPorts),
      .InstrPorts(BiuInstrPorts),
      .PrivPorts(BiuPrivPorts),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_biu (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .port_req_i(biu_req),
      .port_rsp_o(biu_rsp),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .timeout_i(bus_timeout),
      .timeout_o(biu_timeout),
      .quiesce_i(bus_quiesce),
      .priv_i(biu_dev_priv),
      .b_err_o(biu_b_err),
      .b_err_addr_o(biu_b_err_addr),
      .idle_o(biu_idle),
      .open_ids_o(axi_open_ids_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Safety unit: error records, fault outputs, injection, watchdog, safe state
  // ---------------------------------------------------------------------------------------------
  // ---------------------------------------------------------------------------------------------
  // Performance events for the mhpmcounters (elm_commit_pkg::hpm_event_e), from unit signals
  // ---------------------------------------------------------------------------------------------
  always_comb begin : perf_events
    logic utlb_miss;
    logic lsu_refetch;
    logic ld_replay;
    utlb_miss   = itlb_rsp.valid && (itlb_rsp.status == elm_mmu_pkg::TlbMiss);
    lsu_refetch = 1'b0;
    ld_replay   = 1'b0;
    for (int p = 0; p < NumAgus; p++) begin
      utlb_miss = utlb_miss || (dtlb_rsp[p].valid && (dtlb_rsp[p].status == elm_mmu_pkg::TlbMiss));
      lsu_refetch = lsu_refetch || (mem_cpl[p].valid && mem_cpl[p].refetch);
      ld_replay = ld_replay || ld_cancel[p].valid;
    end
    hpm_event = '0;
    hpm_event[elm_commit_pkg::HpmIcMiss] = biu_req[BiuPortIcache].ar_valid
                                                && biu_rsp[BiuPortIcache].ar_ready;
    hpm_event[elm_commit_pkg::HpmDcMiss] = biu_req[BiuPortDcRefill].ar_valid
                                                && biu_rsp[BiuPortDcRefill].ar_ready;
    hpm_event[elm_commit_pkg::HpmCondMispred] = bp_update.valid && bp_update.mispredict
                                                && (bp_update.cf_kind == CfCond);
    hpm_event[elm_commit_pkg::HpmJumpMispred] = bp_update.valid && bp_update.mispredict
                                                && (bp_update.cf_kind != CfCond);
    hpm_event[elm_commit_pkg::HpmUtlbMiss] = utlb_miss;
    hpm_event[elm_commit_pkg::HpmPtwAccess] = ptw_req.valid && ptw_ready;
    hpm_event[elm_commit_pkg::HpmLsuRefetch] = lsu_refetch;
    hpm_event[elm_commit_pkg::HpmRenameStall] = dec_valid[0] && !dec_ready;
    hpm_event[elm_commit_pkg::HpmIqFull] = (int_iq_free == '0) || (mem_iq_free == '0)
                                                || (fp_iq_free == '0);
    hpm_event[elm_commit_pkg::HpmLoadReplay] = ld_replay;
  end

  elm_safety_pkg::err_event_t [NumErrPorts-1:0] arr_err;
  br_mask_t [NumErrPorts-1:0] err_br_mask;  // the reader's branch mask of a register-file event
  elm_safety_pkg::rf_inj_req_t [elm_safety_pkg::NumRfInj-1:0] rf_inj;
  elm_safety_pkg::inj_req_t [15:0] inj;
  logic [15:0] inj_fire;
  elm_safety_pkg::hw_err_req_t hw_err_req;
  logic retire_any;

  // The I-cache reports both of its arrays on one port: syndrome[4] names the tag. Its parity
  // errors are always recovered by refetch (corrected). The D-cache builds its events itself:
  // the array, uncontained (a double-bit word written back) and trap (dirty data lost with no
  // instruction of its own to trap on; a load that reads a double-bit word traps on its own).
  elm_safety_pkg::err_src_e ic_err_src;

  assign ic_err_src = ic_err.syndrome[4] ? elm_safety_pkg::SrcIcTag : elm_safety_pkg::SrcIcData;

  // The requesters retry a micro-TLB miss without watching the miss-slot levels (the I-cache
  // answers hit = 0 and is asked again; the LSU refetches from the ROB head); busy is for
  // the safety unit's quiescence check. The line held by a walker's A/D update is for the
  // D-cache's snoop logic, which is not built yet (doc/units/mmu.rst).
  /* verilator lint_off UNUSEDSIGNAL */  // doc/known_issues.rst
  logic unused_mmu_status;
  assign unused_mmu_status = ^{itlb_status, mmu_busy};
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : error_ports
    arr_err = '0;
    arr_err[ErrPortIcache].err = ic_err;
    arr_err[ErrPortIcache].src = ic_err_src;
    arr_err[ErrPortIcache].uncontained = 1'b0;
    arr_err[ErrPortIcache].trap = 1'b0;
    // A double-bit word found as a dirty line is written back (the D-cache's uncontained
    // event) is an error in dirty data: uncorrected, with the precise exception at the ROB head
    // (doc/units/safety.rst, "The 16-cycle bound per path").
    arr_err[ErrPortDcache] = dc_err;
    arr_err[ErrPortDcache].uncontained = 1'b0;
    arr_err[ErrPortDcache].trap = dc_err.trap || dc_err.uncontained;
    arr_err[ErrPortL2tlb].err = mmu_err;
    arr_err[ErrPortL2tlb].src = elm_safety_pkg::SrcL2tlb;
    arr_err[ErrPortL2tlb].uncontained = 1'b0;
    arr_err[ErrPortL2tlb].trap = 1'b0;
    // Micro-TLBs and walk cache: clean copies, every error is recovered by translating again.
    arr_err[ErrPortItlb].err = itlb_err;
    arr_err[ErrPortItlb].src = elm_safety_pkg::SrcItlb;
    arr_err[ErrPortItlb].uncontained = 1'b0;
    arr_err[ErrPortItlb].trap = 1'b0;
    arr_err[ErrPortDtlb].err = dtlb_err;
    arr_err[ErrPortDtlb].src = elm_safety_pkg::SrcDtlb;
    arr_err[ErrPortDtlb].uncontained = 1'b0;
    arr_err[ErrPortDtlb].trap = 1'b0;
    arr_err[ErrPortWalkCache].err = wc_err;
    arr_err[ErrPortWalkCache].src = elm_safety_pkg::SrcWalkCache;
    arr_err[ErrPortWalkCache].uncontained = 1'b0;
    arr_err[ErrPortWalkCache].trap = 1'b0;
    // Register files: a parity error is uncorrectable and contained; an integer-queue reader
    // completes with the exception itself, a memory or FPU reader needs the head trap.
    arr_err[ErrPortIntPrf].err = rf_err[0];
    arr_err[ErrPortIntPrf].src = elm_safety_pkg::SrcIntPrf;
    arr_err[ErrPortIntPrf].uncontained = 1'b0;
    arr_err[ErrPortIntPrf].trap = rf_err_trap[0];
    arr_err[ErrPortFpPrf].err = rf_err[1];
    arr_err[ErrPortFpPrf].src = elm_safety_pkg::SrcFpPrf;
    arr_err[ErrPortFpPrf].uncontained = 1'b0;
    arr_err[ErrPortFpPrf].trap = rf_err_trap[1];
  end

  // A register-file event's request follows its reader (squashed by a mispredict); the events of
  // the other ports belong to no micro-op.
  always_comb begin : error_port_masks
    err_br_mask = '0;
    err_br_mask[ErrPortIntPrf] = rf_err_mask[0];
    err_br_mask[ErrPortFpPrf] = rf_err_mask[1];
  end

  // Register-file injection requests of the safety unit (msafeinjx, msafeinjf).
  always_comb begin : rf_injection
    for (int f = 0; f < elm_safety_pkg::NumRfInj; f++) begin
      // A register number past the file's numbering never fires (no aliasing by truncation).
      rf_inj_arm[f]    = rf_inj[f].arm && ((rf_inj[f].preg >> PregWidth) == '0);
      rf_inj_preg[f]   = preg_t'(rf_inj[f].preg);
      rf_inj_bit0[8*f+:8]   = rf_inj[f].bit0;
      rf_inj_double[f] = rf_inj[f].double_flip;
      rf_inj_bit1[8*f+:8]   = rf_inj[f].bit1;
    end
  end

  // Injection hooks of the I-cache: one arm per array, the bit fields shared (the unit copies
  // them into every request).
  always_comb begin : injection_hooks
    ic_inj_tag_arm = inj[InjIcTag].arm;
    ic_inj_data_arm = inj[InjIcData].arm;
    ic_inj_bit0 = inj[InjIcData].bit0;
    ic_inj_double = inj[InjIcData].double_flip;
    ic_inj_bit1 = inj[InjIcData].bit1;
    dc_inj_tag = inj[InjDcTag];
    dc_inj_data = inj[InjDcData];
  end

  // Injection requests of the MMU arrays (IDs 4-7), field by field (the MMU's own struct).
  always_comb begin : mmu_injection
    mmu_inj = '0;
    mmu_inj[elm_mmu_prot_pkg::MmuArrItlb] = '{
        arm: inj[InjItlb].arm,
        bit0: inj[InjItlb].bit0,
        double_flip: inj[InjItlb].double_flip,
        bit1: inj[InjItlb].bit1
    };
    mmu_inj[elm_mmu_prot_pkg::MmuArrDtlb] = '{
        arm: inj[InjDtlb].arm,
        bit0: inj[InjDtlb].bit0,
        double_flip: inj[InjDtlb].double_flip,
        bit1: inj[InjDtlb].bit1
    };
    mmu_inj[elm_mmu_prot_pkg::MmuArrL2tlb] = '{
        arm: inj[InjL2tlb].arm,
        bit0: inj[InjL2tlb].bit0,
        double_flip: inj[InjL2tlb].double_flip,
        bit1: inj[InjL2tlb].bit1
    };
    mmu_inj[elm_mmu_prot_pkg::MmuArrWc] = '{
        arm: inj[InjWalkCache].arm,
        bit0: inj[InjWalkCache].bit0,
        double_flip: inj[InjWalkCache].double_flip,
        bit1: inj[InjWalkCache].bit1
    };
  end

  always_comb begin : injection_fire
    inj_fire = '0;
    inj_fire[InjIcTag] = ic_inj_tag_fire;
    inj_fire[InjIcData] = ic_inj_data_fire;
    inj_fire[InjDcTag] = dc_inj_tag_fire;
    inj_fire[InjDcData] = dc_inj_data_fire;
    inj_fire[InjItlb] = mmu_inj_fire[elm_mmu_prot_pkg::MmuArrItlb];
    inj_fire[InjDtlb] = mmu_inj_fire[elm_mmu_prot_pkg::MmuArrDtlb];
    inj_fire[InjL2tlb] = mmu_inj_fire[elm_mmu_prot_pkg::MmuArrL2tlb];
    inj_fire[InjWalkCache] = mmu_inj_fire[elm_mmu_prot_pkg::MmuArrWc];
  end

  always_comb begin : retire_heartbeat
    retire_any = 1'b0;
    for (int k = 0; k < RetireWidth; k++) begin
      retire_any = retire_any || retire_map[k].valid;
    end
  end

  elm_safety #(
      .Cfg(Cfg),
      .NumErrPorts(NumErrPorts),
      .csr_req_t(csr_req_t)
  ) u_safety (
      .clk_i(clk_i),
      .rst_ni(rst_core_n),
      .clk_ref_i(clk_ref_i),
      .rst_ref_ni(rst_ref_n),
      .csr_req_i(safe_csr_req),
      .csr_view_o(safe_csr_view),
      .arr_err_i(arr_err),
      .err_br_mask_i(err_br_mask),
      .bus_timeout_i(biu_timeout),
      .wb_err_i(biu_b_err[BiuPortDcWb]),
      .wb_err_addr_i(biu_b_err_addr),
      .bus_timeout_o(bus_timeout),
      .bus_quiesce_o(bus_quiesce),
      .bus_idle_i(biu_idle),
      .inj_o(inj),
      .inj_fire_i(inj_fire),
      .rf_inj_o(rf_inj),
      .rf_inj_fire_i(rf_inj_fire),
      .retire_i(retire_any),
      .wfi_i(wfi_wait),
      .hw_err_req_o(hw_err_req),
      .hw_err_ack_i(hw_err_ack),
      .flush_i(flush),
      .br_update_i(br_update),
      .core_halt_o(core_halt),
      .fault_corrected_o(fault_corrected_o),
      .fault_corrected_ack_i(fault_corrected_ack_i),
      .fault_uncorrected_o(fault_uncorrected_o),
      .fault_uncorrected_ack_i(fault_uncorrected_ack_i),
      .fault_fatal_o(fault_fatal_o),
      .fault_fatal_ack_i(fault_fatal_ack_i),
      .safe_state_req_i(safe_state_req_i),
      .safe_state_grant_o(safe_state_grant_o)
  );

  assign hw_err_valid = hw_err_req.valid;
  assign hw_err_tval  = hw_err_req.tval;

  // Injection requests of arrays without a hook (D-cache, TLBs, register files, ROB) and the
  // B errors of the ports other than the write-back port (the D-cache reports device-store
  // errors itself, the read ports never receive a B).
  /* verilator lint_off UNUSEDSIGNAL */  // hooks not built in those arrays (doc/units/safety.rst)
  logic unused_inj;
  assign unused_inj = ^{inj, biu_b_err};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CfgError = elm_cfg_pkg::cfg_error(Cfg);

  if (CfgError != 0) begin : gen_cfg_check
    $fatal(1, "elm_core: configuration rule %0d of elm_cfg_pkg::cfg_error is broken", CfgError);
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_dc_wb_err_trapped :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
    (dc_err.err.valid && dc_err.uncontained)
    |-> (arr_err[ErrPortDcache].trap && !arr_err[ErrPortDcache].uncontained))
  else $error("elm_core: a write-back double-bit error is not given as a trapping event");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_core
