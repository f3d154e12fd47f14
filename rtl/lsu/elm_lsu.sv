// elm_lsu: load-store unit: Cfg.num_agus address pipes (AG, DC1, DC2), load queue
// (elm_lsu_lq), store queue (elm_lsu_sq), store-to-load forwarding with partial overlap,
// ordering-violation marks, store-set prediction (elm_lsu_ssp), load-load ordering on line
// invalidations, FENCE, device-access sequencing and the in-order store drain.
// Function: memory micro-ops from the issue unit (or, in empty slots of the last pipe, load
//   replays and store drains) compute their address and look up the data micro-TLB and the
//   D-cache arrays (dc_req_o, page offset only) in AG; in DC1 they take the translation
//   (elm_lsu_dc1), give the D-cache the physical page (dc_ppn_o), write their LQ or SQ
//   entry and search the SQ (loads) or LQ (stores), and finish in
//   DC2 with the load result, a cancel of the AG-cycle wakeup, or a completion. Operations that
//   run at the ROB head after every older store is written (LR, SC, AMOs, device stores, loads
//   and stores crossing a doubleword) are sequenced by the head sequencer through the last
//   pipe; device accesses use elm_dcache's device port. Committed stores drain on the lookup
//   port of a slot whose operation does not use it, else in an empty last-pipe slot. FENCE.I
//   asks elm_dcache for a clean sweep before sq_drained_o rises. Protocols: doc/units/lsu.rst.
// Latency: load-to-use three cycles (ld_wakeup_o in AG, ld_res_o in DC2); completion in DC2.
// Handshakes: dispatch has no back-pressure (rename checks lq_free_o/sq_free_o); agu_ready_o low
//   means no issue-unit micro-op arrives in AG of that pipe two cycles later; dev_req_o is
//   raised only while dev_ready_i is high.
module elm_lsu
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic                                clk_i,            // clock
    input  logic                                rst_ni,           // asynchronous reset, active low
    // ---- Dispatch -------------------------------------------------------------------------------
    input  logic         [Cfg.decode_width-1:0] dis_valid_i,      // dispatch slot valid
    input  uop_t         [Cfg.decode_width-1:0] dis_uops_i,       // dispatched micro-ops
    output lq_idx_t                             lq_tail_o,        // next LQ entry
    output sq_idx_t                             sq_tail_o,        // next SQ entry
    output logic         [        LqIdxWidth:0] lq_free_o,        // free LQ entries (registered)
    output logic         [        SqIdxWidth:0] sq_free_o,        // free SQ entries (registered)
    // ---- Issue ----------------------------------------------------------------------------------
    input  issue_t       [    Cfg.num_agus-1:0] mem_issue_i,      // AG: rs1 = base, rs2 = data
    output logic         [    Cfg.num_agus-1:0] agu_ready_o,      // 0: no selection this cycle
    // ---- Results and completion -----------------------------------------------------------------
    output load_result_t [    Cfg.num_agus-1:0] ld_res_o,         // DC2: load data
    output wakeup_t      [    Cfg.num_agus-1:0] ld_wakeup_o,      // AG: load destination
    output wakeup_t      [    Cfg.num_agus-1:0] ld_cancel_o,      // DC2: data did not come
    output complete_t    [    Cfg.num_agus-1:0] mem_cpl_o,        // DC2: completions
    // ---- Recovery and commit --------------------------------------------------------------------
    input  br_update_t                          br_update_i,      // branch resolution
    input  logic                                flush_i,          // drop every uncommitted op
    input  commit_lsu_t                         commit_i,         // retirement and ROB head
    input  logic                                clean_req_i,      // FENCE.I at the head: clean
    output logic                                sq_drained_o,     // stores written (and clean)
    // ---- Data micro-TLB (elm_mmu): lookup in AG, answer in DC1 ---------------------------------
    // verilog_format: off
    output tlb_lookup_req_t [Cfg.num_agus-1:0] dtlb_req_o,     // AG: translation per pipe
    output logic            [Cfg.num_agus-1:0] dtlb_kill_o,    // DC1: drop the lookup
    input  tlb_lookup_rsp_t [Cfg.num_agus-1:0] dtlb_rsp_i,     // DC1: PA, miss or fault
    input  tlb_status_t                        dtlb_status_i,  // miss slot levels
    output logic            [Cfg.num_agus-1:0] dtlb_wait_o,    // a parked load waits for slot
    // verilog_format: on
    // ---- D-cache lookup ports -------------------------------------------------------------------
    output dc_req_t      [    Cfg.num_agus-1:0] dc_req_o,         // AG: lookup per pipe
    // verilog_format: off
    output logic [Cfg.num_agus-1:0][TagWidth-1:0] dc_ppn_o,  // DC1: PA[55:12] of the lookup
    // verilog_format: on
    output logic         [    Cfg.num_agus-1:0] dc_kill_o,        // DC2: no allocation, no write
    input  dc_rsp_t      [    Cfg.num_agus-1:0] dc_rsp_i,         // DC2: lookup outcome
    input  dc_status_t                          dc_status_i,      // MSHR state
    output logic                                dc_clean_req_o,   // clean sweep request
    input  logic                                dc_clean_done_i,  // every dirty line written
    output logic                                amo_win_req_o,    // an AMO asks for its window
    input  logic                                amo_win_gnt_i,    // window open: snoops wait
    output logic                                walker_hold_o,    // LR/SC/AMO: no walker lookup
    // ---- Device port ----------------------------------------------------------------------------
    output dc_dev_req_t                         dev_req_o,        // device access
    input  logic                                dev_ready_i,      // device port idle
    input  dc_dev_rsp_t                         dev_rsp_i,        // device response
    // ---- Line invalidations by another agent (elm_dcache) --------------------------------------
    input  dc_snoop_inv_t                       snoop_inv_i,      // line invalidated this cycle
    // ---- Walker A/D compare-and-set (elm_dcache_ptw) -------------------------------------------
    input  logic                                ad_lock_valid_i,  // A/D lock held (to DC3 write)
    input  paddr_t                              ad_lock_line_i,   // the locked line
    // ---- Event pulses (test report counters) ---------------------------------------------------
    output logic                                ev_viol_o,        // store-load ordering violation
    output logic                                ev_snoop_o  // load-load refetch on snoop
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumLq = Cfg.lq_entries;
  localparam int unsigned NumSq = Cfg.sq_entries;
  localparam int unsigned NumRob = Cfg.rob_entries;
  localparam int unsigned Last = NumAgus - 1;  // the pipe that carries internal operations
  localparam int unsigned FenceDepth = 4 * NumAgus;
  localparam int unsigned FenceW = $clog2(FenceDepth);
  localparam int unsigned LineW = PAddrWidth - SetIdxLsb;
  // Stream prefetch distance in lines: keeps the MSHRs busy on a sequential load stream
  // (Little's law: 12 bytes/cycle x about 40 cycles of refill latency is about 8 lines).
  localparam int unsigned PfDist = (Cfg.mshr_entries >= 4) ? Cfg.mshr_entries - 1 : 0;
  localparam int unsigned PfIdxW = PageOffsetWidth - SetIdxLsb;  // line index in a page
  // Store-set predictor: SSIT entries and store sets (LFST entries), by LQ size.
  localparam int unsigned SsitEntries = (NumLq >= 32) ? 256 : 64;
  localparam int unsigned NumSets = (NumLq >= 32) ? 32 : 8;
  localparam int unsigned SsitW = $clog2(SsitEntries);

  // ROB age relative to the head (no divider: compare and add).
  function automatic logic [RobIdxWidth:0] rob_age(rob_idx_t idx, rob_idx_t head);
    if (idx >= head) return {1'b0, idx} - {1'b0, head};
    return {1'b0, idx} + (RobIdxWidth + 1)'(NumRob) - {1'b0, head};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  stage_t [NumAgus-1:0] ag;  // AG stage (combinational)
  logic   [NumAgus-1:0] ag_valid;
  stage_t [NumAgus-1:0] s1_q;
  stage_t [NumAgus-1:0] s1x;  // DC1 payload with the translation (elm_lsu_dc1)
  logic   [NumAgus-1:0] s1_xl_q;  // the DC1 operation looked up the micro-TLB in AG
  logic   [NumAgus-1:0] s1_overlap;  // DC1 load overlapped by an older store in DC1
  logic   [NumAgus-1:0] s2_overlap_q;  // ... now in DC2: it replays
  dc_rsp_t [NumAgus-1:0] dc2_rsp;  // D-cache responses as elm_lsu_dc2 sees them
  be_t    [NumAgus-1:0] dc2_fwd_mask;  // forwarded bytes as elm_lsu_dc2 sees them
  logic   [NumAgus-1:0][TagWidth-1:0] dc1_ppn;  // DC1 page of each pipe's own operation
  logic   [NumAgus-1:0] lq_wr_valid;  // DC1: LQ address write
  logic   [NumAgus-1:0] lq_wr_ok;
  stage_t [NumAgus-1:0] s2_q;
  logic [NumAgus-1:0] s1_vld_q, s1_vld_d;
  logic [NumAgus-1:0] s2_vld_q, s2_vld_d;
  logic [NumAgus-1:0] dc_kill1_q, dc_kill1_d;  // DC1 found the lookup faulting, missing or device
  br_mask_t [NumAgus-1:0] s1_mask_d;
  br_mask_t [NumAgus-1:0] s2_mask_d;
  logic [NumAgus-1:0] s1_squash_d;
  logic [NumAgus-1:0] s2_squash_d;
  logic [NumAgus-1:0][WordBytes-1:0][NumSq-1:0] fwd_sel_d, fwd_sel_q;
  logic [NumAgus-1:0] viol_vld_d, viol_vld_q;
  lq_idx_t [NumAgus-1:0] viol_idx_d, viol_idx_q;
  rob_idx_t [NumAgus-1:0] viol_rob_d, viol_rob_q;

  // Loads parked on a micro-TLB miss and their translated replays
  tlb_status_e     [NumAgus-1:0]                      s2_tlb_st_q;  // ... with this status
  tlb_slot_t       [NumAgus-1:0]                      s2_tlb_slot_q;  // ... naming this slot
  tlb_lookup_req_t [NumAgus-1:0]                      ag_dtlb_req;  // AG's issued lookups
  stage_t          [NumAgus-1:0]                      agx;  // AG with a replay's VA
  logic            [  NumLq-1:0]                      lq_ent_xl;  // entry replays translated
  xlen_t           [NumAgus-1:0]                      xl_va;  // VA of the replay in AG
  lq_idx_t         [NumAgus-1:0]                      xl_va_idx;  // its LQ entry
  logic            [NumAgus-1:0][PageOffsetWidth-1:0] xl_va_off;  // its page offset
  logic            [NumAgus-1:0]                      lq_res_tlb_wait;  // DC2: the load parks
  logic            [NumAgus-1:0]                      xl_repl;  // AG: a translated replay

  // LQ
  qpos_t                                 lq_tail_pos;
  qpos_t      [    NumLq-1:0]            lq_ent_sq_pos;
  logic       [    NumLq-1:0]            lq_ent_viol;
  logic       [  NumAgus-1:0]            repl_valid;
  lq_idx_t    [  NumAgus-1:0]            repl_idx;
  paddr_t     [  NumAgus-1:0]            repl_pa;
  mem_size_e  [  NumAgus-1:0]            repl_size;
  logic       [  NumAgus-1:0]            repl_signed;
  logic       [  NumAgus-1:0]            repl_fp;
  logic       [  NumAgus-1:0]            repl_has_rd;
  preg_t      [  NumAgus-1:0]            repl_pdst;
  rob_idx_t   [  NumAgus-1:0]            repl_rob;
  qpos_t      [  NumAgus-1:0]            repl_sq_pos;
  br_mask_t   [  NumAgus-1:0]            repl_mask;
  logic       [  NumAgus-1:0]            repl_dev;
  logic       [  NumAgus-1:0]            repl_take;
  logic       [  NumAgus-1:0]            lq_ag_valid;
  lq_idx_t    [  NumAgus-1:0]            lq_ag_idx;
  logic       [  NumAgus-1:0]            lq_res_valid;
  lq_idx_t    [  NumAgus-1:0]            lq_res_idx;
  lq_state_e  [  NumAgus-1:0]            lq_res_state;
  mshr_idx_t  [  NumAgus-1:0]            lq_res_mshr;
  logic       [  NumAgus-1:0]            viol_set;
  lq_idx_t    [  NumAgus-1:0]            viol_set_idx;
  logic       [  NumAgus-1:0]            st_search;
  logic       [    NumLq-1:0]            in_dc2;
  logic                                  dev_ld_split;
  logic                                  lq_head_signed;
  logic                                  lq_head_fp;
  logic                                  lq_head_has_rd;
  preg_t                                 lq_head_pdst;
  lq_idx_t                               lq_head_idx;
  logic       [  NumAgus-1:0]            lq_viol_valid;
  lq_idx_t    [  NumAgus-1:0]            lq_viol_idx;
  rob_idx_t   [  NumAgus-1:0]            lq_viol_rob;
  logic                                  dev_ld_valid;
  paddr_t                                dev_ld_pa;
  mem_size_e                             dev_ld_size;
  logic                                  dev_ld_take;
  logic                                  dev_ld_rsp;
  logic                                  lq_pend_valid;
  rob_idx_t                              lq_pend_rob;
  logic                                  lq_snoop_mark;
  logic       [  NumAgus-1:0]            snp1_valid;  // DC1 load lookup (load-load search)
  logic       [  NumAgus-1:0]            snp2_valid;  // DC2 load pass
  logic       [  NumAgus-1:0]            snp2_nopa;  // ... missed the micro-TLB
  logic       [  NumAgus-1:0]            snp2_hit;  // ... read the cache (DcHit)
  logic       [    NumLq-1:0]            lq_ent_live;
  logic       [    NumLq-1:0]            lq_ent_rob_head;  // entry's ROB index is the head (flop)
  // Store-set predictor
  // verilog_format: off
  logic    [Cfg.decode_width-1:0]            ssp_dis_valid;   // slot dispatches
  qpos_t   [Cfg.decode_width-1:0]            ssp_dis_sq_pos;  // its SQ position
  logic    [Cfg.decode_width-1:0]            ssp_pred_valid;  // load predicted dependent
  qpos_t   [Cfg.decode_width-1:0]            ssp_pred_pos;    // on the store at this position
  logic    [Cfg.decode_width-1:0][SsitW-1:0] ssp_pc_idx;      // SSIT index per slot
  xlen_t   [NumAgus-1:0]                     ssp_ag_pc;       // AG: micro-op PC
  logic    [NumAgus-1:0][SsitW-1:0]          ag_pc_idx;       // AG: its SSIT index
  logic    [NumAgus-1:0]                     ssp_res_valid;   // a store resolves its address
  qpos_t   [NumAgus-1:0]                     ssp_res_pos;     // its SQ index
  logic                                      ssp_train;       // ordering violation
  logic    [SsitW-1:0]                       ssp_train_ld;    // SSIT index of the load
  logic    [SsitW-1:0]                       ssp_train_st;    // SSIT index of the store
  logic    [NumLq-1:0]                       lq_ent_pred_wait;  // waits for its store
  logic    [NumLq-1:0][SsitW-1:0]            lq_ent_pc_idx;   // SSIT index per LQ entry
  logic    [NumSq-1:0]                       sq_ent_unres;    // SQ entry without address
  logic    [NumSq-1:0]                       sq_ent_phase;    // SQ entry phase
  // verilog_format: on

  // First-pass VAs of the LQ entries (elm_mmu_lq_va), for the completions of replays
  // verilog_format: off
  xlen_t   [NumAgus-1:0]                      lq_ag_va;    // VA of a first pass
  xlen_t   [NumAgus-1:0]                      lq_va;       // VA of the load in DC2
  lq_idx_t [NumAgus-1:0]                      lq_va_ridx;  // its entry
  logic    [NumAgus-1:0][PageOffsetWidth-1:0] lq_va_off;   // its page offset
  // verilog_format: on

  // SQ
  qpos_t                                 sq_tail_pos;
  qpos_t      [    NumSq-1:0]            sq_ent_lq_pos;
  logic       [  NumAgus-1:0]            sq_ex_valid;
  logic       [  NumAgus-1:0]            fwd_search;
  word_t      [  NumAgus-1:0]            fwd_data;
  be_t        [  NumAgus-1:0]            fwd_mask;
  logic                                  drain_valid;
  sq_idx_t                               drain_idx;
  paddr_t                                drain_pa;
  be_t                                   drain_be;
  word_t                                 drain_data;
  logic                                  drain_take;  // the AG stage takes the drain
  logic                                  drain_fail;  // the drain in DC2 failed (either path)
  logic                                  drain_take_any;  // a drain starts this cycle
  logic                                  pd_dc3;  // pipe-slot drain hit (elm_lsu_dc2)
  logic                                  pd_fail;  // pipe-slot drain failed
  sq_idx_t                               pd_fail_idx;
  dc_status_e                            pd_fail_st;
  mshr_idx_t                             pd_fail_mshr;
  logic       [  NumAgus-1:0]            pd_kill;  // squashed pipe-slot drain
  dc_req_t    [  NumAgus-1:0]            ag_dc_req;  // lookups of the AG stage's operations
  sq_idx_t                               drain_fail_idx;
  dc_status_e                            drain_fail_st;
  mshr_idx_t                             drain_fail_mshr;
  logic                                  drain_dc3_q;
  logic                                  drain_dc3_d;
  logic       [  NumAgus-1:0]            sq_ex_nop;
  logic                                  sq_hd_valid;
  logic                                  sq_hd_dev;
  rob_idx_t                              sq_hd_rob;
  logic                                  sq_hd_rob_head;  // ... is the ROB head (registered)
  logic       [    NumSq-1:0]            sq_ent_rob_head;  // entry's ROB index is the head (flop)
  paddr_t                                sq_hd_pa;
  be_t                                   sq_hd_be;
  be_t                                   sq_hd_be_hi;
  word_t                                 sq_hd_data;
  mem_size_e                             sq_hd_size;
  qpos_t                                 sq_hd_lq_pos;
  logic                                  sq_hd_take;
  xlen_t                                 sq_hd_va;
  logic                                  sq_drained;
  logic       [  NumAgus-1:0]            cpl_defer;
  logic                                  sq_cpl_valid;
  rob_idx_t                              sq_cpl_rob;
  xlen_t                                 sq_cpl_va;
  xlen_t                                 sq_cpl_wdata;
  logic                                  sq_cpl_take;
  logic       [QIdxWidth-1:0]            sq_head_idx;
  logic                                  sq_empty;
  logic                                  sq_full;
  rob_idx_t                              sq_head_rob;

  // Device load data, fences, arbitration
  logic dev_ld_out_q, dev_ld_out_d;
  logic dev_ld_drop_q, dev_ld_drop_d;
  word_t dev_data_q;
  logic  dev_err_q;
  logic rr_drain_q, rr_drain_d;
  logic [NumAgus-1:0] cpl_primary;
  // Stream prefetch: one stream, confined to the page of the load that trained it
  logic pf_valid_q, pf_valid_d;  // a lookup waits (registered outcome)
  logic pf_active_q, pf_active_d;  // the stream is active
  logic [PAddrWidth-1:PageOffsetWidth] pf_ppage_q, pf_ppage_d;  // its physical page
  logic [XLen-1:PageOffsetWidth] pf_vpage_q, pf_vpage_d;  // its virtual page
  logic [PfIdxW-1:0] pf_last_q, pf_last_d;  // line in the page of the newest demand
  logic [PfIdxW:0] pf_next_q, pf_next_d;  // next line to look up (MSB: past the page end)
  logic [LineW-1:0] pf_line;  // physical line of the waiting lookup
  xlen_t pf_va;  // its virtual address (the micro-TLB checks it like a load)
  logic pf_take;
  logic pf_train;  // a load trains the stream this cycle (page registers' enable)
  logic [NumAgus-1:0] dc1_dtlb_kill;  // DC1 drops the micro-TLB lookup of a killed operation

  // Head sequencer (elm_lsu_hu)
  logic hu_busy;  // an operation is in progress
  logic head_op_ag12;  // an LR, SC or AMO from the issue unit is in AG, DC1 or DC2
  logic hu_quiet;  // issue has been stopped for three cycles
  logic hu_pipes_empty;
  logic hu_pass_req;  // a pass wants the last pipe
  logic hu_pass_take;
  logic hu_pass_cpl;  // completion-only pass
  logic hu_pass_wr;  // write pass
  logic hu_pass_xl;  // translation pass of a crossing access's second part
  paddr_t hu_ev_pa;  // its physical address (DC2)
  xlen_t hu_ld_va;  // VA of the crossing load at the LQ head
  logic hu_pass_has_rd;  // the pass writes the destination
  paddr_t hu_pass_pa;
  be_t hu_pass_be;
  hd_kind_e hu_kind;
  logic hu_step;
  xlen_t hu_va;
  mem_size_e hu_size;
  logic hu_sgn;
  logic hu_fp;
  preg_t hu_pdst;
  rob_idx_t hu_rob;
  lq_idx_t hu_lq_idx;
  qpos_t hu_lq_pos;
  word_t hu_data;
  xlen_t hu_mem_wdata;
  xlen_t hu_rd_val;
  word_t hu_lo;
  logic hu_exc;
  paddr_t hu_dev_pa;
  hd_ev_e hu_ev;  // DC2 outcome of the pass
  mshr_idx_t hu_ev_mshr;
  word_t hu_ev_lo;
  xlen_t hu_ev_val;
  logic hu_cap_amo;  // DC2 of an LR/SC/AMO issue pass without exception
  /* verilator lint_off UNUSEDSIGNAL */  // only the operand fields of the AMO pass are kept
  stage_t hu_cap_st;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hu_ld_take;  // crossing load at the LQ head taken
  logic hu_dev_take;  // device store request sent
  logic lsu_block;  // head sequencer busy or FENCE.I clean: no new work from the issue unit

  logic [FenceDepth-1:0] fq_valid_q, fq_valid_d;
  rob_idx_t [FenceDepth-1:0] fq_rob_q;
  sq_idx_t  [FenceDepth-1:0] fq_sq_q;
  br_mask_t [FenceDepth-1:0] fq_mask_q, fq_mask_d;
  logic [FenceW-1:0] fq_head_q, fq_head_d;
  logic [FenceW-1:0] fq_tail_q, fq_tail_d;
  logic [NumAgus-1:0] fq_push;
  logic               fq_head_ok;
  logic fq_ok_q, fq_ok_d;  // the head fence was satisfied in the last cycle
  logic fq_pop;

  // ---------------------------------------------------------------------------------------------
  // AG: source select, address, translation, checks (elm_lsu_ag)
  // ---------------------------------------------------------------------------------------------
  elm_lsu_ag #(
      .Cfg  (Cfg),
      .SsitW(SsitW)
  ) u_ag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mem_issue_i(mem_issue_i),
      .flush_i(flush_i),
      .br_update_i(br_update_i),
      .head_idx_i(commit_i.head_idx),
      .lq_rob_head_i(lq_ent_rob_head),
      .sq_rob_head_i(sq_ent_rob_head),
      .ag_pc_idx_i(ag_pc_idx),
      .lq_ent_sq_pos_i(lq_ent_sq_pos),
      .sq_ent_lq_pos_i(sq_ent_lq_pos),
      .lsu_block_i(lsu_block),
      .sq_cpl_valid_i(sq_cpl_valid),
      .fq_head_ok_i(fq_head_ok),
      .repl_valid_i(repl_valid),
      .repl_idx_i(repl_idx),
      .repl_pa_i(repl_pa),
      .repl_size_i(repl_size),
      .repl_signed_i(repl_signed),
      .repl_fp_i(repl_fp),
      .repl_has_rd_i(repl_has_rd),
      .repl_pdst_i(repl_pdst),
      .repl_rob_i(repl_rob),
      .repl_sq_pos_i(repl_sq_pos),
      .repl_mask_i(repl_mask),
      .repl_dev_i(repl_dev),
      .drain_valid_i(drain_valid),
      .drain_idx_i(drain_idx),
      .drain_pa_i(drain_pa),
      .drain_be_i(drain_be),
      .drain_data_i(drain_data),
      .drain_fail_i(drain_fail),
      .pf_valid_i(pf_valid_q),
      .pf_line_i(pf_line),
      .pf_va_i(pf_va),
      .rr_drain_i(rr_drain_q),
      .hu_pass_req_i(hu_pass_req),
      .hu_pass_cpl_i(hu_pass_cpl),
      .hu_pass_xl_i(hu_pass_xl),
      .hu_pass_wr_i(hu_pass_wr),
      .hu_pass_has_rd_i(hu_pass_has_rd),
      .hu_pass_pa_i(hu_pass_pa),
      .hu_pass_be_i(hu_pass_be),
      .hu_kind_i(hu_kind),
      .hu_va_i(hu_va),
      .hu_size_i(hu_size),
      .hu_sgn_i(hu_sgn),
      .hu_fp_i(hu_fp),
      .hu_pdst_i(hu_pdst),
      .hu_rob_i(hu_rob),
      .hu_lq_idx_i(hu_lq_idx),
      .hu_lq_pos_i(hu_lq_pos),
      .hu_data_i(hu_data),
      .hu_mem_wdata_i(hu_mem_wdata),
      .ag_o(ag),
      .ag_valid_o(ag_valid),
      .dtlb_req_o(ag_dtlb_req),
      .dc_req_o(ag_dc_req),
      .ld_wakeup_o(ld_wakeup_o),
      .hu_pass_take_o(hu_pass_take),
      .pf_take_o(pf_take),
      .drain_take_o(drain_take),
      .rr_drain_o(rr_drain_d),
      .repl_take_o(repl_take),
      .lq_ag_valid_o(lq_ag_valid),
      .lq_ag_idx_o(lq_ag_idx),
      .lq_ag_va_o(lq_ag_va)
  );

  // ---------------------------------------------------------------------------------------------
  // Translated replay: a load parked on a micro-TLB miss replays from the LQ with a lookup of
  // its virtual address (page number from elm_mmu_lq_va, offset from the LQ address) on the
  // micro-TLB port of its pipe. Replays take only slots without an issued operation, and the
  // head sequencer's translation pass excludes a replay on the last pipe, so the port is free.
  // DC1 then treats the pass as a first pass (translation, LQ address write); the D-cache
  // request of AG uses the page offset, as for a first pass.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : xl_replay_va
    for (int unsigned p = 0; p < NumAgus; p++) begin
      xl_va_idx[p] = ag[p].lq_idx;
      xl_va_off[p] = ag[p].pa[PageOffsetWidth-1:0];
    end
  end

  // The replay's nonspec (the load is the ROB head) is the LQ's registered ROB-head flag of
  // its entry, not a compare with the head in AG.
  always_comb begin : xl_replay
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic [elm_cfg_pkg::idx_width(NumLq)-1:0] e;
      e = ag[p].lq_idx[elm_cfg_pkg::idx_width(NumLq)-1:0];
      xl_repl[p] = ag_valid[p] && (ag[p].op == PipeLoad) && ag[p].replay && lq_ent_xl[e];
      dtlb_req_o[p] = ag_dtlb_req[p];
      agx[p] = ag[p];
      if (xl_repl[p]) begin
        dtlb_req_o[p].valid   = 1'b1;
        dtlb_req_o[p].vaddr   = xl_va[p];
        dtlb_req_o[p].access  = AccLoad;
        dtlb_req_o[p].size    = part1_pmp_size(ag[p].pa[2:0], ag[p].size);
        dtlb_req_o[p].nonspec = lq_ent_rob_head[e];
        agx[p].va             = xl_va[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC1: translation outcome (elm_lsu_dc1), physical page to the D-cache, LQ and SQ address
  // writes, SQ forwarding search (loads), LQ ordering search (stores)
  // ---------------------------------------------------------------------------------------------
  elm_lsu_dc1 #(
      .Cfg(Cfg)
  ) u_dc1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s1_i         (s1_q),
      .s1_vld_i     (s1_vld_q),
      .s1_xl_i      (s1_xl_q),
      .flush_i      (flush_i),
      .br_update_i  (br_update_i),
      .head_idx_i   (commit_i.head_idx),
      .hu_kind_i    (hu_kind),
      .dtlb_rsp_i   (dtlb_rsp_i),
      .dtlb_kill_o  (dc1_dtlb_kill),
      .s1_o         (s1x),
      .st_overlap_o (s1_overlap),
      .dc_ppn_o     (dc1_ppn),
      .lq_wr_valid_o(lq_wr_valid),
      .lq_wr_ok_o   (lq_wr_ok),
      .sq_wr_valid_o(sq_ex_valid),
      .sq_wr_nop_o  (sq_ex_nop),
      .fwd_search_o (fwd_search),
      .st_search_o  (st_search)
  );

  always_comb begin : dc1_stage
    in_dc2 = '0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic kill1;
      kill1 = (s1_q[p].op != PipeDrain) && (flush_i || br_killed(s1_q[p].mask, br_update_i));
      s1_mask_d[p] = br_mask_update(s1_q[p].mask, br_update_i);
      s2_vld_d[p] = s1_vld_q[p] && !kill1;
      viol_vld_d[p] = lq_viol_valid[p];
      viol_idx_d[p] = lq_viol_idx[p];
      viol_rob_d[p] = lq_viol_rob[p];
      if (s2_vld_q[p] && (s2_q[p].op == PipeLoad) && !s2_q[p].exc_valid) begin
        in_dc2[s2_q[p].lq_idx[elm_cfg_pkg::idx_width(NumLq)-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC2: results, outcomes, completions (elm_lsu_dc2)
  // ---------------------------------------------------------------------------------------------
  complete_t [NumAgus-1:0] cpl;
  logic      [NumAgus-1:0] fence_ok_s1;  // the fence in DC1 of each pipe is satisfied now
  logic      [NumAgus-1:0] fence_ok_s2_q;  // ... registered: DC2's fence was satisfied in DC1
  logic      [NumAgus-1:0] fence_ok_s2;  // the fence in DC2 is satisfied now (fence queue entry)

  // The fence check of the DC2 completion is made in DC1 and registered (FENCE): the completion
  // starts from a flop, not from the LQ's oldest-pending-load encoder. For one fence the check
  // only turns from false to true, so a check one cycle old still holds in DC2.
  always_comb begin : fence_ok_dc1
    for (int unsigned p = 0; p < NumAgus; p++) begin
      fence_ok_s1[p] = s1_vld_q[p] && (s1_q[p].op == PipeFence) &&
          fence_ok(s1_q[p].sq_idx, s1_q[p].rob);
    end
  end

  // The check of the fence in DC2 with this cycle's state: only registered into the fence queue's
  // check (fq_ok_next), never into a completion of this cycle.
  always_comb begin : fence_ok_dc2
    for (int unsigned p = 0; p < NumAgus; p++) begin
      fence_ok_s2[p] = fence_ok(s2_q[p].sq_idx, s2_q[p].rob);
    end
  end

  elm_lsu_dc2 #(
      .Cfg(Cfg)
  ) u_dc2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s2_i              (s2_q),
      .s2_vld_i          (s2_vld_q),
      .flush_i           (flush_i),
      .br_update_i       (br_update_i),
      .dc_rsp_i          (dc2_rsp),
      .fwd_data_i        (fwd_data),
      .fwd_mask_i        (dc2_fwd_mask),
      .dc_kill_o         (pd_kill),
      .lq_ent_viol_i     (lq_ent_viol),
      .lq_ent_live_i     (lq_ent_live),
      .lq_ent_pred_wait_i(lq_ent_pred_wait),
      .lq_va_i           (lq_va),
      .viol_vld_i        (viol_vld_q),
      .viol_idx_i        (viol_idx_q),
      .viol_rob_i        (viol_rob_q),
      .dev_data_i        (dev_data_q),
      .dev_err_i         (dev_err_q),
      .fq_valid_i        (|fq_valid_q),
      .fence_ok_i        (fence_ok_s2_q),
      .hu_kind_i         (hu_kind),
      .hu_step_i         (hu_step),
      .hu_lo_i           (hu_lo),
      .hu_lq_idx_i       (hu_lq_idx),
      .hu_rd_val_i       (hu_rd_val),
      .hu_mem_wdata_i    (hu_mem_wdata),
      .hu_exc_i          (hu_exc),
      .hu_ev_o           (hu_ev),
      .hu_ev_mshr_o      (hu_ev_mshr),
      .hu_ev_lo_o        (hu_ev_lo),
      .hu_ev_val_o       (hu_ev_val),
      .hu_ev_pa_o        (hu_ev_pa),
      .hu_cap_amo_o      (hu_cap_amo),
      .hu_cap_st_o       (hu_cap_st),
      .cpl_o             (cpl),
      .cpl_primary_o     (cpl_primary),
      .cpl_defer_o       (cpl_defer),
      .ld_res_o          (ld_res_o),
      .ld_cancel_o       (ld_cancel_o),
      .lq_res_valid_o    (lq_res_valid),
      .lq_res_idx_o      (lq_res_idx),
      .lq_res_state_o    (lq_res_state),
      .lq_res_mshr_o     (lq_res_mshr),
      .lq_res_tlb_wait_o (lq_res_tlb_wait),
      .viol_set_o        (viol_set),
      .viol_set_idx_o    (viol_set_idx),
      .fq_push_o         (fq_push),
      .drain_dc3_o       (pd_dc3),
      .drain_fail_o      (pd_fail),
      .drain_fail_idx_o  (pd_fail_idx),
      .drain_fail_st_o   (pd_fail_st),
      .drain_fail_mshr_o (pd_fail_mshr)
  );

  // A load that an older store of its DC1 cycle overlaps (another pipe) forwarded without that
  // store: it sees a port conflict and no forwarded bytes, so it replays (LqReady, wakeup
  // cancelled) and finds the store in the SQ on its next pass.
  always_comb begin : dc2_overlap
    for (int unsigned p = 0; p < NumAgus; p++) begin
      dc2_rsp[p]      = dc_rsp_i[p];
      dc2_fwd_mask[p] = fwd_mask[p];
      if (s2_overlap_q[p]) begin
        dc2_rsp[p].status = DcConflict;
        dc2_fwd_mask[p]   = '0;
      end
    end
  end

  // A failed drain squashes every younger drain already in the pipe (DC1 and AG).
  always_comb begin : squash_marks
    for (int unsigned p = 0; p < NumAgus; p++) begin
      s1_squash_d[p] = ag[p].squash || drain_fail;
      s2_squash_d[p] = s1_q[p].squash || drain_fail;
      s2_mask_d[p]   = s1_mask_d[p];
      s1_vld_d[p]    = ag_valid[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Store drain on a free lookup port: a committed store drains through the D-cache lookup port
  // of a pipe whose AG operation does not use it (a store from the issue unit, or, on a lower
  // pipe, an empty slot with no replay waiting), the last pipe first, so it takes no issue slot.
  // It travels in DC1/DC2 registers of its own beside the pipe's operation; the cache sees a
  // drain lookup on that port. The AG stage's own drain (an empty slot of the last pipe) goes
  // first, so at most one drain starts per cycle and drains reach DC2 in SQ order. Only a drain
  // that has waited DrainWait cycles for a port asks for an issue slot (agu_ready_o low).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DrainWait = 4;
  localparam int unsigned DrainWaitW = $clog2(DrainWait + 1);
  localparam int unsigned PipeW = elm_cfg_pkg::idx_width(NumAgus);

  logic [NumAgus-1:0] port_free;  // the pipe's AG operation leaves its lookup port free
  logic               sd_take;  // a drain takes a free port this cycle
  logic [  PipeW-1:0] sd_pipe;  // ... of this pipe
  logic sd1_vld_q, sd1_vld_d;
  logic sd2_vld_q, sd2_vld_d;
  logic [PipeW-1:0] sd1_pipe_q, sd2_pipe_q;
  sq_idx_t sd1_idx_q, sd2_idx_q;
  logic sd1_squash_q, sd2_squash_q;
  logic [TagWidth-1:0] sd1_ppn_q;  // the free-port drain's PA[55:12], for the DC1 tag compare
  logic [DrainWaitW-1:0] dwait_q, dwait_d;
  logic drain_urgent;  // the drain has waited: it asks for an issue slot
  logic sd_dc3;  // free-port drain hit: written in DC3
  logic sd_fail;  // free-port drain failed

  always_comb begin : port_scan
    for (int unsigned p = 0; p < NumAgus; p++) begin
      port_free[p] = mem_issue_i[p].valid && (mem_issue_i[p].uop.fu == FuStore);
      if (p != Last) port_free[p] |= !mem_issue_i[p].valid && (repl_valid == '0);
    end
    sd_take = 1'b0;
    sd_pipe = PipeW'(Last);
    for (int p = 0; p < int'(NumAgus); p++) begin
      if (port_free[p]) begin
        sd_take = 1'b1;
        sd_pipe = PipeW'(p);
      end
    end
    sd_take = sd_take && drain_valid && !drain_take && !lsu_block;
  end

  // The D-cache takes the page of a lookup in DC1: a free-port drain gives its own, in place of
  // the DC1 page of the pipe's operation (a store, which makes no lookup, or nothing).
  always_comb begin : dc1_page
    dc_ppn_o = dc1_ppn;
    if (sd1_vld_q) dc_ppn_o[sd1_pipe_q] = sd1_ppn_q;
  end

  always_comb begin : port_req
    dc_req_o = ag_dc_req;
    if (sd_take) begin
      dc_req_o[sd_pipe]       = '0;
      dc_req_o[sd_pipe].valid = 1'b1;
      dc_req_o[sd_pipe].op    = DcOpStore;
      dc_req_o[sd_pipe].pa    = drain_pa;
      dc_req_o[sd_pipe].be    = drain_be;
      dc_req_o[sd_pipe].wdata = drain_data;
    end
  end

  assign drain_take_any = drain_take || sd_take;
  assign sd1_vld_d      = sd_take;
  assign sd2_vld_d      = sd1_vld_q;

  // DC2 outcome: as a drain of the pipe (elm_lsu_dc2), a squashed one is killed in the cache.
  always_comb begin : sd_outcome
    sd_dc3  = 1'b0;
    sd_fail = 1'b0;
    if (sd2_vld_q && !sd2_squash_q) begin
      if (dc_rsp_i[sd2_pipe_q].status == DcHit) sd_dc3 = 1'b1;
      else sd_fail = 1'b1;
    end
    drain_dc3_d     = pd_dc3 || sd_dc3;
    drain_fail      = pd_fail || sd_fail;
    drain_fail_idx  = pd_fail_idx;
    drain_fail_st   = pd_fail_st;
    drain_fail_mshr = pd_fail_mshr;
    if (sd_fail) begin
      drain_fail_idx  = sd2_idx_q;
      drain_fail_st   = dc_rsp_i[sd2_pipe_q].status;
      drain_fail_mshr = dc_rsp_i[sd2_pipe_q].mshr_idx;
    end
  end

  // D-cache kills in DC2: squashed pipe drains (elm_lsu_dc2), a squashed free-port drain, and
  // the lookup of a first-pass load or a prefetch that DC1 found faulting (PMP included),
  // missing the micro-TLB or in device space (its AG request did not wait for the
  // translation): no allocation, no reservation. That kill is registered from the DC1 valid,
  // before DC1's own kill (flush, mispredict): the D-cache has no flush input, so a lookup
  // whose operation DC1 drops still reaches its DC2 and would allocate without it. Timing:
  // the same DC1 translation outcome into a flop as the DC2 payload; DC2 reads the flop.
  always_comb begin : dc1_kill_next
    for (int unsigned p = 0; p < NumAgus; p++) begin
      dc_kill1_d[p] = s1_vld_q[p] && (((s1_q[p].op == PipeLoad) &&
                                       (!s1_q[p].replay || s1_xl_q[p])) ||
                                      (s1_q[p].op == PipePrefetch)) &&
                      (s1x[p].exc_valid || s1x[p].dev);
    end
  end

  always_comb begin : dc_kills
    for (int unsigned p = 0; p < NumAgus; p++) begin
      dc_kill_o[p] = pd_kill[p] || dc_kill1_q[p];
    end
    if (sd2_vld_q && sd2_squash_q) dc_kill_o[sd2_pipe_q] = 1'b1;
  end

  always_comb begin : drain_wait
    dwait_d = dwait_q;
    if (!drain_valid || drain_take_any) dwait_d = '0;
    else if (dwait_q != DrainWaitW'(DrainWait)) dwait_d = dwait_q + 1'b1;
  end

  assign drain_urgent = drain_valid && (dwait_q == DrainWaitW'(DrainWait));

  always_ff @(posedge clk_i or negedge rst_ni) begin : sd_ctrl_regs
    if (!rst_ni) begin
      sd1_vld_q <= 1'b0;
      sd2_vld_q <= 1'b0;
      dwait_q   <= '0;
    end else begin
      sd1_vld_q <= sd1_vld_d;
      sd2_vld_q <= sd2_vld_d;
      dwait_q   <= dwait_d;
    end
  end

  // A failed drain squashes every younger drain in flight, as in the pipe stages.
  always_ff @(posedge clk_i) begin : sd_data_regs
    if (sd1_vld_d) begin
      sd1_pipe_q   <= sd_pipe;
      sd1_idx_q    <= drain_idx;
      sd1_ppn_q    <= drain_pa[PAddrWidth-1:TagLsb];
      sd1_squash_q <= drain_fail;
    end
    if (sd2_vld_d) begin
      sd2_pipe_q   <= sd1_pipe_q;
      sd2_idx_q    <= sd1_idx_q;
      sd2_squash_q <= sd1_squash_q || drain_fail;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stream prefetch: when the first passes of cacheable loads step from one line to the next
  // (line L + 1 after L, in one page, or line 0 of a page after the last line of a page), the
  // stream is active and the lines up to PfDist ahead of the newest demand line, in its page,
  // are looked up (one per free slot of the last pipe, before replays). A lookup goes through
  // the micro-TLB like a load (virtual page of the training load, PMP, main-memory range): a
  // fault, a miss or a device address kills it in DC2, otherwise a miss allocates an MSHR. A
  // load up to PfDist lines behind the newest demand line is ignored; any other load ends the
  // stream. A load of another page trains only with no older branch unresolved (registered DC2
  // branch mask zero): a load on a mispredicted path past a loop's exit branch never moves the
  // stream into the next page. Timing: the training compares are 6-bit line indices, one page
  // equality and one 8-bit mask OR per pipe, and the lookup's valid is registered, so the AG
  // choice sees flops only.
  // ---------------------------------------------------------------------------------------------
  assign pf_line = {pf_ppage_q, pf_next_q[PfIdxW-1:0]};
  assign pf_va   = {pf_vpage_q, pf_next_q[PfIdxW-1:0], SetIdxLsb'(0)};

  always_comb begin : prefetch
    pf_active_d = pf_active_q;
    pf_ppage_d  = pf_ppage_q;
    pf_vpage_d  = pf_vpage_q;
    pf_last_d   = pf_last_q;
    pf_next_d   = pf_take ? pf_next_q + 1'b1 : pf_next_q;
    pf_train    = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic [PfIdxW-1:0] idx;
      logic              same;
      logic              behind;
      logic              step;
      logic              nonspec;
      idx     = s2_q[p].pa[PageOffsetWidth-1:SetIdxLsb];
      same    = (s2_q[p].pa[PAddrWidth-1:PageOffsetWidth] == pf_ppage_d);
      nonspec = (s2_q[p].mask == '0);
      behind  = same && (idx <= pf_last_d) && ((pf_last_d - idx) <= PfIdxW'(PfDist));
      step    = (same && (idx == pf_last_d + 1'b1)) || (!same && (idx == '0) && (pf_last_d == '1));
      if ((PfDist != 0) && s2_vld_q[p] && (s2_q[p].op == PipeLoad) && !s2_q[p].replay &&
          !s2_q[p].dev && !s2_q[p].exc_valid && !behind && (same || nonspec)) begin
        pf_train    = 1'b1;
        pf_active_d = step;
        // A new page, a new stream, or a stream position behind the demand or too far ahead
        // restarts at the next line.
        if (!step || !same || (pf_next_d <= {1'b0, idx}) ||
            ((pf_next_d - {1'b0, idx}) > (PfIdxW + 1)'(PfDist))) begin
          pf_next_d = {1'b0, idx} + 1'b1;
        end
        pf_ppage_d = s2_q[p].pa[PAddrWidth-1:PageOffsetWidth];
        pf_vpage_d = s2_q[p].va[XLen-1:PageOffsetWidth];
        pf_last_d  = idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin : prefetch_page_regs
    if (pf_train) begin
      pf_ppage_q <= pf_ppage_d;
      pf_vpage_q <= pf_vpage_d;
    end
  end

  // A prefetch's micro-TLB miss starts no walk: the lookup is dropped in DC1.
  always_comb begin : prefetch_dtlb_kill
    for (int unsigned p = 0; p < NumAgus; p++) begin
      dtlb_kill_o[p] = dc1_dtlb_kill[p] || (s1_vld_q[p] && (s1_q[p].op == PipePrefetch));
    end
  end

  // The lookup's valid for the next cycle: inside the page and at most PfDist ahead.
  always_comb begin : prefetch_valid
    logic [PfIdxW:0] ahead;
    ahead = pf_next_d - {1'b0, pf_last_d};
    pf_valid_d = (PfDist != 0) && pf_active_d && !pf_next_d[PfIdxW] && (ahead != '0) &&
                 (ahead <= (PfIdxW + 1)'(PfDist));
  end

  // ---------------------------------------------------------------------------------------------
  // Head sequencer: LR, SC, AMOs, device stores and accesses crossing a doubleword, one at a
  // time, with the operation at the ROB head. While it is busy no micro-op is taken from the
  // issue unit and no replay or prefetch starts, so once the pipes are empty and every older
  // store is written, its passes down the last pipe see no other traffic. Loads younger than it
  // that completed earlier are marked for refetch by the LQ search of its write passes.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : hu_pipes
    hu_pipes_empty = 1'b1;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      hu_pipes_empty &= !s1_vld_q[p] && !s2_vld_q[p];
    end
  end

  assign lsu_block = hu_busy || clean_req_i;

  elm_lsu_hu #(
      .Cfg(Cfg)
  ) u_hu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .block_i      (lsu_block),
      .pipes_empty_i(hu_pipes_empty),
      .sq_drained_i (sq_drained),
      .head_valid_i (commit_i.head_valid),
      .head_idx_i   (commit_i.head_idx),
      .busy_o       (hu_busy),
      .quiet_o      (hu_quiet),
      .walker_hold_o(walker_hold_o),
      .win_req_o    (amo_win_req_o),
      .win_gnt_i    (amo_win_gnt_i),
      .amo_valid_i  (hu_cap_amo),
      .amo_op_i     (hu_cap_st.amo_op),
      .amo_pa_i     (hu_cap_st.pa),
      .amo_va_i     (hu_cap_st.va),
      .amo_size_i   (hu_cap_st.size),
      .amo_sgn_i    (hu_cap_st.sgn),
      .amo_has_rd_i (hu_cap_st.has_rd),
      .amo_pdst_i   (hu_cap_st.pdst),
      .amo_rob_i    (hu_cap_st.rob),
      .amo_lq_idx_i (hu_cap_st.lq_idx),
      .amo_lq_pos_i (hu_cap_st.lq_pos),
      .amo_src_i    (hu_cap_st.st_value),
      .amo_be_i     (hu_cap_st.be),
      .amo_wdata_i  (hu_cap_st.wdata),
      .sq_valid_i   (sq_hd_valid),
      .sq_dev_i     (sq_hd_dev),
      .sq_rob_i     (sq_hd_rob),
      .sq_rob_head_i(sq_hd_rob_head),
      .sq_pa_i      (sq_hd_pa),
      .sq_va_i      (sq_hd_va),
      .sq_be_i      (sq_hd_be),
      .sq_be_hi_i   (sq_hd_be_hi),
      .sq_data_i    (sq_hd_data),
      .sq_size_i    (sq_hd_size),
      .sq_lq_pos_i  (sq_hd_lq_pos),
      .sq_take_o    (sq_hd_take),
      .ld_valid_i   (dev_ld_valid && dev_ld_split),
      .ld_pa_i      (dev_ld_pa),
      .ld_va_i      (hu_ld_va),
      .ld_size_i    (dev_ld_size),
      .ld_sgn_i     (lq_head_signed),
      .ld_fp_i      (lq_head_fp),
      .ld_has_rd_i  (lq_head_has_rd),
      .ld_pdst_i    (lq_head_pdst),
      .ld_lq_idx_i  (lq_head_idx),
      .ld_take_o    (hu_ld_take),
      .pass_req_o   (hu_pass_req),
      .pass_take_i  (hu_pass_take),
      .pass_cpl_o   (hu_pass_cpl),
      .pass_wr_o    (hu_pass_wr),
      .pass_xl_o    (hu_pass_xl),
      .pass_pa_o    (hu_pass_pa),
      .pass_be_o    (hu_pass_be),
      .pass_has_rd_o(hu_pass_has_rd),
      .kind_o       (hu_kind),
      .step_o       (hu_step),
      .va_o         (hu_va),
      .size_o       (hu_size),
      .sgn_o        (hu_sgn),
      .fp_o         (hu_fp),
      .pdst_o       (hu_pdst),
      .rob_o        (hu_rob),
      .lq_idx_o     (hu_lq_idx),
      .lq_pos_o     (hu_lq_pos),
      .data_o       (hu_data),
      .mem_wdata_o  (hu_mem_wdata),
      .rd_val_o     (hu_rd_val),
      .lo_o         (hu_lo),
      .exc_o        (hu_exc),
      .ev_i         (hu_ev),
      .ev_mshr_i    (hu_ev_mshr),
      .ev_lo_i      (hu_ev_lo),
      .ev_pa_i      (hu_ev_pa),
      .ev_val_i     (hu_ev_val),
      .mshr_busy_i  (dc_status_i.busy),
      .mshr_avail_i (dc_status_i.mshr_avail),
      .dev_ready_i  (dev_ready_i),
      .dev_ld_out_i (dev_ld_out_q),
      .dev_take_o   (hu_dev_take),
      .dev_pa_o     (hu_dev_pa),
      .dev_st_rsp_i (dev_rsp_i.valid && dev_rsp_i.we),
      .dev_st_err_i (dev_rsp_i.err)
  );

  // ---------------------------------------------------------------------------------------------
  // Completion ports: a slot without a primary completion carries one deferred completion
  // (a store deferred by an ordering mark, else the oldest fence whose stores are written).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : cpl_ports
    logic given;
    given       = 1'b0;
    sq_cpl_take = 1'b0;
    fq_pop      = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      mem_cpl_o[p] = cpl[p];
      if (!cpl_primary[p] && !given) begin
        if (sq_cpl_valid && !flush_i) begin
          mem_cpl_o[p]           = '0;
          mem_cpl_o[p].valid     = 1'b1;
          mem_cpl_o[p].rob_idx   = sq_cpl_rob;
          mem_cpl_o[p].mem_addr  = sq_cpl_va;
          mem_cpl_o[p].mem_wdata = sq_cpl_wdata;
          sq_cpl_take            = 1'b1;
          given                  = 1'b1;
        end else if (fq_head_ok && !flush_i) begin
          mem_cpl_o[p]         = '0;
          mem_cpl_o[p].valid   = 1'b1;
          mem_cpl_o[p].rob_idx = fq_rob_q[fq_head_q];
          fq_pop               = 1'b1;
          given                = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // FENCE: completes when every older load has produced data and no store older than it is
  // left in the SQ (so FENCE.TSO, whose orderings are a subset, is performed as FENCE RW,RW)
  // ---------------------------------------------------------------------------------------------
  function automatic logic fence_ok(sq_idx_t idx, rob_idx_t rob);
    if (lq_pend_valid && (rob_age(
            lq_pend_rob, commit_i.head_idx
        ) < rob_age(
            rob, commit_i.head_idx
        )))
      return 1'b0;
    if (sq_empty) return 1'b1;
    if (QIdxWidth'(idx) != sq_head_idx) return 1'b0;
    // Full SQ with equal indices: either all entries are older or all younger. A committed head
    // has retired, so it is older (its ROB index is stale and its age says nothing); an
    // uncommitted head's ROB age decides.
    if (sq_full) begin
      return sq_drained &&
          (rob_age(rob, commit_i.head_idx) < rob_age(sq_head_rob, commit_i.head_idx));
    end
    return 1'b1;
  endfunction

  always_comb begin : fence_queue
    fq_valid_d = fq_valid_q;
    fq_head_d  = fq_head_q;
    fq_tail_d  = fq_tail_q;
    for (int unsigned f = 0; f < FenceDepth; f++) begin
      fq_mask_d[f] = br_mask_update(fq_mask_q[f], br_update_i);
      if (br_killed(fq_mask_q[f], br_update_i)) fq_valid_d[f] = 1'b0;
    end
    // A killed head is skipped.
    if (fq_pop || (!fq_valid_q[fq_head_q] && (fq_head_q != fq_tail_q))) begin
      fq_valid_d[fq_head_q] = 1'b0;
      fq_head_d             = fq_head_q + 1'b1;
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (fq_push[p]) begin
        fq_valid_d[fq_tail_d] = 1'b1;
        fq_mask_d[fq_tail_d]  = br_mask_update(s2_q[p].mask, br_update_i);
        fq_tail_d             = fq_tail_d + 1'b1;
      end
    end
    if (flush_i) begin
      fq_valid_d = '0;
      fq_head_d  = '0;
      fq_tail_d  = '0;
    end
  end

  // The check of the head fence is registered: its inputs (the LQ's oldest pending load, the SQ
  // head) would otherwise run through the replay choice into the AG request. For one fence the
  // check can only turn from false to true (older loads only reach LqDone, older stores only
  // leave the SQ), so last cycle's answer still holds; it is dropped when the head moves, is
  // killed or flushed, and the next head is checked a cycle later. A fence that enters the empty
  // queue from DC2 (its DC1 check failed) is the head in the next cycle and is checked in its DC2
  // cycle, so the registered DC1 check delays a fence's completion by one cycle at most. A push
  // is live (not flushed, not killed): its check is all that is needed.
  always_comb begin : fq_ok_next
    logic entered;
    fq_ok_d = fq_valid_q[fq_head_q] && !br_killed(fq_mask_q[fq_head_q], br_update_i) && !fq_pop &&
        !flush_i && fence_ok(fq_sq_q[fq_head_q], fq_rob_q[fq_head_q]);
    entered = 1'b0;
    if (!(|fq_valid_q) && (fq_head_q == fq_tail_q)) begin
      for (int unsigned p = 0; p < NumAgus; p++) begin
        if (fq_push[p] && !entered) begin
          fq_ok_d = fence_ok_s2[p];
          entered = 1'b1;
        end
      end
    end
  end

  assign fq_head_ok = fq_valid_q[fq_head_q] && fq_ok_q;

  // ---------------------------------------------------------------------------------------------
  // Issue back-pressure: a fence stops every pipe; so does an LR, SC or AMO from AG until the
  // head sequencer has performed it (the issue queue selects nothing younger while it is in
  // RF, and the sequencer's busy_o follows its DC2 pass without a gap), so no younger memory
  // micro-op is performed before it (acquire; every one is treated as aq and rl). Internal
  // work and deferred completions free the last pipe.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : head_op_in_pipe
    head_op_ag12 = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      head_op_ag12 |= mem_issue_i[p].valid && (mem_issue_i[p].uop.fu == FuAmo);
      head_op_ag12 |= s1_vld_q[p] && (s1_q[p].op == PipeAmo);
      head_op_ag12 |= s2_vld_q[p] && (s2_q[p].op == PipeAmo);
    end
  end

  always_comb begin : ready_out
    logic fence_block;
    logic int_want;
    fence_block = (|fq_valid_q) || lsu_block || head_op_ag12;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      fence_block |= mem_issue_i[p].valid && (mem_issue_i[p].uop.fu == FuFence);
      fence_block |= s1_vld_q[p] && (s1_q[p].op == PipeFence);
      fence_block |= s2_vld_q[p] && (s2_q[p].op == PipeFence);
    end
    int_want = repl_valid[0] || drain_urgent || sq_cpl_valid || pf_valid_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      agu_ready_o[p] = !fence_block && !((p == Last) && int_want);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Device accesses: one at a time; a store (committed, SQ head) or the load at the ROB head
  // ---------------------------------------------------------------------------------------------
  always_comb begin : dev_port
    dev_req_o   = '0;
    dev_ld_take = 1'b0;
    if (hu_dev_take) begin
      dev_req_o.valid = 1'b1;
      dev_req_o.we    = 1'b1;
      dev_req_o.addr  = hu_dev_pa;
      dev_req_o.size  = hu_size;
      dev_req_o.be    = hu_pass_be;
      dev_req_o.wdata = hu_data;
    end else if (dev_ready_i && !dev_ld_out_q && dev_ld_valid && !dev_ld_split && sq_drained &&
                 !hu_busy && !flush_i) begin
      dev_req_o.valid = 1'b1;
      dev_req_o.addr  = dev_ld_pa;
      dev_req_o.size  = dev_ld_size;
      dev_ld_take     = 1'b1;
    end
    dev_ld_rsp = dev_rsp_i.valid && !dev_rsp_i.we && !dev_ld_drop_q && !flush_i;
    dev_ld_out_d = dev_ld_out_q;
    dev_ld_drop_d = dev_ld_drop_q;
    if (dev_ld_take) dev_ld_out_d = 1'b1;
    if (flush_i && (dev_ld_out_q || dev_ld_take)) dev_ld_drop_d = 1'b1;
    if (dev_rsp_i.valid && !dev_rsp_i.we) begin
      dev_ld_out_d  = 1'b0;
      dev_ld_drop_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // FENCE.I: once every store is written and the pipes are empty, elm_dcache writes back every
  // dirty line; sq_drained_o waits for it, so the I-cache is invalidated only after memory holds
  // the stored code.
  // ---------------------------------------------------------------------------------------------
  logic clean_q, clean_d;

  always_comb begin : clean_next
    clean_d = clean_q;
    if (clean_req_i && hu_quiet && hu_pipes_empty && sq_drained && !hu_busy) begin
      clean_d = 1'b1;
    end
    if (!clean_req_i) clean_d = 1'b0;
  end

  assign dc_clean_req_o = clean_q && clean_req_i;
  assign sq_drained_o   = sq_drained && (!clean_req_i || (clean_q && dc_clean_done_i));

  // ---------------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------------
  // Virtual page numbers of the LQ entries, for the completions of replays. With the last
  // pipe's DC2 empty, its port reads the crossing load at the LQ head for the head sequencer.
  // That port's entry and page offset come from registers loaded a cycle ahead, with the DC2
  // payload's (as s2_q) or, while the head sequencer takes or holds an operation, the LQ
  // head's: the DC2 completion's address fields start at flops, not at the LQ head pointer,
  // its fan-out and the head entry's address select. The head sequencer reads only while the
  // pipes are empty in its drain, with its load at the LQ head, which stays there until that
  // load retires (it is the ROB head and not done): the registered head is the head then.
  lq_idx_t                       va_last_idx_q;  // entry the last port reads
  logic    [PageOffsetWidth-1:0] va_last_off_q;  // page offset it appends
  logic                          va_last_en;

  assign va_last_en = s2_vld_d[Last] || hu_busy || hu_ld_take;

  always_ff @(posedge clk_i) begin : va_last_regs
    if (va_last_en) begin
      va_last_idx_q <= s2_vld_d[Last] ? s1x[Last].lq_idx : lq_head_idx;
      va_last_off_q <= s2_vld_d[Last] ? s1x[Last].pa[PageOffsetWidth-1:0] :
          dev_ld_pa[PageOffsetWidth-1:0];
    end
  end

  always_comb begin : lq_va_read
    for (int unsigned p = 0; p < NumAgus; p++) begin
      lq_va_ridx[p] = s2_q[p].lq_idx;
      lq_va_off[p]  = s2_q[p].pa[PageOffsetWidth-1:0];
    end
    lq_va_ridx[Last] = va_last_idx_q;
    lq_va_off[Last]  = va_last_off_q;
  end

  assign hu_ld_va = lq_va[Last];

  elm_mmu_lq_va #(
      .Cfg(Cfg)
  ) u_lq_va (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (lq_ag_valid),
      .widx_i(lq_ag_idx),
      .va_i  (lq_ag_va),
      .ridx_i(lq_va_ridx),
      .off_i (lq_va_off),
      .va_o  (lq_va),
      .aidx_i(xl_va_idx),
      .aoff_i(xl_va_off),
      .ava_o (xl_va)
  );

  elm_lsu_lq #(
      .Cfg  (Cfg),
      .SsitW(SsitW)
  ) u_lq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dis_valid_i     (dis_valid_i),
      .dis_uops_i      (dis_uops_i),
      .sq_tail_pos_i   (sq_tail_pos),
      .dis_pred_valid_i(ssp_pred_valid),
      .dis_pred_pos_i  (ssp_pred_pos),
      .dis_pc_idx_i    (ssp_pc_idx),
      .sq_unres_i      (sq_ent_unres),
      .sq_phase_i      (sq_ent_phase),
      .ent_pred_wait_o (lq_ent_pred_wait),
      .ent_pc_idx_o    (lq_ent_pc_idx),
      .tail_pos_o      (lq_tail_pos),
      .free_o          (lq_free_o),
      .br_update_i     (br_update_i),
      .flush_i         (flush_i),
      .retire_i        (commit_i.ld_count),
      .ag_valid_i      (lq_wr_valid),
      .ag_idx_i        (lq_idx_of(s1_q)),
      .ag_pa_i         (pa_of(s1x)),
      .ag_addr_ok_i    (lq_wr_ok),
      .ag_dev_i        (dev_of(s1x)),
      .ag_split_i      (split_of(s1x)),
      .ent_sq_pos_o    (lq_ent_sq_pos),
      .ent_viol_o      (lq_ent_viol),
      .ent_live_o      (lq_ent_live),
      .repl_valid_o    (repl_valid),
      .repl_idx_o      (repl_idx),
      .repl_pa_o       (repl_pa),
      .repl_size_o     (repl_size),
      .repl_signed_o   (repl_signed),
      .repl_fp_o       (repl_fp),
      .repl_has_rd_o   (repl_has_rd),
      .repl_pdst_o     (repl_pdst),
      .repl_rob_o      (repl_rob),
      .repl_sq_pos_o   (repl_sq_pos),
      .repl_mask_o     (repl_mask),
      .repl_dev_o      (repl_dev),
      .repl_take_i     (repl_take),
      .res_valid_i     (lq_res_valid),
      .res_idx_i       (lq_res_idx),
      .res_state_i     (lq_res_state),
      .res_mshr_i      (lq_res_mshr),
      .res_tlb_wait_i  (lq_res_tlb_wait),
      .res_tlb_st_i    (s2_tlb_st_q),
      .res_tlb_slot_i  (s2_tlb_slot_q),
      .viol_set_i      (viol_set),
      .viol_set_idx_i  (viol_set_idx),
      .dc_status_i     (dc_status_i),
      .dtlb_status_i   (dtlb_status_i),
      .ent_xl_o        (lq_ent_xl),
      .tlb_wait_o      (dtlb_wait_o),
      .st_valid_i      (st_search),
      .st_pa_i         (pa_of(s1x)),
      .st_be_i         (be_of(s1_q)),
      .st_lq_pos_i     (lq_pos_of(s1_q)),
      .in_dc2_i        (in_dc2),
      .viol_valid_o    (lq_viol_valid),
      .viol_idx_o      (lq_viol_idx),
      .viol_rob_o      (lq_viol_rob),
      .head_valid_i    (commit_i.head_valid),
      .head_idx_i      (commit_i.head_idx),
      .head_idx_next_i (commit_i.head_idx_next),
      .ent_rob_head_o  (lq_ent_rob_head),
      .dev_ld_valid_o  (dev_ld_valid),
      .dev_ld_split_o  (dev_ld_split),
      .dev_ld_pa_o     (dev_ld_pa),
      .dev_ld_size_o   (dev_ld_size),
      .head_signed_o   (lq_head_signed),
      .head_fp_o       (lq_head_fp),
      .head_has_rd_o   (lq_head_has_rd),
      .head_pdst_o     (lq_head_pdst),
      .head_idx_o      (lq_head_idx),
      .dev_ld_take_i   (dev_ld_take || hu_ld_take),
      .dev_ld_rsp_i    (dev_ld_rsp),
      .snoop_valid_i   (snoop_inv_i.valid),
      .snoop_line_i    (snoop_inv_i.line),
      .snoop_mark_o    (lq_snoop_mark),
      .dc1_ld_valid_i  (snp1_valid),
      .dc1_ld_idx_i    (lq_idx_of(s1_q)),
      .dc1_ld_pa_i     (pa_of(s1x)),
      .dc2_ld_valid_i  (snp2_valid),
      .dc2_ld_idx_i    (lq_idx_of(s2_q)),
      .dc2_ld_nopa_i   (snp2_nopa),
      .dc2_ld_hit_i    (snp2_hit),
      .ad_lock_valid_i (ad_lock_valid_i),
      .ad_lock_line_i  (ad_lock_line_i),
      .pend_valid_o    (lq_pend_valid),
      .pend_rob_o      (lq_pend_rob)
  );

  // Loads in the pipe for the LQ's load-load search on line invalidations: a DC1 load whose
  // lookup was sent (its tag compare is in this cycle, its DC2 returns what it saw) and every DC2
  // load pass, with whether it read the cache (DcHit: the D-cache's answer, late in the cycle)
  // and whether its translation missed (it parks, its address is not known).
  always_comb begin : snoop_pipes
    for (int unsigned p = 0; p < NumAgus; p++) begin
      snp1_valid[p] = s1_vld_q[p] && (s1_q[p].op == PipeLoad) && !s1_q[p].exc_valid &&
          !s1_q[p].dev && !s1_q[p].split;
      snp2_valid[p] = s2_vld_q[p] && (s2_q[p].op == PipeLoad);
      snp2_nopa[p] = s2_q[p].exc_valid && s2_q[p].xl_retry;
      snp2_hit[p] = dc2_rsp[p].valid && (dc2_rsp[p].status == DcHit) && !s2_q[p].exc_valid;
    end
  end

  // One pulse per cycle with an ordering mark, and per invalidation that marked loads.
  always_comb begin : event_pulses
    ev_viol_o = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) ev_viol_o |= viol_set[p];
    ev_snoop_o = lq_snoop_mark;
  end

  // ---------------------------------------------------------------------------------------------
  // Store-set dependence prediction (elm_lsu_ssp): looked up at dispatch, trained by the
  // ordering marks of stores (one per cycle, the lowest pipe).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : ssp_ports
    for (int unsigned d = 0; d < Cfg.decode_width; d++) begin
      ssp_dis_valid[d] = dis_valid_i[d] && !flush_i &&
          !br_killed(dis_uops_i[d].br_mask, br_update_i);
      ssp_dis_sq_pos[d] = pos_of_idx(QIdxWidth'(dis_uops_i[d].sq_idx), sq_tail_pos);
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ssp_ag_pc[p]     = mem_issue_i[p].uop.pc;
      ssp_res_valid[p] = sq_ex_valid[p] && (s1_q[p].op == PipeStore);
      ssp_res_pos[p]   = qpos_t'(s1_q[p].sq_idx);
    end
    ssp_train    = 1'b0;
    ssp_train_ld = '0;
    ssp_train_st = '0;
    for (int p = int'(NumAgus) - 1; p >= 0; p--) begin
      if (viol_set[p] && (s2_q[p].op == PipeStore)) begin
        ssp_train    = 1'b1;
        ssp_train_ld = lq_ent_pc_idx[viol_set_idx[p][elm_cfg_pkg::idx_width(NumLq)-1:0]];
        ssp_train_st = s2_q[p].pc_idx[SsitW-1:0];
      end
    end
  end

  elm_lsu_ssp #(
      .Cfg        (Cfg),
      .SsitEntries(SsitEntries),
      .NumSets    (NumSets)
  ) u_ssp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dis_valid_i     (ssp_dis_valid),
      .dis_uops_i      (dis_uops_i),
      .dis_sq_pos_i    (ssp_dis_sq_pos),
      .dis_pred_valid_o(ssp_pred_valid),
      .dis_pred_pos_o  (ssp_pred_pos),
      .dis_pc_idx_o    (ssp_pc_idx),
      .st_res_valid_i  (ssp_res_valid),
      .st_res_pos_i    (ssp_res_pos),
      .clear_lfst_i    (flush_i || (br_update_i.valid && br_update_i.mispredict)),
      .train_valid_i   (ssp_train),
      .train_ld_idx_i  (ssp_train_ld),
      .train_st_idx_i  (ssp_train_st),
      .ag_pc_i         (ssp_ag_pc),
      .ag_pc_idx_o     (ag_pc_idx)
  );

  elm_lsu_sq #(
      .Cfg(Cfg)
  ) u_sq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dis_valid_i      (dis_valid_i),
      .dis_uops_i       (dis_uops_i),
      .lq_tail_pos_i    (lq_tail_pos),
      .tail_pos_o       (sq_tail_pos),
      .free_o           (sq_free_o),
      .br_update_i      (br_update_i),
      .flush_i          (flush_i),
      .st_commit_i      (commit_i.st_valid),
      .head_idx_i       (commit_i.head_idx),
      .head_idx_next_i  (commit_i.head_idx_next),
      .ent_rob_head_o   (sq_ent_rob_head),
      .ex_valid_i       (sq_ex_valid),
      .ex_idx_i         (sq_idx_of(s1_q)),
      .ex_pa_i          (pa_of(s1x)),
      .ex_be_i          (be_of(s1_q)),
      .ex_data_i        (wdata_of(s1_q)),
      .ex_size_i        (size_of(s1_q)),
      .ex_dev_i         (dev_of(s1x)),
      .ex_hd_i          (hd_of(s1x)),
      .ex_be_hi_i       (be_hi_of(s1_q)),
      .ex_nop_i         (sq_ex_nop),
      .ex_va_i          (va_of(s1_q)),
      .ent_lq_pos_o     (sq_ent_lq_pos),
      .ent_unres_o      (sq_ent_unres),
      .ent_phase_o      (sq_ent_phase),
      .fwd_valid_i      (fwd_search),
      .fwd_pa_i         (pa_of(s1x)),
      .fwd_pos_i        (sq_pos_of(s1_q)),
      .fwd_sel_o        (fwd_sel_d),
      .fwd_sel_i        (fwd_sel_q),
      .fwd_data_o       (fwd_data),
      .fwd_mask_o       (fwd_mask),
      .drain_valid_o    (drain_valid),
      .drain_idx_o      (drain_idx),
      .drain_pa_o       (drain_pa),
      .drain_be_o       (drain_be),
      .drain_data_o     (drain_data),
      .drain_take_i     (drain_take_any),
      .drain_fail_i     (drain_fail),
      .drain_fail_idx_i (drain_fail_idx),
      .drain_fail_st_i  (drain_fail_st),
      .drain_fail_mshr_i(drain_fail_mshr),
      .drain_done_i     (drain_dc3_q),
      .mshr_busy_i      (dc_status_i.busy),
      .mshr_avail_i     (dc_status_i.mshr_avail),
      .hd_valid_o       (sq_hd_valid),
      .hd_dev_o         (sq_hd_dev),
      .hd_rob_o         (sq_hd_rob),
      .hd_rob_head_o    (sq_hd_rob_head),
      .hd_pa_o          (sq_hd_pa),
      .hd_va_o          (sq_hd_va),
      .hd_be_o          (sq_hd_be),
      .hd_be_hi_o       (sq_hd_be_hi),
      .hd_data_o        (sq_hd_data),
      .hd_size_o        (sq_hd_size),
      .hd_lq_pos_o      (sq_hd_lq_pos),
      .hd_take_i        (sq_hd_take),
      .cpl_defer_i      (cpl_defer),
      .cpl_defer_idx_i  (sq_idx_of(s2_q)),
      .cpl_valid_o      (sq_cpl_valid),
      .cpl_rob_o        (sq_cpl_rob),
      .cpl_va_o         (sq_cpl_va),
      .cpl_wdata_o      (sq_cpl_wdata),
      .cpl_take_i       (sq_cpl_take),
      .head_idx_o       (sq_head_idx),
      .empty_o          (sq_empty),
      .full_o           (sq_full),
      .head_rob_o       (sq_head_rob),
      .drained_o        (sq_drained)
  );

  // Field extraction of the stage arrays for the queue ports.
  function automatic paddr_t [NumAgus-1:0] pa_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) pa_of[p] = st[p].pa;
  endfunction
  function automatic xlen_t [NumAgus-1:0] va_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) va_of[p] = st[p].va;
  endfunction
  function automatic be_t [NumAgus-1:0] be_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) be_of[p] = st[p].be;
  endfunction
  function automatic be_t [NumAgus-1:0] be_hi_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) be_hi_of[p] = st[p].be_hi;
  endfunction
  function automatic word_t [NumAgus-1:0] wdata_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) wdata_of[p] = st[p].wdata;
  endfunction
  function automatic mem_size_e [NumAgus-1:0] size_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) size_of[p] = st[p].size;
  endfunction
  function automatic logic [NumAgus-1:0] dev_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) dev_of[p] = st[p].dev;
  endfunction
  function automatic logic [NumAgus-1:0] split_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) split_of[p] = st[p].split;
  endfunction
  function automatic logic [NumAgus-1:0] hd_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) hd_of[p] = st[p].hd;
  endfunction
  function automatic lq_idx_t [NumAgus-1:0] lq_idx_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) lq_idx_of[p] = st[p].lq_idx;
  endfunction
  function automatic sq_idx_t [NumAgus-1:0] sq_idx_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) sq_idx_of[p] = st[p].sq_idx;
  endfunction
  function automatic qpos_t [NumAgus-1:0] sq_pos_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) sq_pos_of[p] = st[p].sq_pos;
  endfunction
  function automatic qpos_t [NumAgus-1:0] lq_pos_of(stage_t [NumAgus-1:0] st);
    for (int unsigned p = 0; p < NumAgus; p++) lq_pos_of[p] = st[p].lq_pos;
  endfunction

  assign lq_tail_o = lq_idx_t'(lq_tail_pos[QIdxWidth-1:0]);
  assign sq_tail_o = sq_idx_t'(sq_tail_pos[QIdxWidth-1:0]);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      s1_vld_q      <= '0;
      s1_xl_q       <= '0;
      s2_overlap_q  <= '0;
      s2_vld_q      <= '0;
      dc_kill1_q    <= '0;
      drain_dc3_q   <= 1'b0;
      dev_ld_out_q  <= 1'b0;
      dev_ld_drop_q <= 1'b0;
      rr_drain_q    <= 1'b0;
      pf_valid_q    <= 1'b0;
      pf_active_q   <= 1'b0;
      pf_next_q     <= '0;
      pf_last_q     <= '0;
      fq_valid_q    <= '0;
      fq_head_q     <= '0;
      fq_tail_q     <= '0;
      fq_mask_q     <= '0;
      fq_ok_q       <= 1'b0;
      fence_ok_s2_q <= '0;
      clean_q       <= 1'b0;
    end else begin
      s1_vld_q   <= s1_vld_d;
      s2_vld_q   <= s2_vld_d;
      dc_kill1_q <= dc_kill1_d;
      for (int unsigned p = 0; p < NumAgus; p++) s1_xl_q[p] <= dtlb_req_o[p].valid;
      s2_overlap_q  <= s1_overlap & s2_vld_d;
      drain_dc3_q   <= drain_dc3_d;
      dev_ld_out_q  <= dev_ld_out_d;
      dev_ld_drop_q <= dev_ld_drop_d;
      rr_drain_q    <= rr_drain_d;
      pf_valid_q    <= pf_valid_d;
      pf_active_q   <= pf_active_d;
      pf_next_q     <= pf_next_d;
      pf_last_q     <= pf_last_d;
      fq_valid_q    <= fq_valid_d;
      fq_head_q     <= fq_head_d;
      fq_tail_q     <= fq_tail_d;
      fq_mask_q     <= fq_mask_d;
      fq_ok_q       <= fq_ok_d;
      fence_ok_s2_q <= fence_ok_s1;
      clean_q       <= clean_d;
    end
  end

  // Pipe payloads and the device data register: datapath, loaded under enables.
  always_ff @(posedge clk_i) begin : pipe_regs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      // Micro-TLB answer of the pass entering DC2 (a load parks on it in elm_lsu_dc2).
      if (s2_vld_d[p]) begin
        s2_tlb_st_q[p]   <= dtlb_rsp_i[p].status;
        s2_tlb_slot_q[p] <= dtlb_rsp_i[p].slot;
      end
      if (s1_vld_d[p]) begin
        s1_q[p]        <= agx[p];
        s1_q[p].squash <= s1_squash_d[p];
      end
      if (s2_vld_d[p]) begin
        s2_q[p]        <= s1x[p];
        s2_q[p].mask   <= s2_mask_d[p];
        s2_q[p].squash <= s2_squash_d[p];
        fwd_sel_q[p]   <= fwd_sel_d[p];
        viol_vld_q[p]  <= viol_vld_d[p];
        viol_idx_q[p]  <= viol_idx_d[p];
        viol_rob_q[p]  <= viol_rob_d[p];
      end
    end
    if (dev_ld_rsp) begin
      dev_data_q <= dev_rsp_i.rdata;
      dev_err_q  <= dev_rsp_i.err;
    end
  end

  always_ff @(posedge clk_i) begin : fence_regs
    logic [FenceW-1:0] slot;
    slot = fq_tail_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (fq_push[p]) begin
        fq_rob_q[slot] <= s2_q[p].rob;
        fq_sq_q[slot]  <= s2_q[p].sq_idx;
        slot = slot + 1'b1;
      end
    end
  end

  // Commit's next-cycle permission is not used: the LQ's and SQ's ROB-head flags compare the
  // index only (nonspec needs no permission), and each decision at the head ANDs the registered
  // permission after the flag's select.
  logic unused_head_valid_next;
  assign unused_head_valid_next = commit_i.head_valid_next;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_lsu: Cfg.num_agus must be in 1..MaxAgus");
  end
  if (!elm_cfg_pkg::is_pow2(FenceDepth)) begin : gen_chk_fence
    $fatal(1, "elm_lsu: the fence queue depth 4 * Cfg.num_agus must be a power of two");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_pipe
    a_ready_honoured :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !agu_ready_o[gp] |-> ##2 !mem_issue_i[gp].valid)
    else $error("elm_lsu: micro-op arrived in a slot reserved by agu_ready low");
    a_res_cancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ld_res_o[gp].valid && ld_cancel_o[gp].valid))
    else $error("elm_lsu: load result and cancel in the same cycle");
  end
  // Nothing selected after a FENCE reaches AG while the fence travels or waits: the issue
  // queue selects nothing younger in the fence's select and RF cycles, agu_ready_o after.
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_fence_order
    a_fence_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((|fq_valid_q) || fence_in_s12()) |-> !mem_issue_i[gp].valid)
    else $error("elm_lsu: a memory micro-op reached AG behind an unsatisfied FENCE");
  end
  // Acquire: while an LR, SC or AMO travels from AG to the head sequencer and until the
  // sequencer has performed it, no load is in DC2 (every load in flight is younger: the
  // operation is at the ROB head).
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_head_op_order
    a_head_op_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (head_op_ag12 || (hu_busy && (hu_kind inside {HkLr, HkSc, HkAmo}))) |->
        !(s2_vld_q[gp] && (s2_q[gp].op == PipeLoad)))
    else $error("elm_lsu: a load was performed ahead of an older LR, SC or AMO");
  end
  // The registered check of the head fence still holds in the cycle it is used. A flush cycle
  // is left out: commit's head index has already moved then, so the check recomputed against it
  // says nothing, and the fence's pop is gated by the flush (nothing completes).
  a_fence_ok_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fq_head_ok && !flush_i) |-> fence_ok(
      fq_sq_q[fq_head_q], fq_rob_q[fq_head_q]
  ))
  else $error("elm_lsu: the head fence completes while an older load or store is pending");
  // Every load older than a fence in DC1 has a live LQ entry: the entries from the LQ head up to
  // the fence's LQ index (the first younger load's entry) are live. Equal indices stand for
  // an empty range (no older load left), or for a full queue of older loads, which are live.
  logic [NumAgus-1:0] chk_fence_s1;  // a live fence in DC1
  logic [NumAgus-1:0] chk_ld_missing;  // ... and an entry of an older load is not live
  always_comb begin : chk_fence_alloc
    for (int unsigned p = 0; p < NumAgus; p++) begin
      int unsigned h;
      int unsigned f;
      h = 32'(lq_head_idx);
      f = 32'(s1_q[p].lq_idx);
      chk_fence_s1[p] = s1_vld_q[p] && (s1_q[p].op == PipeFence) && !flush_i &&
          !br_killed(s1_q[p].mask, br_update_i);
      chk_ld_missing[p] = 1'b0;
      for (int unsigned e = 0; e < NumLq; e++) begin
        logic older;
        older = (h <= f) ? ((e >= h) && (e < f)) : ((e >= h) || (e < f));
        if (older && !lq_ent_live[e]) chk_ld_missing[p] = 1'b1;
      end
    end
  end
  // The DC1 check still holds in DC2, where it completes the fence: a check one cycle old only
  // delays a fence, never completes it early. Its premise: every load older than a fence in DC1
  // already has its LQ entry, and a load leaves LqDone only with its entry (elm_lsu_lq,
  // a_done_kept).
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_fence_dc1
    a_fence_dc1_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_vld_q[gp] && (s2_q[gp].op == PipeFence) && cpl[gp].valid) |-> fence_ok_s2[gp])
    else $error("elm_lsu: a fence completes in DC2 while an older load or store is pending");
    a_fence_loads_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_fence_s1[gp] |-> !chk_ld_missing[gp])
    else $error("elm_lsu: a load older than a fence in DC1 has no live LQ entry");
  end
  // A committed store is older than any fence that has not retired: no fence completes, from
  // DC2 or from the fence queue, while one is left in the SQ.
  a_fence_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_cpl() |-> sq_drained)
  else $error("elm_lsu: a fence completes while a committed store is still in the SQ");
  a_fence_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|fq_push) |-> !fq_valid_q[fq_tail_q])
  else $error("elm_lsu: fence queue overflow");
  a_one_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain_vec()))
  else $error("elm_lsu: more than one drain per cycle");
  a_one_drain_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drain_take && sd_take))
  else $error("elm_lsu: a pipe drain and a free-port drain start in one cycle");
  a_one_drain_dc2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sd2_vld_q && drain_in_dc2()))
  else $error("elm_lsu: two drains in DC2 in one cycle");
  a_free_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sd_take |-> !ag_dc_req[sd_pipe].valid)
  else $error("elm_lsu: a free-port drain on a lookup port in use");
  a_dev_req_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_req_o.valid |-> dev_ready_i)
  else $error("elm_lsu: device request while the port is busy");
  // A lookup of the pipe's own operation whose DC1 translation failed (fault, PMP, micro-TLB
  // miss) or lies outside main memory is killed in DC2, also when DC1 dropped the operation
  // (flush, mispredict): the D-cache allocates nothing for it and reads no device space.
  logic [NumAgus-1:0] chk_look_q;  // the AG stage's own lookup of the pipe is in DC1
  logic [NumAgus-1:0] chk_bad_pa;  // its DC1 translation failed or is outside main memory
  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_look_regs
    if (!rst_ni) begin
      chk_look_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumAgus; p++) chk_look_q[p] <= ag_dc_req[p].valid;
    end
  end
  always_comb begin : chk_pa
    for (int unsigned p = 0; p < NumAgus; p++) begin
      chk_bad_pa[p] = (dtlb_rsp_i[p].status != TlbHit) ||
          !elm_cfg_pkg::in_mem(Cfg, 64'(dtlb_rsp_i[p].pa));
    end
  end
  // The last port's registered entry and offset are the ones the combinational select gave:
  // the DC2 load's in DC2, and the LQ head's while the head sequencer may read its load's VA.
  a_va_last_dc2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_vld_q[Last] |->
    ((va_last_idx_q == s2_q[Last].lq_idx) &&
     (va_last_off_q == s2_q[Last].pa[PageOffsetWidth-1:0])))
  else $error("elm_lsu: last VA port does not read the load in DC2");
  a_va_last_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hu_busy && (hu_kind == HkLdSplit) && hu_pipes_empty) |->
      ((va_last_idx_q == lq_head_idx) && (va_last_off_q == dev_ld_pa[PageOffsetWidth-1:0])))
  else $error("elm_lsu: last VA port does not read the crossing load at the LQ head");
  // A translated replay's lookup is nonspec exactly when its load is the ROB head: the LQ's
  // registered flag of the entry equals the compare it replaces.
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_xl_nonspec
    a_xl_nonspec_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xl_repl[gp] |-> (dtlb_req_o[gp].nonspec == (ag[gp].rob == commit_i.head_idx)))
    else $error("elm_lsu: nonspec of a translated replay differs from the head compare");
  end
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_dc1_kill
    a_dc1_kill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chk_look_q[gp] && s1_xl_q[gp] && chk_bad_pa[gp]) |=> dc_kill_o[gp])
    else $error("elm_lsu: D-cache lookup of a faulting, unmapped or device address not killed");
  end
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic fence_in_s12();
    fence_in_s12 = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      fence_in_s12 |= (s1_vld_q[p] && (s1_q[p].op == PipeFence)) ||
          (s2_vld_q[p] && (s2_q[p].op == PipeFence));
    end
  endfunction

  function automatic logic fence_cpl();
    fence_cpl = fq_pop;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      fence_cpl |= s2_vld_q[p] && (s2_q[p].op == PipeFence) && cpl[p].valid;
    end
  endfunction

  function automatic logic drain_in_dc2();
    drain_in_dc2 = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      drain_in_dc2 |= s2_vld_q[p] && (s2_q[p].op == PipeDrain);
    end
  endfunction

  function automatic logic [NumAgus-1:0] drain_vec();
    for (int unsigned p = 0; p < NumAgus; p++) begin
      drain_vec[p] = ag_valid[p] && (ag[p].op == PipeDrain);
    end
  endfunction
`endif

endmodule : elm_lsu
