// elm_frontend: front end of the core: next PC, gshare, BTB, return stack, RVC realignment,
// resume buffer and fetch queue.
//
// Function: F0 selects the next fetch address (commit_redirect > br_redirect or resume-buffer
//   hit > F2 redirect > sequential block) and reads the I-cache, BTB and gshare. F2 takes the
//   cache response (or the block-buffer head), extracts up to Cfg.fetch_width instructions,
//   predicts, redirects F0 on a predicted-taken branch or a miss, and pushes one packet into
//   the fetch queue. Decompression is left to decode.
// Latency: taken branch predicted in F2 redirects F0 in the same cycle (two-cycle bubble);
//   redirect to first packet in the queue: 3 cycles on a hit, 2 with a resume-buffer hit.
// Handshakes: ic_req_o.valid/ic_ready_i; ic_kill_o drops the cache's F1 request; the cache
//   answers two cycles after acceptance. fetch_valid_o/fetch_ready_i: one packet per transfer.
//   br_redirect_i/commit_redirect_i/bp_update_i are one-cycle events.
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
    // ---- Decode --------------------------------------------------------------------------------
    output logic                              fetch_valid_o,      // a packet is offered
    input  logic                              fetch_ready_i,      // decode takes it
    output fetch_slot_t [Cfg.fetch_width-1:0] fetch_slots_o,      // the packet
    // ---- Redirects and training ----------------------------------------------------------------
    input  redirect_t                         br_redirect_i,      // branch mispredict
    input  redirect_t                         commit_redirect_i,  // trap, flush (wins)
    input  bp_update_t                        bp_update_i         // predictor training
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned FqDepth = Cfg.fetch_queue_entries;
  localparam int unsigned GhistWidth = elm_cfg_pkg::ghist_width(Cfg);
  localparam int unsigned CountWidth = $clog2(FetchWidth + 1);
  localparam int unsigned BlockBufDepth = 3;  // responses in flight plus one stalled in F2
  localparam int unsigned BbPtrWidth = 2;
  localparam int unsigned BbCountWidth = 2;
  localparam ghist_t GhistMask = ghist_t'((2 ** GhistWidth) - 1);  // bits of this gshare

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BbPtrWidth-1:0] bb_ptr_t;
  typedef logic [BbCountWidth-1:0] bb_count_t;

  // Fetch-queue packet: slot PCs follow from pc0 and the slot sizes; prediction, fault and
  // return-stack state are common to the packet (only its last slot can be taken, call or
  // return); the history differs for a crossing instruction, so it is kept per slot.
  typedef struct packed {
    count_t                          count;        // valid slots
    xlen_t                           pc0;          // address of slot 0
    logic [FetchWidth-1:0][ILen-1:0] insn;         // raw bits
    logic [FetchWidth-1:0]           is_rvc;       // 16-bit instruction
    cf_kind_e [FetchWidth-1:0]       cf;           // branch kind
    ghist_t [FetchWidth-1:0]         ghist;        // bp_meta.ghist
    logic                            pred_taken;   // last slot predicted taken
    xlen_t                           pred_target;  // its target
    logic [MaxRasPtrWidth-1:0]       ras_ptr;      // bp_meta.ras_ptr
    xlen_t                           ras_top;      // bp_meta.ras_top
    logic                            fault;        // slot 0 raises a fetch fault
    exc_cause_e                      fault_cause;
    logic                            fault_hi;     // ... on its second parcel
  } fq_pkt_t;

  // ---------------------------------------------------------------------------------------------
  // Redirect selection
  // ---------------------------------------------------------------------------------------------
  logic      ext_any;  // a redirect from the back end this cycle
  logic      ext_commit;  // commit_redirect_i (wins)
  logic      ext_br;  // br_redirect_i alone
  redirect_t ext;  // the winning redirect

  assign ext_commit = commit_redirect_i.valid;
  assign ext_br     = br_redirect_i.valid && !commit_redirect_i.valid;
  assign ext_any    = commit_redirect_i.valid || br_redirect_i.valid;
  assign ext        = ext_commit ? commit_redirect_i : br_redirect_i;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic                            started_q;  // first request made since reset (pc_q valid)
  xlen_t                           pc_q;  // next sequential fetch address
  xlen_t                           pc_d;
  logic                            stop_q;  // a fault packet was sent: fetch waits for a redirect
  logic                            stop_d;
  ghist_t                          ghist_q;  // speculative global history
  ghist_t                          ghist_d;
  fe_pend_t                        pend_q;  // low parcel of a crossing 32-bit instruction
  fe_pend_t                        pend_d;
  logic                            off_valid_q;  // F2 block partly sent: continue at off_q
  logic                            off_valid_d;
  parcel_idx_t                     off_q;
  parcel_idx_t                     off_d;

  // Requests in flight: F1 (accepted last cycle), F2 (response this cycle).
  logic                            f1_valid_q;
  ghist_t                          f1_ghist_q;
  logic                            f2_valid_q;
  ghist_t                          f2_ghist_q;
  logic        [     BtbBanks-1:0] f2_btb_hit_q;
  parcel_idx_t [     BtbBanks-1:0] f2_btb_off_q;
  cf_kind_e    [     BtbBanks-1:0] f2_btb_kind_q;
  xlen_t       [     BtbBanks-1:0] f2_btb_target_q;
  logic        [    GsRowBits-1:0] f2_gs_row_q;

  // Block buffer.
  fe_block_t   [BlockBufDepth-1:0] bb_q;
  bb_count_t                       bb_cnt_q;
  bb_count_t                       bb_cnt_d;
  bb_ptr_t                         bb_rd_q;
  bb_ptr_t                         bb_rd_d;
  bb_ptr_t                         bb_wr_q;
  bb_ptr_t                         bb_wr_d;
  logic                            bb_load;  // write one entry
  bb_ptr_t                         bb_load_idx;
  fe_block_t                       bb_load_blk;

  function automatic bb_ptr_t bb_inc(bb_ptr_t p);
    return (p == bb_ptr_t'(BlockBufDepth - 1)) ? '0 : p + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Predictor components
  // ---------------------------------------------------------------------------------------------
  logic                        req_accept;  // F0 request accepted by the cache
  xlen_t                       pc_sel;  // F0 fetch address
  logic        [ BtbBanks-1:0] btb_hit;
  parcel_idx_t [ BtbBanks-1:0] btb_off;
  cf_kind_e    [ BtbBanks-1:0] btb_kind;
  xlen_t       [ BtbBanks-1:0] btb_target;
  logic        [GsRowBits-1:0] gs_row;

  elm_fe_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .rd_en_i (req_accept),
      .rd_pc_i (pc_sel),
      .hit_o   (btb_hit),
      .off_o   (btb_off),
      .kind_o  (btb_kind),
      .target_o(btb_target),
      .upd_i   (bp_update_i)
  );

  elm_fe_gshare #(
      .Cfg(Cfg)
  ) u_gshare (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (req_accept),
      .rd_pc_i   (pc_sel),
      .rd_ghist_i(ghist_d),
      .row_o     (gs_row),
      .upd_i     (bp_update_i)
  );

  logic                       ras_push;
  logic                       ras_pop;
  logic                       ras_repair;
  logic  [MaxRasPtrWidth-1:0] ras_ptr;
  xlen_t                      ras_top;
  logic                       ras_top_valid;
  xlen_t                      ras_link;

  elm_fe_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (ras_push),
      .pop_i        (ras_pop),
      .link_i       (ras_link),
      .repair_i     (ras_repair),
      .repair_ptr_i (ext.bp_meta.ras_ptr),
      .repair_top_i (ext.bp_meta.ras_top),
      .repair_kind_i(ext.cf_kind),
      .repair_link_i(ext.link),
      .ptr_o        (ras_ptr),
      .top_o        (ras_top),
      .top_valid_o  (ras_top_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // F2 input: block-buffer head, or the response itself when the buffer is empty
  // ---------------------------------------------------------------------------------------------
  fe_block_t   rsp_blk;
  logic        rsp_live;  // a response for a live request
  fe_block_t   cur;
  logic        cur_valid;
  logic        cur_from_bb;
  parcel_idx_t start;

  always_comb begin : rsp_block
    rsp_blk             = '0;
    rsp_blk.hit         = ic_rsp_i.hit;
    rsp_blk.vaddr       = ic_rsp_i.vaddr;
    rsp_blk.data        = ic_rsp_i.data;
    rsp_blk.pd_is32     = ic_rsp_i.pd_is32;
    rsp_blk.pd_cf       = ic_rsp_i.pd_cf;
    rsp_blk.fault       = ic_rsp_i.fault;
    rsp_blk.fault_cause = ic_rsp_i.fault_cause;
    rsp_blk.btb_hit     = f2_btb_hit_q;
    rsp_blk.btb_off     = f2_btb_off_q;
    rsp_blk.btb_kind    = f2_btb_kind_q;
    rsp_blk.btb_target  = f2_btb_target_q;
    rsp_blk.gs_row      = f2_gs_row_q;
    rsp_blk.ghist       = f2_ghist_q;
  end

  assign rsp_live    = f2_valid_q && !stop_q;
  assign cur_from_bb = (bb_cnt_q != '0);
  assign cur         = cur_from_bb ? bb_q[bb_rd_q] : rsp_blk;
  assign cur_valid   = cur_from_bb || rsp_live;
  assign start       = off_valid_q ? off_q : cur.vaddr[ParcelIdxWidth:1];

  // ---------------------------------------------------------------------------------------------
  // F2: extraction and prediction
  // ---------------------------------------------------------------------------------------------
  count_t                                 ex_count;
  xlen_t                                  ex_pc0;
  logic        [FetchWidth-1:0][ILen-1:0] ex_insn;
  logic        [FetchWidth-1:0]           ex_is_rvc;
  cf_kind_e    [FetchWidth-1:0]           ex_cf;
  ghist_t      [FetchWidth-1:0]           ex_ghist;
  logic                                   ex_taken;
  xlen_t                                  ex_target;
  logic                                   ex_done;
  parcel_idx_t                            ex_next_start;
  fe_pend_t                               ex_pend;
  count_t                                 ex_hist_n;
  logic                                   ex_hist_taken;
  logic                                   ex_ras_push;
  logic                                   ex_ras_pop;
  logic                                   ex_resume;
  xlen_t                                  ex_resume_pc;

  elm_fe_extract #(
      .FetchWidth(FetchWidth)
  ) u_extract (
      .blk_i          (cur),
      .start_i        (start),
      .pend_i         (pend_q),
      .ras_top_i      (ras_top),
      .ras_top_valid_i(ras_top_valid),
      .count_o        (ex_count),
      .pc0_o          (ex_pc0),
      .insn_o         (ex_insn),
      .is_rvc_o       (ex_is_rvc),
      .cf_o           (ex_cf),
      .ghist_o        (ex_ghist),
      .taken_o        (ex_taken),
      .target_o       (ex_target),
      .done_o         (ex_done),
      .next_start_o   (ex_next_start),
      .pend_o         (ex_pend),
      .hist_n_o       (ex_hist_n),
      .hist_taken_o   (ex_hist_taken),
      .ras_push_o     (ex_ras_push),
      .ras_pop_o      (ex_ras_pop),
      .ras_link_o     (ras_link),
      .resume_o       (ex_resume),
      .resume_pc_o    (ex_resume_pc)
  );

  // F2 outcome. Nothing happens in F2 in a cycle with a back-end redirect.
  logic fq_push_ready;
  logic f2_go;  // a live block is in F2
  logic f2_retry;  // hit = 0: fetch the same address again
  logic f2_fault;  // fault packet sent
  logic f2_norm;  // packet made from a hit block
  logic f2_taken;  // predicted-taken branch redirects F0
  logic f2_redir;
  logic f2_consume;  // the block leaves F2
  logic flush;  // younger fetch work is dropped

  assign f2_go      = cur_valid && !ext_any && !stop_q;
  assign f2_retry   = f2_go && !cur.hit;
  assign f2_fault   = f2_go && cur.hit && cur.fault && fq_push_ready;
  assign f2_norm    = f2_go && cur.hit && !cur.fault && (fq_push_ready || ex_count == '0);
  assign f2_taken   = f2_norm && ex_taken;
  assign f2_redir   = f2_retry || f2_taken;
  assign f2_consume = f2_norm && ex_done;
  assign flush      = ext_any || f2_redir || f2_fault;

  // ---------------------------------------------------------------------------------------------
  // Resume buffer
  // ---------------------------------------------------------------------------------------------
  logic      rs_hit;
  logic      rs_use;
  fe_block_t rs_blk;
  fe_block_t rs_alloc_blk;
  xlen_t     rs_after;  // block after the resumed one

  always_comb begin : resume_alloc_block
    rs_alloc_blk       = cur;
    rs_alloc_blk.vaddr = ex_resume_pc;
  end

  elm_fe_resume #(
      .Cfg(Cfg)
  ) u_resume (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (f2_taken && ex_resume),
      .alloc_blk_i(rs_alloc_blk),
      .lookup_i   (ext_br),
      .target_i   (br_redirect_i.target),
      .hit_o      (rs_hit),
      .blk_o      (rs_blk),
      .clear_i    (ext_commit)
  );

  assign rs_use   = ext_br && rs_hit;
  assign rs_after = {rs_blk.vaddr[XLen-1:4] + 60'd1, 4'b0000};

  // ---------------------------------------------------------------------------------------------
  // F0: next PC and request
  // ---------------------------------------------------------------------------------------------
  xlen_t pc_seq;  // address after the last request
  xlen_t f2_target;
  logic  credit_ok;
  logic  issue;

  assign pc_seq    = started_q ? pc_q : boot_addr_i;
  assign f2_target = f2_retry ? cur.vaddr : ex_target;

  always_comb begin : next_pc
    if (ext_commit) begin
      pc_sel = commit_redirect_i.target;
    end else if (ext_br) begin
      pc_sel = rs_use ? rs_after : br_redirect_i.target;
    end else if (f2_redir) begin
      pc_sel = f2_target;
    end else begin
      pc_sel = pc_seq;
    end
  end

  // Every response must find room: buffered blocks plus requests in F1 and F2 stay below the
  // buffer depth (after a flush none of them survive).
  assign credit_ok = flush || ((32'(bb_cnt_q) + 32'(f1_valid_q) + 32'(f2_valid_q)) < BlockBufDepth);
  assign issue = (ext_any || (!stop_q && !f2_fault)) && credit_ok;
  assign req_accept = issue && ic_ready_i;

  always_comb begin : req_out
    ic_req_o       = '0;
    ic_req_o.valid = issue;
    ic_req_o.vaddr = pc_sel;
  end

  assign ic_kill_o = flush;
  assign pc_d      = req_accept ? {pc_sel[XLen-1:4] + 60'd1, 4'b0000} : pc_sel;
  assign stop_d    = ext_any ? 1'b0 : (f2_fault ? 1'b1 : stop_q);

  // ---------------------------------------------------------------------------------------------
  // History, return stack
  // ---------------------------------------------------------------------------------------------
  always_comb begin : hist_next
    ghist_d = ghist_q;
    if (ext_any) begin
      if (ext.from_branch) begin
        ghist_d = (ext.cf_kind == CfCond) ? {ext.bp_meta.ghist[MaxGhistWidth-2:0], ext.taken}
                                          : ext.bp_meta.ghist;
      end
    end else if (f2_norm) begin
      ghist_d = (ghist_q << ex_hist_n) | ghist_t'(ex_hist_taken);
    end
    ghist_d = ghist_d & GhistMask;
  end

  assign ras_repair = ext_any && ext.from_branch;
  assign ras_push   = f2_norm && ex_ras_push;
  assign ras_pop    = f2_norm && ex_ras_pop;

  // ---------------------------------------------------------------------------------------------
  // Pending parcel, offset, block buffer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : pend_next
    pend_d      = pend_q;
    off_valid_d = off_valid_q;
    off_d       = off_q;
    if (ext_any || f2_taken || f2_fault) begin
      pend_d      = '0;
      off_valid_d = 1'b0;
    end else if (f2_retry) begin
      off_valid_d = 1'b0;  // the retried address is the block's own; the pending parcel stays
    end else if (f2_norm) begin
      pend_d      = ex_pend;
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
        bb_load_blk = rs_blk;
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
      f1_valid_q  <= req_accept;
      f2_valid_q  <= f1_valid_q && !flush;
      bb_cnt_q    <= bb_cnt_d;
      bb_rd_q     <= bb_rd_d;
      bb_wr_q     <= bb_wr_d;
    end
  end

  always_ff @(posedge clk_i) begin : pipe_data_reg
    if (req_accept) begin
      f1_ghist_q <= ghist_d;
    end
    if (f1_valid_q) begin
      f2_ghist_q      <= f1_ghist_q;
      f2_btb_hit_q    <= btb_hit;
      f2_btb_off_q    <= btb_off;
      f2_btb_kind_q   <= btb_kind;
      f2_btb_target_q <= btb_target;
      f2_gs_row_q     <= gs_row;
    end
    if (bb_load) begin
      bb_q[bb_load_idx] <= bb_load_blk;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch queue and packet output
  // ---------------------------------------------------------------------------------------------
  logic [$clog2(FqDepth+1)-1:0] unused_fq_count;
  fq_pkt_t fq_in;
  fq_pkt_t fq_out;
  logic    fq_push;

  assign fq_push = (f2_norm && ex_count != '0) || f2_fault;

  always_comb begin : fq_pack
    fq_in             = '0;
    fq_in.count       = ex_count;
    fq_in.pc0         = ex_pc0;
    fq_in.insn        = ex_insn;
    fq_in.is_rvc      = ex_is_rvc;
    fq_in.cf          = ex_cf;
    fq_in.ghist       = ex_ghist;
    fq_in.pred_taken  = ex_taken;
    fq_in.pred_target = ex_target;
    fq_in.ras_ptr     = ras_ptr;
    fq_in.ras_top     = ras_top;
    if (cur.fault) begin
      fq_in             = '0;
      fq_in.count       = count_t'(1);
      fq_in.pc0         = pend_q.valid ? pend_q.pc : {cur.vaddr[XLen-1:4], start, 1'b0};
      fq_in.cf          = {FetchWidth{CfNone}};
      fq_in.ras_ptr     = ras_ptr;
      fq_in.ras_top     = ras_top;
      fq_in.fault       = 1'b1;
      fq_in.fault_cause = cur.fault_cause;
      fq_in.fault_hi    = pend_q.valid;
    end
  end

  elm_fifo #(
      .T    (fq_pkt_t),
      .Depth(FqDepth)
  ) u_fetch_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ext_any),
      .push_valid_i(fq_push),
      .push_ready_o(fq_push_ready),
      .push_data_i (fq_in),
      .pop_valid_o (fetch_valid_o),
      .pop_ready_i (fetch_ready_i),
      .pop_data_o  (fq_out),
      .count_o     (unused_fq_count)
  );

  // Target and valid of the winning redirect are used through the inputs directly.
  logic unused_ext;
  assign unused_ext = ^{ext.valid, ext.target};

  // Slot k's address is pc0 plus the sizes of slots 0 .. k-1 (at most 12 bytes).
  always_comb begin : slots_out
    logic [4:0] off;
    off = '0;
    for (int k = 0; k < FetchWidth; k++) begin
      fetch_slots_o[k]                 = '0;
      fetch_slots_o[k].valid           = (count_t'(k) < fq_out.count);
      fetch_slots_o[k].pc              = fq_out.pc0 + xlen_t'(off);
      fetch_slots_o[k].insn            = fq_out.insn[k];
      fetch_slots_o[k].is_rvc          = fq_out.is_rvc[k];
      fetch_slots_o[k].cf_kind         = fq_out.cf[k];
      fetch_slots_o[k].pred_taken      = fq_out.pred_taken && (count_t'(k + 1) == fq_out.count);
      fetch_slots_o[k].pred_target     = fq_out.pred_target;
      fetch_slots_o[k].bp_meta.ghist   = fq_out.ghist[k];
      fetch_slots_o[k].bp_meta.ras_ptr = fq_out.ras_ptr;
      fetch_slots_o[k].bp_meta.ras_top = fq_out.ras_top;
      fetch_slots_o[k].fault           = fq_out.fault && (k == 0);
      fetch_slots_o[k].fault_cause     = fq_out.fault ? fq_out.fault_cause : ExcInsnAccessFault;
      fetch_slots_o[k].fault_hi        = fq_out.fault_hi && (k == 0);
      off                              = off + (fq_out.is_rvc[k] ? 5'd2 : 5'd4);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (FetchWidth < 1 || FetchWidth > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "Cfg.fetch_width must be between 1 and MaxWidth");
  end
  if (FqDepth < 2) begin : gen_chk_fq
    $fatal(1, "Cfg.fetch_queue_entries must be at least 2");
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
  a_fq_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fq_push |-> fq_push_ready)
  else $error("elm_frontend: fetch-queue push while full");
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fetch_valid_o && !fetch_ready_i && !ext_any) |=> $stable(
      fetch_slots_o
  ))
  else $error("elm_frontend: packet changed while decode stalls");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ic_req_o.valid
  ) && (!ic_req_o.valid || !$isunknown(
      ic_req_o.vaddr
  )))
  else $error("elm_frontend: unknown fetch request");
  a_slot0_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_o |-> fetch_slots_o[0].valid)
  else $error("elm_frontend: empty packet");
  a_ras_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ras_push && ras_pop))
  else $error("elm_frontend: call and return in one packet");
`endif

endmodule
