// elm_frontend: front end of the core: next PC, gshare, BTB, return stack, RVC realignment,
// resume buffer and instruction fetch queue.
//
// Function: F0 selects the next window address (commit_redirect > br_redirect or resume-buffer
//   hit > F3 correction > F2 miss retry > F1 predicted-taken target > sequential window) and
//   reads the I-cache, BTB and gshare. F1 predicts the window from the BTB and gshare reads and
//   redirects F0 in the same cycle. F2 takes the cache response (or the block-buffer head),
//   extracts up to PushWidth instructions into the fetch queue and registers a correction (F3)
//   when F1's prediction does not name an instruction. Decode takes up to Cfg.fetch_width
//   instructions per cycle from the queue, from any number of windows.
// Latency: a BTB-predicted taken branch costs no bubble; redirect to the first instruction
//   offered to decode: 3 cycles on an I-cache hit, 2 with a resume-buffer hit.
// Handshakes: ic_req_o.valid/ic_ready_i; ic_kill_o drops the cache's F1 request; the cache
//   answers two cycles after acceptance. fetch_slots_o[0].valid (= fetch_valid_o) and
//   fetch_ready_i: every offered slot is taken. br_redirect_i/commit_redirect_i/bp_update_i/
//   br_update_i are one-cycle events from registers; rob_head_* is the ROB head, registered.
module elm_frontend
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                              clk_i,              // core clock
    input  logic                              rst_ni,             // asynchronous reset, active low
    // ---- Static configuration ------------------------------------------------------------------
    input  xlen_t                             boot_addr_i,        // reset PC
    // ---- I-cache -------------------------------------------------------------------------------
    output icache_req_t                       ic_req_o,           // fetch request (F0)
    input  logic                              ic_ready_i,         // request accepted
    output logic                              ic_kill_o,          // drop the request in F1
    input  icache_rsp_t                       ic_rsp_i,           // response (F2)
    input  logic        [       WinGrans-1:0] ic_pmp_fault_i,     // with it: granules failing PMP
    // ---- Decode --------------------------------------------------------------------------------
    output logic                              fetch_valid_o,      // slot 0 is offered
    input  logic                              fetch_ready_i,      // decode takes the offered slots
    output fetch_slot_t [Cfg.fetch_width-1:0] fetch_slots_o,      // oldest queued instructions
    // ---- Redirects and training ----------------------------------------------------------------
    input  redirect_t                         br_redirect_i,      // branch mispredict
    input  redirect_t                         commit_redirect_i,  // trap, flush (wins)
    input  bp_update_t                        bp_update_i,        // resolution, for training
    input  br_update_t                        br_update_i,        // resolution broadcast
    // ---- Oldest instruction in flight ----------------------------------------------------------
    input  logic                              rob_head_valid_i,   // the ROB is not empty
    input  bp_meta_t                          rob_head_bp_meta_i  // predictor state of its head
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned WinBytes = Cfg.fetch_bytes;
  localparam int unsigned WinParcels = WinBytes / 2;
  localparam int unsigned WinOffWidth = $clog2(WinBytes);
  localparam int unsigned NumHalves = elm_cfg_pkg::fetch_halves(Cfg);
  localparam int unsigned PushWidth = 2 * FetchWidth;
  localparam int unsigned PushCountWidth = $clog2(PushWidth + 1);
  localparam int unsigned FqDepth = Cfg.fetch_queue_entries * FetchWidth;
  localparam int unsigned GhistWidth = elm_cfg_pkg::ghist_width(Cfg);
  localparam int unsigned BlockBufDepth = 3;  // responses in flight plus one stalled in F2
  localparam int unsigned BbPtrWidth = 2;
  localparam int unsigned BbCountWidth = 2;
  localparam ghist_t GhistMask = ghist_t'((2 ** GhistWidth) - 1);  // bits of this gshare

  typedef logic [BbPtrWidth-1:0] bb_ptr_t;
  typedef logic [BbCountWidth-1:0] bb_count_t;
  typedef logic [PushCountWidth-1:0] push_count_t;

  // Address helpers: a window is aligned to WinBytes; its parcel index is the address's.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xlen_t win_base(xlen_t a);
    return {a[XLen-1:WinOffWidth], WinOffWidth'(0)};
  endfunction

  function automatic xlen_t win_next(xlen_t a);
    return {a[XLen-1:WinOffWidth] + 1'b1, WinOffWidth'(0)};
  endfunction

  function automatic wparcel_t win_parcel(xlen_t a);
    return wparcel_t'(a[WinOffWidth-1:1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Redirect selection
  // ---------------------------------------------------------------------------------------------
  logic      ext_any;  // a redirect from the back end this cycle
  logic      ext_commit;  // commit_redirect_i (wins)
  logic      ext_br;  // br_redirect_i alone
  logic      ext_repair;  // ... with predictor state
  redirect_t ext;  // the winning redirect

  assign ext_commit = commit_redirect_i.valid;
  assign ext_br     = br_redirect_i.valid && !commit_redirect_i.valid;
  assign ext_any    = commit_redirect_i.valid || br_redirect_i.valid;
  assign ext        = ext_commit ? commit_redirect_i : br_redirect_i;
  assign ext_repair = ext_any && ext.from_branch;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic                           started_q;  // first request made since reset (pc_q valid)
  xlen_t                          pc_q;  // next sequential fetch address
  xlen_t                          pc_d;
  logic                           stop_q;  // a fault slot was sent: fetch waits for a redirect
  logic                           stop_d;
  ghist_t                         ghist_q;  // speculative global history
  ghist_t                         ghist_d;
  fe_pend_t                       pend_q;  // low parcel of a crossing 32-bit instruction
  fe_pend_t                       pend_d;
  logic                           off_valid_q;  // F2 window partly sent: continue at off_q
  logic                           off_valid_d;
  wparcel_t                       off_q;
  wparcel_t                       off_d;
  fe_f3_t                         f3_q;  // registered F2 redirect, acting this cycle
  fe_f3_t                         f3_d;

  // Requests in flight: F1 (accepted last cycle), F2 (response this cycle).
  logic                           f1_valid_q;
  xlen_t                          f1_vaddr_q;
  ghist_t                         f1_ghist_q;
  logic                           f2_valid_q;
  xlen_t                          f2_vaddr_q;
  ghist_t                         f2_ghist_q;
  fe_pred_t                       f2_pred_q;
  ras_state_t                     f2_ras_q;

  // Block buffer.
  fe_block_t  [BlockBufDepth-1:0] bb_q;
  bb_count_t                      bb_cnt_q;
  bb_count_t                      bb_cnt_d;
  bb_ptr_t                        bb_rd_q;
  bb_ptr_t                        bb_rd_d;
  bb_ptr_t                        bb_wr_q;
  bb_ptr_t                        bb_wr_d;
  logic                           bb_load;  // write one entry
  bb_ptr_t                        bb_load_idx;
  fe_block_t                      bb_load_blk;

  function automatic bb_ptr_t bb_inc(bb_ptr_t p);
    return (p == bb_ptr_t'(BlockBufDepth - 1)) ? '0 : p + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Predictor components
  // ---------------------------------------------------------------------------------------------
  logic                       req_accept;  // F0 request accepted by the cache
  xlen_t                      pc_sel;  // F0 fetch address
  ghist_t                     rd_ghist;  // history of the F0 gshare read
  logic       [  BtbWays-1:0] btb_hit;
  wparcel_t   [  BtbWays-1:0] btb_off;
  cf_kind_e   [  BtbWays-1:0] btb_kind;
  logic       [  BtbWays-1:0] btb_rvc;
  xlen_t      [  BtbWays-1:0] btb_target;
  logic       [GsRowBits-1:0] gs_row;
  bp_update_t                 upd_train;  // update of a branch on the correct path

  // Training waits until every older branch has resolved; a branch killed by an older
  // mispredict or squashed by a commit flush never trains.
  elm_fe_upd_buf #(
      .NumEntries(Cfg.checkpoints)
  ) u_upd_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_i      (bp_update_i),
      .br_update_i(br_update_i),
      .flush_i    (commit_redirect_i.valid),
      .upd_o      (upd_train)
  );

  elm_fe_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (req_accept),
      .rd_pc_i  (pc_sel),
      .hit_o    (btb_hit),
      .off_o    (btb_off),
      .kind_o   (btb_kind),
      .rvc_o    (btb_rvc),
      .target_o (btb_target),
      .upd_i    (upd_train),
      .upd_rvc_i(upd_train.rvc)
  );

  elm_fe_gshare #(
      .Cfg(Cfg)
  ) u_gshare (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (req_accept),
      .rd_pc_i   (pc_sel),
      .rd_ghist_i(rd_ghist),
      .row_o     (gs_row),
      .upd_i     (upd_train)
  );

  logic       ras_push;
  logic       ras_pop;
  xlen_t      ras_link;
  logic       ras_restore;
  ras_state_t ras_restore_state;
  logic       ras_restore_push;
  logic       ras_restore_pop;
  xlen_t      ras_restore_link;
  ras_state_t ras_state;
  xlen_t      ras_top;
  logic       ras_top_valid;
  logic       ras_push_ok;

  elm_fe_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (ras_push),
      .pop_i          (ras_pop),
      .link_i         (ras_link),
      .restore_i      (ras_restore),
      .restore_state_i(ras_restore_state),
      .restore_push_i (ras_restore_push),
      .restore_pop_i  (ras_restore_pop),
      .restore_link_i (ras_restore_link),
      .safe_valid_i   (rob_head_valid_i),
      .safe_alloc_i   (rob_head_bp_meta_i.ras_alloc),
      .push_ok_o      (ras_push_ok),
      .state_o        (ras_state),
      .top_o          (ras_top),
      .top_valid_o    (ras_top_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // F1: prediction of the window in F1
  // ---------------------------------------------------------------------------------------------
  fe_pred_t f1_pred;
  logic     f1_ras_push;
  logic     f1_ras_pop;
  xlen_t    f1_link;
  xlen_t    f1_base_next;
  logic     f1_live;  // the F1 window is not dropped this cycle
  logic     f1_taken;  // it redirects F0
  logic     f1_ras_wait;  // its call finds the return stack full: fetch it again

  assign f1_base_next = win_next(f1_vaddr_q);

  elm_fe_predict #(
      .WinParcels(WinParcels),
      .GhistBits (GhistWidth)
  ) u_predict (
      .base_i         (win_base(f1_vaddr_q)),
      .base_next_i    (f1_base_next),
      .start_i        (win_parcel(f1_vaddr_q)),
      .ghist_i        (f1_ghist_q),
      .hit_i          (btb_hit),
      .off_i          (btb_off),
      .kind_i         (btb_kind),
      .rvc_i          (btb_rvc),
      .target_i       (btb_target),
      .row_i          (gs_row),
      .ras_top_i      (ras_top),
      .ras_top_valid_i(ras_top_valid),
      .pred_o         (f1_pred),
      .ras_push_o     (f1_ras_push),
      .ras_pop_o      (f1_ras_pop),
      .ras_link_o     (f1_link)
  );

  // ---------------------------------------------------------------------------------------------
  // F2 input: block-buffer head, or the response itself when the buffer is empty
  // ---------------------------------------------------------------------------------------------
  fe_block_t rsp_blk;
  logic      rsp_live;  // a response for a live request
  fe_block_t cur;
  logic      cur_valid;
  logic      cur_from_bb;
  wparcel_t  start;

  // A 32-byte window is used only with both halves (a line being refilled may have one).
  always_comb begin : rsp_block
    rsp_blk             = '0;
    rsp_blk.hit         = ic_rsp_i.hit && (NumHalves == 1 || ic_rsp_i.hi_valid || ic_rsp_i.fault);
    rsp_blk.vaddr       = f2_vaddr_q;
    rsp_blk.data        = (16 * MaxWinParcels)'(ic_rsp_i.data[NumHalves-1:0]);
    rsp_blk.pd_is32     = MaxWinParcels'(ic_rsp_i.pd_is32[WinParcels-1:0]);
    rsp_blk.pd_cf       = ic_rsp_i.pd_cf;
    rsp_blk.fault       = ic_rsp_i.fault;
    rsp_blk.fault_cause = ic_rsp_i.fault_cause;
    rsp_blk.pmp_fault   = ic_pmp_fault_i;
    rsp_blk.pred        = f2_pred_q;
    rsp_blk.ghist       = f2_ghist_q;
    rsp_blk.ras         = f2_ras_q;
    for (int p = WinParcels; p < MaxWinParcels; p++) begin
      rsp_blk.pd_cf[p] = CfNone;
    end
  end

  assign rsp_live    = f2_valid_q && !stop_q;
  assign cur_from_bb = (bb_cnt_q != '0);
  assign cur         = cur_from_bb ? bb_q[bb_rd_q] : rsp_blk;
  assign cur_valid   = cur_from_bb || rsp_live;
  assign start       = off_valid_q ? off_q : win_parcel(cur.vaddr);

  // ---------------------------------------------------------------------------------------------
  // F2: extraction
  // ---------------------------------------------------------------------------------------------
  logic fq_push_ready;
  logic flush_all;  // back-end or F3 redirect: every younger fetch is dropped
  logic f2_go;  // a live window is in F2
  logic f2_retry;  // hit = 0: fetch the same address again
  logic f2_fault;  // fault slot sent
  logic f2_norm;  // slots made from a hit window
  logic f2_consume;  // the window leaves F2
  logic flush;  // the F1 request and the block buffer are dropped

  push_count_t ex_count;
  fetch_slot_t [PushWidth-1:0] ex_slots;
  logic ex_done;
  logic ex_fault;
  wparcel_t ex_next_start;
  fe_pend_t ex_pend;
  ghist_t ex_ghist;
  logic ex_resume;
  xlen_t ex_resume_pc;
  xlen_t ex_resume_next;
  fe_f3_t ex_f3;

  elm_fe_extract #(
      .WinParcels(WinParcels),
      .PushWidth (PushWidth)
  ) u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (f2_norm),
      .blk_i        (cur),
      .start_i      (start),
      .pend_i       (pend_q),
      .ghist_i      (ghist_q),
      .count_o      (ex_count),
      .slots_o      (ex_slots),
      .done_o       (ex_done),
      .fault_o      (ex_fault),
      .next_start_o (ex_next_start),
      .pend_o       (ex_pend),
      .ghist_o      (ex_ghist),
      .resume_o     (ex_resume),
      .resume_pc_o  (ex_resume_pc),
      .resume_next_o(ex_resume_next),
      .f3_o         (ex_f3)
  );

  // F2 outcome. Nothing happens in F2 in a cycle with a back-end or F3 redirect.

  assign flush_all   = ext_any || f3_q.valid;
  assign f2_go       = cur_valid && !flush_all && !stop_q;
  assign f2_retry    = f2_go && !cur.hit;
  assign f2_fault    = f2_go && cur.hit && cur.fault && fq_push_ready;
  assign f2_norm     = f2_go && cur.hit && !cur.fault && fq_push_ready;
  assign f2_consume  = f2_norm && ex_done;
  assign flush       = flush_all || f2_retry || f2_fault;
  assign f1_live     = f1_valid_q && !flush && !stop_q;
  assign f1_taken    = f1_live && f1_pred.taken;
  // A predicted call with Cfg.ras_entries pushes in flight past the ROB head waits: the window
  // is dropped and fetched again (the return stack is not touched) until the head moves on.
  assign f1_ras_wait = f1_taken && f1_ras_push && !ras_push_ok;

  always_comb begin : f3_next
    f3_d = '0;
    if (f2_consume && ex_f3.valid) begin
      f3_d = ex_f3;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Resume buffer
  // ---------------------------------------------------------------------------------------------
  logic      rs_hit;
  logic      rs_use;
  fe_block_t rs_blk;
  xlen_t     rs_next;  // window after the resumed one
  fe_block_t rs_alloc_blk;
  fe_block_t rs_load_blk;

  // The resumed window continues after the branch resolved not taken: its prediction is the
  // second taken branch F1 found in the window, and a taken branch across its end.
  always_comb begin : resume_alloc_block
    rs_alloc_blk                  = cur;
    rs_alloc_blk.vaddr            = ex_resume_pc;
    rs_alloc_blk.pred             = '0;
    rs_alloc_blk.pred.late        = 1'b1;
    rs_alloc_blk.pred.taken       = cur.pred.next;
    rs_alloc_blk.pred.off         = cur.pred.next_off;
    rs_alloc_blk.pred.kind        = cur.pred.next_kind;
    rs_alloc_blk.pred.rvc         = cur.pred.next_rvc;
    rs_alloc_blk.pred.target      = cur.pred.next_target;
    rs_alloc_blk.pred.span        = cur.pred.span;
    rs_alloc_blk.pred.span_kind   = cur.pred.span_kind;
    rs_alloc_blk.pred.span_target = cur.pred.span_target;
  end

  elm_fe_resume #(
      .Cfg(Cfg)
  ) u_resume (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (f2_consume && ex_resume),
      .alloc_blk_i (rs_alloc_blk),
      .alloc_next_i(ex_resume_next),
      .lookup_i    (ext_br),
      .target_i    (br_redirect_i.target),
      .hit_o       (rs_hit),
      .blk_o       (rs_blk),
      .next_o      (rs_next),
      .clear_i     (ext_commit)
  );

  assign rs_use = ext_br && rs_hit;

  // The resumed window follows the repaired branch: its return-stack state is the branch's.
  always_comb begin : resume_load_block
    rs_load_blk               = rs_blk;
    rs_load_blk.ras.tos       = ext.bp_meta.ras_tos;
    rs_load_blk.ras.tos_valid = ext.bp_meta.ras_tos_valid;
    rs_load_blk.ras.alloc     = ext.bp_meta.ras_alloc;
  end

  // ---------------------------------------------------------------------------------------------
  // F0: next PC and request
  // ---------------------------------------------------------------------------------------------
  xlen_t pc_seq;  // address after the last request
  logic  credit_ok;
  logic  issue;

  assign pc_seq = started_q ? pc_q : boot_addr_i;

  always_comb begin : next_pc
    if (ext_commit) begin
      pc_sel = commit_redirect_i.target;
    end else if (ext_br) begin
      pc_sel = rs_use ? rs_next : br_redirect_i.target;
    end else if (f3_q.valid) begin
      pc_sel = f3_q.target;
    end else if (f2_retry) begin
      pc_sel = cur.vaddr;
    end else if (f1_ras_wait) begin
      pc_sel = f1_vaddr_q;
    end else if (f1_taken) begin
      pc_sel = f1_pred.target;
    end else begin
      pc_sel = pc_seq;
    end
  end

  // Every response must find room: buffered windows plus requests in F1 and F2 stay below the
  // buffer depth (after a flush none of them survive).
  assign credit_ok = flush || ((32'(bb_cnt_q) + 32'(f1_valid_q) + 32'(f2_valid_q)) < BlockBufDepth);
  assign issue = (ext_any || (!stop_q && !f2_fault)) && credit_ok;
  assign req_accept = issue && ic_ready_i;

  always_comb begin : req_out
    ic_req_o       = '0;
    ic_req_o.valid = issue;
    ic_req_o.vaddr = {pc_sel[XLen-1:1], 1'b0};  // the cache aligns the window
  end

  assign ic_kill_o = flush || f1_ras_wait;
  assign pc_d      = req_accept ? win_next(pc_sel) : pc_sel;
  // A fault slot stops fetch: from the cache's fault (f2_fault, also the F0 request of this
  // cycle) or from an instruction of a hit window that fails PMP (ex_fault, registered only:
  // the requests still in flight are dropped from the next cycle on).
  assign stop_d    = ext_any ? 1'b0 : ((f2_fault || ex_fault) ? 1'b1 : stop_q);

  // ---------------------------------------------------------------------------------------------
  // History, return stack
  // ---------------------------------------------------------------------------------------------
  ghist_t repair_ghist;

  assign repair_ghist = (ext.cf_kind == CfCond) ?
      {ext.bp_meta.spec_ghist[MaxGhistWidth-2:0], ext.taken} : ext.bp_meta.spec_ghist;
  // The gshare index uses the registered history, or the repaired one in a redirect cycle:
  // the F2 update does not enter the F0 path.
  assign rd_ghist = (ext_repair ? repair_ghist : ghist_q) & GhistMask;

  always_comb begin : hist_next
    ghist_d = ghist_q;
    if (ext_any) begin
      if (ext.from_branch) begin
        ghist_d = repair_ghist;
      end
    end else if (f2_norm) begin
      ghist_d = ex_ghist;
    end
    ghist_d = ghist_d & GhistMask;
  end

  always_comb begin : ras_ops
    ras_restore       = 1'b0;
    ras_restore_state = '0;
    ras_restore_push  = 1'b0;
    ras_restore_pop   = 1'b0;
    ras_restore_link  = ext.link;
    if (ext_repair) begin
      ras_restore                 = 1'b1;
      ras_restore_state.tos       = ext.bp_meta.ras_tos;
      ras_restore_state.tos_valid = ext.bp_meta.ras_tos_valid;
      ras_restore_state.alloc     = ext.bp_meta.ras_alloc;
      ras_restore_push            = (ext.cf_kind == CfCall) || (ext.cf_kind == CfCallRet);
      ras_restore_pop             = (ext.cf_kind == CfReturn) || (ext.cf_kind == CfCallRet);
    end else if (!ext_any && f3_q.valid) begin
      ras_restore       = 1'b1;
      ras_restore_state = f3_q.ras;
      ras_restore_push  = f3_q.push;
      ras_restore_pop   = f3_q.pop;
      ras_restore_link  = f3_q.link;
    end else if (f2_retry) begin
      ras_restore       = 1'b1;
      ras_restore_state = cur.ras;
    end
  end

  assign ras_push = f1_taken && f1_ras_push && !f1_ras_wait;
  assign ras_pop  = f1_taken && f1_ras_pop && !f1_ras_wait;
  assign ras_link = f1_link;

  // ---------------------------------------------------------------------------------------------
  // Pending parcel, offset, block buffer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : pend_next
    pend_d      = pend_q;
    off_valid_d = off_valid_q;
    off_d       = off_q;
    if (ext_any || f2_fault) begin
      pend_d      = '0;
      off_valid_d = 1'b0;
    end else if (f3_q.valid) begin
      off_valid_d = 1'b0;
      if (!f3_q.keep_pend) begin
        pend_d = '0;
      end
    end else if (f2_retry) begin
      off_valid_d = 1'b0;  // the retried address is the window's own; the pending parcel stays
    end else if (f2_norm) begin
      pend_d      = ex_done ? ex_pend : '0;
      off_valid_d = !ex_done;
      off_d       = ex_next_start;
    end
  end

  always_comb begin : bb_next
    bb_cnt_d    = bb_cnt_q;
    bb_rd_d     = bb_rd_q;
    bb_wr_d     = bb_wr_q;
    bb_load     = 1'b0;
    bb_load_idx = bb_wr_q;
    bb_load_blk = rsp_blk;
    if (flush) begin
      bb_cnt_d = '0;
      bb_rd_d  = '0;
      bb_wr_d  = '0;
      if (rs_use) begin
        bb_load     = 1'b1;
        bb_load_idx = '0;
        bb_load_blk = rs_load_blk;
        bb_cnt_d    = bb_count_t'(1);
        bb_wr_d     = bb_ptr_t'(1);
      end
    end else begin
      if (f2_consume && cur_from_bb) begin
        bb_rd_d  = bb_inc(bb_rd_q);
        bb_cnt_d = bb_cnt_d - 1'b1;
      end
      if (rsp_live && !(f2_consume && !cur_from_bb)) begin
        bb_load  = 1'b1;
        bb_wr_d  = bb_inc(bb_wr_q);
        bb_cnt_d = bb_cnt_d + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      started_q   <= 1'b0;
      pc_q        <= '0;
      stop_q      <= 1'b0;
      ghist_q     <= '0;
      pend_q      <= '0;
      off_valid_q <= 1'b0;
      off_q       <= '0;
      f3_q        <= '0;
      f1_valid_q  <= 1'b0;
      f2_valid_q  <= 1'b0;
      bb_cnt_q    <= '0;
      bb_rd_q     <= '0;
      bb_wr_q     <= '0;
    end else begin
      started_q   <= started_q || ext_any || req_accept;
      pc_q        <= pc_d;
      stop_q      <= stop_d;
      ghist_q     <= ghist_d;
      pend_q      <= pend_d;
      off_valid_q <= off_valid_d;
      off_q       <= off_d;
      f3_q        <= flush_all ? '0 : f3_d;
      f1_valid_q  <= req_accept;
      f2_valid_q  <= f1_valid_q && !flush && !f1_ras_wait;
      bb_cnt_q    <= bb_cnt_d;
      bb_rd_q     <= bb_rd_d;
      bb_wr_q     <= bb_wr_d;
    end
  end

  // The F1 prediction and the return-stack state it saw travel with the window into F2.
  always_ff @(posedge clk_i) begin : pipe_data_reg
    if (req_accept) begin
      f1_vaddr_q <= pc_sel;
      f1_ghist_q <= rd_ghist;
    end
    if (f1_valid_q) begin
      f2_vaddr_q <= f1_vaddr_q;
      f2_ghist_q <= f1_ghist_q;
      f2_pred_q  <= f1_pred;
      f2_ras_q   <= ras_state;
    end
    if (bb_load) begin
      bb_q[bb_load_idx] <= bb_load_blk;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch queue
  // ---------------------------------------------------------------------------------------------
  push_count_t                  fq_count;
  fetch_slot_t [ PushWidth-1:0] fq_slots;
  fetch_slot_t [FetchWidth-1:0] fq_out;

  // A fault window gives one slot: the pending instruction (fault on its second parcel) or the
  // instruction at the fetch offset.
  always_comb begin : fq_pack
    fq_count = f2_norm ? ex_count : push_count_t'(0);
    fq_slots = ex_slots;
    if (f2_fault) begin
      fq_count = push_count_t'(1);
      fq_slots = '0;
      fq_slots[0].valid = 1'b1;
      fq_slots[0].pc = pend_q.valid ? pend_q.pc :
                       {cur.vaddr[XLen-1:WinOffWidth], start[WinOffWidth-2:0], 1'b0};
      fq_slots[0].fault = 1'b1;
      fq_slots[0].fault_cause = cur.fault_cause;
      fq_slots[0].fault_hi = pend_q.valid;
      fq_slots[0].bp_meta.ghist = cur.ghist;
      fq_slots[0].bp_meta.spec_ghist = ghist_q;
      fq_slots[0].bp_meta.ras_tos = cur.ras.tos;
      fq_slots[0].bp_meta.ras_tos_valid = cur.ras.tos_valid;
      fq_slots[0].bp_meta.ras_alloc = cur.ras.alloc;
    end
  end

  elm_fe_fetch_queue #(
      .Depth    (FqDepth),
      .PushWidth(PushWidth),
      .PopWidth (FetchWidth)
  ) u_fetch_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ext_any),
      .push_ready_o(fq_push_ready),
      .push_count_i(fq_count),
      .push_slots_i(fq_slots),
      .slots_o     (fq_out),
      .pop_i       (fetch_ready_i && fetch_valid_o)
  );

  assign fetch_slots_o = fq_out;
  assign fetch_valid_o = fq_out[0].valid;

  // Target and valid of the winning redirect are used through the inputs directly.
  logic unused_ext;
  assign unused_ext = ^{ext.valid, ext.target, ic_rsp_i.vaddr, ic_rsp_i.pd_is32,
                        ic_rsp_i.data, rob_head_bp_meta_i.ghist, rob_head_bp_meta_i.spec_ghist,
                        rob_head_bp_meta_i.ras_tos, rob_head_bp_meta_i.ras_tos_valid,
                        upd_train.br_mask};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (FetchWidth < 1 || FetchWidth > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "Cfg.fetch_width must be between 1 and MaxWidth");
  end
  if (WinBytes != 16 && WinBytes != 32) begin : gen_chk_bytes
    $fatal(1, "Cfg.fetch_bytes must be 16 or 32");
  end
  if (FqDepth < 2 * PushWidth) begin : gen_chk_fq
    $fatal(1, "Cfg.fetch_queue_entries must be at least 4");
  end
  if (GhistWidth > MaxGhistWidth) begin : gen_chk_ghist
    $fatal(1, "Cfg.gshare_entries must not exceed 2**MaxGhistWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ic_rsp_i.valid == f2_valid_q)
  else $error("elm_frontend: I-cache response does not match the request in F2");
  a_bb_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bb_cnt_q) <= BlockBufDepth)
  else $error("elm_frontend: block buffer overflow");
  a_bb_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bb_load && !flush) |-> (32'(bb_cnt_q) < BlockBufDepth || (f2_consume && cur_from_bb)))
  else $error("elm_frontend: response with no room in the block buffer");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ic_req_o.valid
  ) && (!ic_req_o.valid || !$isunknown(
      ic_req_o.vaddr
  )))
  else $error("elm_frontend: unknown fetch request");
  a_pend_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (f2_norm && pend_q.valid) |-> start == '0)
  else $error("elm_frontend: pending parcel with a window not starting at its first parcel");
  a_f1_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ras_restore |-> !$isunknown(
      ras_restore_state.alloc
  ))
  else $error("elm_frontend: unknown return-stack restore");
`endif

endmodule
