// elm_lsu_lq: load queue of the load-store unit.
//
// Function: Cfg.lq_entries loads in program order between head and tail, allocated at dispatch
//   (uop.lq_idx) with the fields known there, given their address in the first pass (ag_*),
//   and moved between the replay states by the DC2 outcome of each pass (res_*). Keeps up to
//   Cfg.num_agus registered replay candidates, oldest ready loads first, chosen from the state
//   registers only; offers the LQ head when it is a device load or a load crossing a
//   doubleword at the ROB head (device port or head sequencer; registered per-entry ROB-head
//   flags, elm_iq_head_flag), and searches the loads younger than a resolving store for
//   ordering violations (oldest overlapping load that has produced data). On a line
//   invalidation by another agent (snoop_*) every load that has not produced data and is older
//   than a load that read the line is marked for refetch (load-load ordering); the line of a
//   walker A/D compare-and-set is searched in the same way while its lock is held. Reports the
//   oldest load not yet in LqDone (FENCE). A load parked on a micro-TLB miss waits for the miss
//   slot's levels and replays with a lookup.
// Latency: writes visible the next cycle; a load that becomes ready is a replay candidate one
//   cycle later (two cycles after its DC2 outcome); the other selections and searches are
//   combinational.
// Handshakes: repl_valid_o/repl_take_i and dev_ld_valid_o/dev_ld_take_i (take in the same
//   cycle); dev_ld_rsp_i ends the device wait.
module elm_lsu_lq
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumLq = Cfg.lq_entries,
    parameter int unsigned SsitW = 8,  // SSIT index width of the store-set predictor
    localparam int unsigned DecodeWidth = Cfg.decode_width,
    localparam int unsigned NumSq = Cfg.sq_entries
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Dispatch -------------------------------------------------------------------------------
    input logic [DecodeWidth-1:0] dis_valid_i,  // dispatch slot valid
    input uop_t [DecodeWidth-1:0] dis_uops_i,  // dispatched micro-ops
    input qpos_t sq_tail_pos_i,  // SQ tail (store positions)
    input logic [DecodeWidth-1:0] dis_pred_valid_i,  // load predicted to depend
    input qpos_t [DecodeWidth-1:0] dis_pred_pos_i,  // on the store at this position
    input logic [DecodeWidth-1:0][SsitW-1:0] dis_pc_idx_i,  // SSIT index of the PC
    input logic [NumSq-1:0] sq_unres_i,  // SQ entry without its address
    input logic [NumSq-1:0] sq_phase_i,  // SQ entry phase
    output logic [NumLq-1:0] ent_pred_wait_o,  // predicted store unresolved
    output logic [NumLq-1:0][SsitW-1:0] ent_pc_idx_o,  // SSIT index per entry
    output qpos_t tail_pos_o,  // LQ tail position
    output logic [LqIdxWidth:0] free_o,  // free entries (registered)
    // ---- Recovery and retirement ----------------------------------------------------------------
    input br_update_t br_update_i,  // branch resolution
    input logic flush_i,  // drop every load
    input logic [2:0] retire_i,  // loads retiring from the head
    // ---- First pass (AG) ------------------------------------------------------------------------
    input logic [NumAgus-1:0] ag_valid_i,  // a load from the issue unit
    input lq_idx_t [NumAgus-1:0] ag_idx_i,  // its entry
    input paddr_t [NumAgus-1:0] ag_pa_i,  // physical address
    input logic [NumAgus-1:0] ag_addr_ok_i,  // no exception: address is usable
    input logic [NumAgus-1:0] ag_dev_i,  // device load
    input logic [NumAgus-1:0] ag_split_i,  // crossing a doubleword: at the head
    output qpos_t [NumLq-1:0] ent_sq_pos_o,  // first younger store per entry
    output logic [NumLq-1:0] ent_viol_o,  // entry is marked for refetch
    output logic [NumLq-1:0] ent_live_o,  // entry valid and not killed now
    // ---- Replay selection (AG) ------------------------------------------------------------------
    output logic [NumAgus-1:0] repl_valid_o,  // candidate k is ready to replay
    output lq_idx_t [NumAgus-1:0] repl_idx_o,  // the k-th oldest ready load
    output paddr_t [NumAgus-1:0] repl_pa_o,  // its fields
    output mem_size_e [NumAgus-1:0] repl_size_o,
    output logic [NumAgus-1:0] repl_signed_o,
    output logic [NumAgus-1:0] repl_fp_o,
    output logic [NumAgus-1:0] repl_has_rd_o,
    output preg_t [NumAgus-1:0] repl_pdst_o,
    output rob_idx_t [NumAgus-1:0] repl_rob_o,
    output qpos_t [NumAgus-1:0] repl_sq_pos_o,
    output br_mask_t [NumAgus-1:0] repl_mask_o,
    output logic [NumAgus-1:0] repl_dev_o,  // device load with its data ready
    input logic [NumAgus-1:0] repl_take_i,  // candidate k sent down a pipe
    // ---- Outcome of a pass (DC2) ----------------------------------------------------------------
    input logic [NumAgus-1:0] res_valid_i,  // a load pass ended
    input lq_idx_t [NumAgus-1:0] res_idx_i,  // its entry
    input lq_state_e [NumAgus-1:0] res_state_i,  // next state
    input mshr_idx_t [NumAgus-1:0] res_mshr_i,  // MSHR to wait for
    input logic [NumAgus-1:0] res_tlb_wait_i,  // parked on a micro-TLB miss
    input tlb_status_e [NumAgus-1:0] res_tlb_st_i,  // ... its lookup status
    input tlb_slot_t [NumAgus-1:0] res_tlb_slot_i,  // ... and the miss slot it names
    input logic [NumAgus-1:0] viol_set_i,  // mark an entry for refetch
    input lq_idx_t [NumAgus-1:0] viol_set_idx_i,  // the entry
    input dc_status_t dc_status_i,  // MSHR state
    // ---- Data micro-TLB miss slots --------------------------------------------------------------
    input tlb_status_t dtlb_status_i,  // slot levels
    output logic [NumLq-1:0] ent_xl_o,  // entry replays with a micro-TLB lookup
    output logic [NumAgus-1:0] tlb_wait_o,  // a live parked load waits for the slot's outcome
    // ---- Ordering-violation search (DC1 of a store) ---------------------------------------------
    input logic [NumAgus-1:0] st_valid_i,  // a store searches
    input paddr_t [NumAgus-1:0] st_pa_i,  // its address
    input be_t [NumAgus-1:0] st_be_i,  // its bytes
    input qpos_t [NumAgus-1:0] st_lq_pos_i,  // its first younger load
    input logic [NumLq-1:0] in_dc2_i,  // loads in DC2 this cycle
    output logic [NumAgus-1:0] viol_valid_o,  // an overlapping younger load exists
    output lq_idx_t [NumAgus-1:0] viol_idx_o,  // the oldest one
    output rob_idx_t [NumAgus-1:0] viol_rob_o,  // its ROB entry
    // ---- Device loads ---------------------------------------------------------------------------
    input logic head_valid_i,  // head permission (registered)
    input rob_idx_t head_idx_i,  // ROB head (registered; checked against)
    input rob_idx_t head_idx_next_i,  // ROB head in the next cycle (registered flags)
    output logic [NumLq-1:0] ent_rob_head_o,  // entry's ROB index is the head (registered)
    output logic dev_ld_valid_o,  // LQ head waits at the ROB head
    output logic dev_ld_split_o,  // ... a crossing load (else device)
    output paddr_t dev_ld_pa_o,  // its address
    output mem_size_e dev_ld_size_o,  // its size
    output logic head_signed_o,  // its sign extension
    output logic head_fp_o,  // FP destination
    output logic head_has_rd_o,  // writes a register
    output preg_t head_pdst_o,  // destination
    output lq_idx_t head_idx_o,  // its entry
    input logic dev_ld_take_i,  // request sent
    input logic dev_ld_rsp_i,  // response arrived (not flushed)
    // ---- Line invalidations by another agent ----------------------------------------------------
    input logic snoop_valid_i,  // a line was invalidated this cycle
    input paddr_t snoop_line_i,  // its address
    output logic snoop_mark_o,  // loads were marked for refetch
    input logic [NumAgus-1:0] dc1_ld_valid_i,  // a load's D-cache lookup is in DC1 (tag compare)
    input lq_idx_t [NumAgus-1:0] dc1_ld_idx_i,  // ... its entry
    input paddr_t [NumAgus-1:0] dc1_ld_pa_i,  // ... its physical address (DC1 translation)
    input logic [NumAgus-1:0] dc2_ld_valid_i,  // a load pass is in DC2
    input lq_idx_t [NumAgus-1:0] dc2_ld_idx_i,  // ... its entry
    input logic [NumAgus-1:0] dc2_ld_nopa_i,  // ... missed the micro-TLB (address unknown)
    input logic [NumAgus-1:0] dc2_ld_hit_i,  // ... read the cache: DcHit (late in the cycle)
    // ---- Line under a walker A/D compare-and-set (never in a snoop invalidation cycle) ----------
    input logic ad_lock_valid_i,  // the walker port holds its A/D lock (until the write left DC3)
    input paddr_t ad_lock_line_i,  // the locked line
    // ---- Oldest load without data (FENCE) -------------------------------------------------------
    output logic pend_valid_o,  // some load has not produced data
    output rob_idx_t pend_rob_o  // ROB entry of the oldest one
);

  localparam int unsigned IdxW = elm_cfg_pkg::idx_width(NumLq);

  // Control (flops, reset)
  logic [NumLq-1:0] valid_q, valid_d;
  lq_state_e [NumLq-1:0] state_q, state_d;
  logic [NumLq-1:0] viol_q, viol_d;
  logic [NumLq-1:0] dev_q, dev_d;
  logic [NumLq-1:0] split_q, split_d;
  logic [NumLq-1:0] pred_q, pred_d;  // predicted to depend on the store at pred_pos_q
  br_mask_t [NumLq-1:0] mask_q, mask_d;
  qpos_t head_q, head_d;
  qpos_t tail_q, tail_d;
  logic [LqIdxWidth:0] free_q, free_d;
  // Payload (flops, no reset)
  logic [NumLq-1:0] phase_q;
  qpos_t [NumLq-1:0] sq_pos_q;
  rob_idx_t [NumLq-1:0] rob_q;
  preg_t [NumLq-1:0] pdst_q;
  logic [NumLq-1:0] fp_q;
  logic [NumLq-1:0] has_rd_q;
  mem_size_e [NumLq-1:0] size_q;
  logic [NumLq-1:0] signed_q;
  paddr_t [NumLq-1:0] pa_q;
  mshr_idx_t [NumLq-1:0] mshr_q;
  qpos_t [NumLq-1:0] pred_pos_q;
  logic [NumLq-1:0][SsitW-1:0] pc_idx_q;
  logic [NumLq-1:0] pred_wait;
  // Micro-TLB parking (control, reset): parked, the status and slot that parked it, the slot
  // pin (TlbMiss or TlbNeedHead: the slot's outcome is this load's), next pass translated.
  logic [NumLq-1:0] park_q, park_d;
  tlb_status_e [NumLq-1:0] pst_q, pst_d;
  tlb_slot_t [NumLq-1:0] pslot_q, pslot_d;
  logic [NumLq-1:0] pin_q, pin_d;
  logic [NumLq-1:0] xl_q, xl_d;
  logic hd_at_rob_q;  // the LQ head entry was at the ROB head in the last cycle
  logic [IdxW-1:0] hd_idx_q;  // ... that entry
  logic slot_not_busy;  // some data miss slot is idle or holds a record

  logic [DecodeWidth-1:0] alloc;
  logic [NumLq-1:0] killed;
  // Replay candidates (control, reset): valid from slot 0 up, entry of each
  logic [NumAgus-1:0] cand_vld_q, cand_vld_d;
  logic [NumAgus-1:0][IdxW-1:0] cand_idx_q, cand_idx_d;
  logic [NumLq-1:0] ready;  // valid, LqReady and not waiting for a predicted store
  logic [NumLq-1:0] cand_mask;  // entries that are candidates now
  logic [NumAgus-1:0] pick_vld;  // new choice from the ready entries that are not candidates
  logic [NumAgus-1:0][IdxW-1:0] pick_idx;
  logic mispredict;
  logic [NumLq-1:0] ent_done;  // produced data (LqDone)
  logic [NumLq-1:0] snoop_read;  // read the invalidated line (not in DC2)
  logic [NumLq-1:0] snoop_wait;  // may read the line later (not in DC2)
  logic [NumLq-1:0] snoop_mark_rank;  // marked by the age search of those entries
  logic [NumLq-1:0] snoop_mark;  // marked for refetch
  logic [NumLq-1:0] line_eq;  // the entry's address is in the line
  logic inv_valid;  // a line is invalidated or under an A/D compare-and-set
  paddr_t inv_line;  // that line

  assign mispredict = br_update_i.valid && br_update_i.mispredict;

  localparam logic [QIdxWidth:0] QSize = (QIdxWidth + 1)'(NumLq);

  // Index of a position (the phase bit is not needed).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IdxW-1:0] ix(qpos_t p);
    return p[IdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic be_t size_be(logic [2:0] off, mem_size_e size);
    be_t m;
    unique case (size)
      SizeByte: m = 8'h01;
      SizeHalf: m = 8'h03;
      SizeWord: m = 8'h0f;
      default:  m = 8'hff;
    endcase
    return m << off;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Age masks: positions in circular order from a start index, selected by priority encoders
  // ---------------------------------------------------------------------------------------------
  typedef logic [NumLq-1:0] lq_vec_t;

  // Entries with an index at or above start (a thermometer mask).
  function automatic lq_vec_t from_mask(logic [IdxW-1:0] start);
    lq_vec_t m;
    for (int unsigned e = 0; e < NumLq; e++) m[e] = (IdxW'(e) >= start);
    return m;
  endfunction

  function automatic lq_vec_t lowest_one(lq_vec_t v);
    return v & (~v + 1'b1);
  endfunction

  // The first set entry in circular order from start (the oldest from a position).
  function automatic lq_vec_t first_from(lq_vec_t v, logic [IdxW-1:0] start);
    lq_vec_t up;
    up = v & from_mask(start);
    return (up != '0) ? lowest_one(up) : lowest_one(v);
  endfunction

  function automatic logic [IdxW-1:0] onehot_idx(lq_vec_t v);
    logic [IdxW-1:0] i;
    i = '0;
    for (int unsigned e = 0; e < NumLq; e++) i |= {IdxW{v[e]}} & IdxW'(e);
    return i;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dispatch, kill and pointers
  // ---------------------------------------------------------------------------------------------
  always_comb begin : alloc_slots
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      alloc[s] = dis_valid_i[s] && !flush_i && !br_killed(dis_uops_i[s].br_mask, br_update_i) &&
          uses_lq(dis_uops_i[s].fu, dis_uops_i[s].amo_op);
    end
    for (int unsigned e = 0; e < NumLq; e++) begin
      killed[e] = valid_q[e] && br_killed(mask_q[e], br_update_i);
    end
  end

  always_comb begin : pointers
    int unsigned n_alloc;
    n_alloc = 0;
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      n_alloc += int'(alloc[s]);
    end
    head_d = pos_add(head_q, (QIdxWidth + 1)'(retire_i), QSize);
    if (flush_i) begin
      tail_d = head_d;
    end else if (mispredict && killed[ix(qpos_t'(br_update_i.lq_idx))]) begin
      tail_d = {phase_q[ix(qpos_t'(br_update_i.lq_idx))], QIdxWidth'(br_update_i.lq_idx)};
    end else begin
      tail_d = pos_add(tail_q, (QIdxWidth + 1)'(n_alloc), QSize);
    end
    free_d = (LqIdxWidth + 1)'(NumLq) - (LqIdxWidth + 1)'(pos_count(head_d, tail_d, QSize));
  end

  // ---------------------------------------------------------------------------------------------
  // ROB-head flags: per entry, whether its ROB index is the ROB head index, registered from
  // commit's next-cycle head and the index each entry holds in the next cycle (the one an
  // allocation writes), so no decision compares the head in the cycle it is used. The flag is
  // the index compare alone (the micro-TLB's nonspec needs no permission); a decision at the
  // head ANDs commit's registered permission (head_valid_i) after the select.
  // ---------------------------------------------------------------------------------------------
  rob_ref_t [      NumLq-1:0]           rob_ref;  // the ROB index of each entry
  rob_ref_t [DecodeWidth-1:0]           alloc_ref;  // the ROB index each allocation writes
  logic     [DecodeWidth-1:0][IdxW-1:0] alloc_idx;  // the entry it writes
  logic     [      NumLq-1:0]           rob_head;  // entry's ROB index is the head (flop)

  always_comb begin : rob_head_ports
    for (int unsigned e = 0; e < NumLq; e++) rob_ref[e].rob_idx = rob_q[e];
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      alloc_ref[s].rob_idx = dis_uops_i[s].rob_idx;
      alloc_idx[s] = dis_uops_i[s].lq_idx[IdxW-1:0];
    end
  end

  elm_iq_head_flag #(
      .NumEntries(NumLq),
      .NumAlloc  (DecodeWidth),
      .entry_t   (rob_ref_t)
  ) u_rob_head (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_i     (1'b1),
      .head_idx_i       (head_idx_i),
      .head_valid_next_i(1'b1),
      .head_idx_next_i  (head_idx_next_i),
      .entry_valid_i    (valid_q),
      .entry_uop_i      (rob_ref),
      .alloc_valid_i    (alloc),
      .alloc_idx_i      (alloc_idx),
      .alloc_uop_i      (alloc_ref),
      .head_ok_o        (rob_head)
  );

  assign ent_rob_head_o = rob_head;

  // ---------------------------------------------------------------------------------------------
  // Micro-TLB parking: the ROB-head check is registered (one cycle late; a stale answer only
  // wakes a load that parks again), and only the LQ head can be the ROB head.
  // ---------------------------------------------------------------------------------------------
  function automatic logic at_head(logic [IdxW-1:0] e);
    return hd_at_rob_q && (hd_idx_q == e);
  endfunction

  assign slot_not_busy = !(&dtlb_status_i.slot_busy[NumAgus-1:0]);

  // A slot is waited for while a live load is pinned to it; the micro-TLB keeps that slot's
  // fault record for it (elm_utlb, wait_i).
  always_comb begin : tlb_wait
    tlb_wait_o = '0;
    for (int unsigned e = 0; e < NumLq; e++) begin
      for (int unsigned k = 0; k < NumAgus; k++) begin
        if (valid_q[e] && pin_q[e] && (32'(pslot_q[e]) == k)) tlb_wait_o[k] = 1'b1;
      end
    end
  end

  assign ent_xl_o = xl_q;

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : entry_next
    valid_d = valid_q;
    state_d = state_q;
    park_d  = park_q;
    pst_d   = pst_q;
    pslot_d = pslot_q;
    pin_d   = pin_q;
    xl_d    = xl_q;
    viol_d  = viol_q;
    dev_d   = dev_q;
    split_d = split_q;
    pred_d  = pred_q;
    for (int unsigned e = 0; e < NumLq; e++) begin
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
      // Wait states end on levels of the miss handling, so no event is lost.
      unique case (state_q[e])
        LqWaitMshr: begin
          if (!dc_status_i.busy[mshr_q[e]] ||
              dc_status_i.chunk_done[mshr_q[e]][pa_q[e][SetIdxLsb-1:4]]) begin
            state_d[e] = LqReady;
          end
        end
        LqWaitAvail: if (dc_status_i.mshr_avail) state_d[e] = LqReady;
        default: ;
      endcase
      // Parked loads wake on levels of the miss slots (no event is lost): TlbMiss when its
      // slot is no longer busy (filled, faulted or retried); TlbMissFull when a slot is free
      // for any load, or, at the ROB head, when a slot is not busy (the head may reclaim any
      // record); TlbNeedHead (a fault record kept for the head) at the ROB head.
      if (park_q[e]) begin
        unique case (pst_q[e])
          TlbMiss: if (!dtlb_status_i.slot_busy[pslot_q[e]]) park_d[e] = 1'b0;
          TlbMissFull: begin
            if (dtlb_status_i.slot_free || (at_head(IdxW'(e)) && slot_not_busy)) park_d[e] = 1'b0;
          end
          default: if (at_head(IdxW'(e))) park_d[e] = 1'b0;
        endcase
      end
    end
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      if (alloc[s]) begin
        valid_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b1;
        state_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = LqIssue;
        viol_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        dev_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        split_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        pred_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = dis_pred_valid_i[s];
        park_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        pin_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        xl_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = 1'b0;
        mask_d[dis_uops_i[s].lq_idx[IdxW-1:0]] = br_mask_update(dis_uops_i[s].br_mask, br_update_i);
      end
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (ag_valid_i[p]) begin
        state_d[ag_idx_i[p][IdxW-1:0]] = LqInPipe;
        dev_d[ag_idx_i[p][IdxW-1:0]]   = ag_dev_i[p] && ag_addr_ok_i[p];
        split_d[ag_idx_i[p][IdxW-1:0]] = ag_split_i[p] && ag_addr_ok_i[p];
      end
    end
    for (int unsigned k = 0; k < NumAgus; k++) begin
      if (repl_take_i[k]) state_d[cand_idx_q[k]] = LqInPipe;
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (res_valid_i[p]) begin
        state_d[res_idx_i[p][IdxW-1:0]] = res_state_i[p];
        // Every pass ends here: a parked pass records its wait, any other clears it.
        park_d[res_idx_i[p][IdxW-1:0]] = res_tlb_wait_i[p];
        xl_d[res_idx_i[p][IdxW-1:0]] = res_tlb_wait_i[p];
        pin_d[res_idx_i[p][IdxW-1:0]] = res_tlb_wait_i[p] && (res_tlb_st_i[p] != TlbMissFull);
        pst_d[res_idx_i[p][IdxW-1:0]] = res_tlb_st_i[p];
        pslot_d[res_idx_i[p][IdxW-1:0]] = res_tlb_slot_i[p];
      end
      if (viol_set_i[p]) viol_d[viol_set_idx_i[p][IdxW-1:0]] = 1'b1;
    end
    viol_d = viol_d | snoop_mark;
    // A device load is never marked: it is performed once, at the ROB head, when every older
    // load has its data, and a refetch after its device read would read the device again. A
    // mark it took before its first pass found it to be a device access (its address unknown,
    // it counted as a load that may read any line) is cleared then.
    viol_d = viol_d & ~dev_d;
    if (dev_ld_take_i) state_d[ix(head_q)] = LqDevWait;
    if (dev_ld_rsp_i && !split_q[ix(head_q)]) state_d[ix(head_q)] = LqReady;
    for (int unsigned k = 0; k < 4; k++) begin
      if (k < 32'(retire_i)) valid_d[ix(pos_add(head_q, (QIdxWidth+1)'(k), QSize))] = 1'b0;
    end
    for (int unsigned e = 0; e < NumLq; e++) begin
      if (killed[e] || flush_i) valid_d[e] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Replay candidates: registered, chosen from LQ flops only
  // ---------------------------------------------------------------------------------------------
  // The DC2 outcome of a pass reaches state_q at the edge; in the next cycle the select reads
  // state_q and writes the candidate registers, which the AG stage reads in the cycle after.
  // So no path runs from DC2 through the select into the AG request (one cycle more from a DC2
  // outcome to the replay). A candidate stays until it is taken or its load is killed: an
  // LqReady entry changes state only by its replay (repl_take_i), so a registered candidate is
  // still ready when it is offered. New candidates are the oldest ready entries from the head
  // that are not candidates already; taken and killed candidates leave, and the slots are kept
  // filled from 0 up (candidate 0 feeds the last pipe's internal slot).
  always_comb begin : repl_ready
    for (int unsigned e = 0; e < NumLq; e++) begin
      ready[e] = valid_q[e] && (state_q[e] == LqReady) && !pred_wait[e] && !park_q[e];
    end
    cand_mask = '0;
    for (int unsigned k = 0; k < NumAgus; k++) begin
      if (cand_vld_q[k]) cand_mask[cand_idx_q[k]] = 1'b1;
    end
  end

  // Candidate k of the new choice is the first ready entry from the head after picks 0..k-1.
  always_comb begin : repl_select
    lq_vec_t avail;
    avail = ready & ~cand_mask & ~killed;
    for (int unsigned k = 0; k < NumAgus; k++) begin
      lq_vec_t first;
      first       = first_from(avail, ix(head_q));
      pick_vld[k] = |avail;
      pick_idx[k] = onehot_idx(first);
      avail       = avail & ~first;
    end
  end

  // Kept candidates first (in their order), then the new picks.
  always_comb begin : repl_next
    int unsigned n;
    n          = 0;
    cand_vld_d = '0;
    cand_idx_d = cand_idx_q;
    for (int unsigned k = 0; k < NumAgus; k++) begin
      if (cand_vld_q[k] && !repl_take_i[k] && !killed[cand_idx_q[k]] && (n < NumAgus)) begin
        cand_vld_d[n] = 1'b1;
        cand_idx_d[n] = cand_idx_q[k];
        n             = n + 1;
      end
    end
    for (int unsigned k = 0; k < NumAgus; k++) begin
      if (pick_vld[k] && (n < NumAgus)) begin
        cand_vld_d[n] = 1'b1;
        cand_idx_d[n] = pick_idx[k];
        n             = n + 1;
      end
    end
    if (flush_i) cand_vld_d = '0;
  end

  assign repl_valid_o = cand_vld_q;

  always_comb begin : repl_fields
    for (int unsigned k = 0; k < NumAgus; k++) begin
      repl_idx_o[k]    = lq_idx_t'(cand_idx_q[k]);
      repl_pa_o[k]     = pa_q[cand_idx_q[k]];
      repl_size_o[k]   = size_q[cand_idx_q[k]];
      repl_signed_o[k] = signed_q[cand_idx_q[k]];
      repl_fp_o[k]     = fp_q[cand_idx_q[k]];
      repl_has_rd_o[k] = has_rd_q[cand_idx_q[k]];
      repl_pdst_o[k]   = pdst_q[cand_idx_q[k]];
      repl_rob_o[k]    = rob_q[cand_idx_q[k]];
      repl_sq_pos_o[k] = sq_pos_q[cand_idx_q[k]];
      repl_mask_o[k]   = mask_q[cand_idx_q[k]];
      repl_dev_o[k]    = dev_q[cand_idx_q[k]];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Device load: only the LQ head can be at the ROB head
  // ---------------------------------------------------------------------------------------------
  assign dev_ld_valid_o = valid_q[ix(
      head_q
  )] && (state_q[ix(
      head_q
  )] == LqWaitHead) && head_valid_i && rob_head[ix(
      head_q
  )];
  assign dev_ld_split_o = split_q[ix(head_q)];
  assign dev_ld_pa_o = pa_q[ix(head_q)];
  assign dev_ld_size_o = size_q[ix(head_q)];
  assign head_signed_o = signed_q[ix(head_q)];
  assign head_fp_o = fp_q[ix(head_q)];
  assign head_has_rd_o = has_rd_q[ix(head_q)];
  assign head_pdst_o = pdst_q[ix(head_q)];
  assign head_idx_o = lq_idx_t'(ix(head_q));

  // ---------------------------------------------------------------------------------------------
  // Ordering-violation search: loads at or after the store's LQ position that overlap it and
  // have produced data (done, or in DC2 with data read before the store was visible).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : viol_search
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic [NumLq-1:0] match;
      logic [ IdxW-1:0] lo;
      lo = ix(st_lq_pos_i[p]);
      for (int unsigned e = 0; e < NumLq; e++) begin
        qpos_t pos;
        pos = {phase_q[e], QIdxWidth'(e)};
        match[e] = st_valid_i[p] && valid_q[e] && !dev_q[e] &&
                   ((state_q[e] == LqDone) || in_dc2_i[e]) &&
                   !pos_older(pos, st_lq_pos_i[p]) &&
            (pa_q[e][PAddrWidth-1:BankLsb] == st_pa_i[p][PAddrWidth-1:BankLsb]) &&
            |(size_be(pa_q[e][2:0], size_q[e]) & st_be_i[p]);
      end
      // The oldest match: the first in circular order from the store's LQ position.
      viol_valid_o[p] = |match;
      viol_idx_o[p]   = lq_idx_t'(onehot_idx(first_from(match, lo)));
      viol_rob_o[p]   = rob_q[viol_idx_o[p][IdxW-1:0]];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Load-load ordering on a line invalidation. A load that read the line (done, in DC1 with a
  // lookup of the line, or in DC2 with DcHit) while an older load has not read yet (its address
  // unknown, or the same line) would return older data than that older load will see: every such
  // older load is marked, so its completion refetches and the younger load executes again.
  // Marking the older load, not the completed younger one, needs no completion slot and cannot
  // race the younger load's retirement (it cannot retire before the older one). Loads crossing
  // a doubleword count as reading any line. The search runs in age order from the head (rotated
  // vectors, one suffix OR); the loads in DC2 are applied after it (snoop_dc2).
  // ---------------------------------------------------------------------------------------------
  // Entry at age rank r (0: the head).
  function automatic logic [IdxW-1:0] at_rank(logic [IdxW:0] r);
    logic [IdxW:0] sum;
    sum = {1'b0, ix(head_q)} + r;
    if (sum >= (IdxW + 1)'(NumLq)) sum = sum - (IdxW + 1)'(NumLq);
    return sum[IdxW-1:0];
  endfunction

  // The walker's A/D compare-and-set is a write by this hart that younger loads must see: a load
  // that read the PTE's line before the lock keeps the old value, and the access whose walk
  // sets the bit may be an older load still parked on its micro-TLB miss. The locked line is
  // searched like an invalidated line in every cycle of the lock (a superset: a compare that
  // fails writes nothing), so that older load is marked and its completion refetches the
  // younger one. Snoops wait while the lock is held, so the two never share a cycle.
  assign inv_valid = snoop_valid_i || ad_lock_valid_i;
  assign inv_line  = ad_lock_valid_i ? ad_lock_line_i : snoop_line_i;

  // Classes of the entries that are not in DC2. Read the line: done with an address in the line,
  // or in DC1 with a lookup of the line (its tag compare sees the line still valid in this cycle
  // and its DC2 returns the old data). May read it later: not done, with the same line or an
  // address the LQ does not know (before the first pass, parked on a micro-TLB miss, or woken
  // and not yet translated again); a load in DC1 is not done, so it counts in both classes.
  // Crossing loads count as reading any line.
  always_comb begin : snoop_classify
    for (int unsigned e = 0; e < NumLq; e++) begin
      logic rd1;
      logic in2;
      logic nopa;
      line_eq[e] = (pa_q[e][PAddrWidth-1:SetIdxLsb] == inv_line[PAddrWidth-1:SetIdxLsb]);
      rd1 = 1'b0;
      in2 = 1'b0;
      for (int unsigned p = 0; p < NumAgus; p++) begin
        rd1 |= dc1_ld_valid_i[p] && (dc1_ld_idx_i[p][IdxW-1:0] == IdxW'(e)) &&
            (dc1_ld_pa_i[p][PAddrWidth-1:SetIdxLsb] == inv_line[PAddrWidth-1:SetIdxLsb]);
        in2 |= dc2_ld_valid_i[p] && (dc2_ld_idx_i[p][IdxW-1:0] == IdxW'(e));
      end
      nopa = (state_q[e] == LqIssue) || park_q[e] || xl_q[e];
      ent_done[e] = valid_q[e] && (state_q[e] == LqDone);
      snoop_read[e] = inv_valid && valid_q[e] && !dev_q[e] && !in2 &&
          ((ent_done[e] && (line_eq[e] || split_q[e])) || rd1);
      snoop_wait[e] = inv_valid && valid_q[e] && !ent_done[e] && !dev_q[e] && !in2 &&
          (nopa || line_eq[e] || split_q[e]);
    end
  end

  always_comb begin : snoop_search
    logic [NumLq-1:0] rank_read;
    logic [NumLq-1:0] rank_mark;
    logic             younger_read;
    for (int unsigned r = 0; r < NumLq; r++) begin
      rank_read[r] = snoop_read[at_rank((IdxW+1)'(r))];
    end
    younger_read = 1'b0;
    for (int r = int'(NumLq) - 1; r >= 0; r--) begin
      rank_mark[r] = snoop_wait[at_rank((IdxW+1)'(r))] && younger_read;
      younger_read |= rank_read[r];
    end
    snoop_mark_rank = '0;
    for (int unsigned r = 0; r < NumLq; r++) begin
      if (rank_mark[r]) snoop_mark_rank[at_rank((IdxW+1)'(r))] = 1'b1;
    end
  end

  // Loads in DC2: one read the line if the D-cache answered DcHit, else it reads later. That
  // answer comes late in the cycle (after the SECDED decoder and the event grants), so the age
  // search above leaves these entries out, and their two cases are applied after it from masks
  // of flops (the entries older than each DC2 load, whether a younger entry read the line): the
  // hit bits pass one AND-OR level into the mark registers.
  always_comb begin : snoop_dc2
    logic [NumAgus-1:0]            rd_ok;  // the DC2 load reads the line if it hits
    logic [NumAgus-1:0]            wt_ok;  // ... may read it later if it does not
    logic [NumAgus-1:0]            yr;  // an entry younger than it (not in DC2) read the line
    logic [NumAgus-1:0][NumLq-1:0] older;  // entries older than it
    logic [NumAgus-1:0][ IdxW-1:0] e2;
    logic [NumAgus-1:0]            rd;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      lq_vec_t younger;
      e2[p] = dc2_ld_idx_i[p][IdxW-1:0];
      rd_ok[p] = inv_valid && dc2_ld_valid_i[p] && valid_q[e2[p]] && !dev_q[e2[p]] &&
          (line_eq[e2[p]] || split_q[e2[p]]);
      wt_ok[p] = inv_valid && dc2_ld_valid_i[p] && valid_q[e2[p]] && !dev_q[e2[p]] &&
          (line_eq[e2[p]] || split_q[e2[p]] || dc2_ld_nopa_i[p]);
      if (e2[p] >= ix(head_q)) older[p] = from_mask(ix(head_q)) & ~from_mask(e2[p]);
      else older[p] = from_mask(ix(head_q)) | ~from_mask(e2[p]);
      younger = ~older[p];
      younger[e2[p]] = 1'b0;
      yr[p] = |(snoop_read & younger);
      rd[p] = dc2_ld_hit_i[p] && rd_ok[p];
    end
    snoop_mark = snoop_mark_rank;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic wt_mark;
      // Older waiting entries than a DC2 load that read the line.
      snoop_mark |= {NumLq{rd[p]}} & older[p] & snoop_wait;
      // The DC2 load itself, when it did not read and a younger entry did.
      wt_mark = yr[p];
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if (q != p) wt_mark |= rd[q] && older[q][e2[p]];
      end
      if (!dc2_ld_hit_i[p] && wt_ok[p] && wt_mark) snoop_mark[e2[p]] = 1'b1;
    end
  end

  assign snoop_mark_o = snoop_valid_i && (|snoop_mark);

  // The invalidation and the lock name a line: their offset bits are zero.
  logic unused_line_off;
  assign unused_line_off = ^inv_line[SetIdxLsb-1:0];

  // Oldest load without data: the lowest set bit of the age-ranked vector, AND-OR select. Only
  // LqDone counts as data produced (not a load in DC2, which may still miss): the answer then
  // reads LQ flops only and, for a given fence, can only change from pending to done (a load
  // leaves LqDone only with its entry), so elm_lsu registers the fence checks built on it (the
  // DC1 check of a fence's DC2 completion, the fence queue's head).
  always_comb begin : pend_oldest
    logic [NumLq-1:0] rank_pend;
    logic [NumLq-1:0] first;
    for (int unsigned r = 0; r < NumLq; r++) begin
      rank_pend[r] = valid_q[at_rank((IdxW+1)'(r))] && (state_q[at_rank((IdxW+1)'(r))] != LqDone);
    end
    first        = rank_pend & (~rank_pend + 1'b1);
    pend_valid_o = |rank_pend;
    pend_rob_o   = '0;
    for (int unsigned r = 0; r < NumLq; r++) begin
      pend_rob_o |= {RobIdxWidth{first[r]}} & rob_q[at_rank((IdxW+1)'(r))];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      state_q <= {NumLq{LqIssue}};
      viol_q <= '0;
      dev_q <= '0;
      split_q <= '0;
      pred_q <= '0;
      mask_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      free_q <= (LqIdxWidth + 1)'(NumLq);
      cand_vld_q <= '0;
      cand_idx_q <= '0;
      park_q <= '0;
      pst_q <= {NumLq{TlbHit}};
      pslot_q <= '0;
      pin_q <= '0;
      xl_q <= '0;
      hd_at_rob_q <= 1'b0;
      hd_idx_q <= '0;
    end else begin
      valid_q <= valid_d;
      state_q <= state_d;
      viol_q <= viol_d;
      dev_q <= dev_d;
      split_q <= split_d;
      pred_q <= pred_d;
      mask_q <= mask_d;
      head_q <= head_d;
      tail_q <= tail_d;
      free_q <= free_d;
      cand_vld_q <= cand_vld_d;
      cand_idx_q <= cand_idx_d;
      park_q <= park_d;
      pst_q <= pst_d;
      pslot_q <= pslot_d;
      pin_q <= pin_d;
      xl_q <= xl_d;
      hd_at_rob_q <= valid_q[ix(head_q)] && head_valid_i && rob_head[ix(head_q)];
      hd_idx_q <= ix(head_q);
    end
  end

  always_ff @(posedge clk_i) begin : payload_regs
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      if (alloc[s]) begin
        phase_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= pos_of_idx(
            QIdxWidth'(dis_uops_i[s].lq_idx), tail_q
        ) [QIdxWidth];
        sq_pos_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= pos_of_idx(
            QIdxWidth'(dis_uops_i[s].sq_idx), sq_tail_pos_i
        );
        rob_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_uops_i[s].rob_idx;
        pdst_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_uops_i[s].pdst;
        fp_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= (dis_uops_i[s].rd_type == RegFp);
        has_rd_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= (dis_uops_i[s].rd_type != RegNone);
        size_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_uops_i[s].mem_size;
        signed_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_uops_i[s].mem_signed;
        pred_pos_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_pred_pos_i[s];
        pc_idx_q[dis_uops_i[s].lq_idx[IdxW-1:0]] <= dis_pc_idx_i[s];
      end
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (ag_valid_i[p]) pa_q[ag_idx_i[p][IdxW-1:0]] <= ag_pa_i[p];
      if (res_valid_i[p] && (res_state_i[p] == LqWaitMshr)) begin
        mshr_q[res_idx_i[p][IdxW-1:0]] <= res_mshr_i[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign tail_pos_o   = tail_q;
  assign free_o       = free_q;
  assign ent_sq_pos_o = sq_pos_q;
  assign ent_viol_o   = viol_q;
  assign ent_live_o   = valid_q & ~killed & ~{NumLq{flush_i}};
  assign ent_pc_idx_o = pc_idx_q;

  // A load predicted to depend on a store waits while that store (same index and phase: the
  // entry cannot have wrapped twice while the load is in the queue) has no address.
  always_comb begin : pred_check
    for (int unsigned e = 0; e < NumLq; e++) begin
      logic [elm_cfg_pkg::idx_width(NumSq)-1:0] si;
      si = pred_pos_q[e][elm_cfg_pkg::idx_width(NumSq)-1:0];
      pred_wait[e] = pred_q[e] && sq_unres_i[si] && (sq_phase_i[si] == pred_pos_q[e][QIdxWidth]);
    end
  end

  assign ent_pred_wait_o = pred_wait;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumLq < 2 || NumLq > elm_cfg_pkg::MaxLqEntries) begin : gen_chk_lq
    $fatal(1, "elm_lsu_lq: Cfg.lq_entries must be in 2..MaxLqEntries");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_chk_alloc
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc[gs] |-> !valid_q[dis_uops_i[gs].lq_idx[IdxW-1:0]])
    else $error("elm_lsu_lq: allocation into a used entry");
  end
  a_retire_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retire_i != 0) |-> valid_q[ix(
      head_q
  )] && (state_q[ix(
      head_q
  )] == LqDone))
  else $error("elm_lsu_lq: a load retires before it is done");
  a_retire_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retire_i) <= 32'(pos_count(
      head_q, tail_q, QSize
  )))
  else $error("elm_lsu_lq: more loads retire than the queue holds");
  // The fence checks of elm_lsu are registered on this: a load leaves LqDone only with its entry
  // (retired, killed or flushed).
  for (genvar ge = 0; ge < NumLq; ge++) begin : gen_chk_done
    a_done_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q[ge] && (state_q[ge] == LqDone) && valid_d[ge]) |=> (state_q[ge] == LqDone))
    else $error("elm_lsu_lq: a load left LqDone while its entry stays");
  end
  a_repl_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (repl_take_i & ~repl_valid_o) == '0)
  else $error("elm_lsu_lq: replay taken without a candidate");
  a_repl_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cand_vld_q & (cand_vld_q + 1'b1)) == '0)
  else $error("elm_lsu_lq: replay candidates not filled from slot 0");
  for (genvar gk = 0; gk < NumAgus; gk++) begin : gen_chk_cand
    a_cand_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_vld_q[gk] |-> ready[cand_idx_q[gk]])
    else $error("elm_lsu_lq: replay candidate is not a ready load");
    for (genvar gj = gk + 1; gj < NumAgus; gj++) begin : gen_chk_distinct
      a_cand_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        cand_vld_q[gk] && cand_vld_q[gj] |-> (cand_idx_q[gk] != cand_idx_q[gj]))
      else $error("elm_lsu_lq: one load is two replay candidates");
    end
    a_cand_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        cand_vld_q[gk]
    ) && (cand_vld_q[gk] -> !$isunknown(
        cand_idx_q[gk]
    )))
    else $error("elm_lsu_lq: replay candidate X");
  end
  // A parked load is never a replay candidate and never in the pipe; a pinned slot exists.
  for (genvar ge = 0; ge < NumLq; ge++) begin : gen_chk_park
    a_park_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q[ge] && park_q[ge]) |-> ((state_q[ge] == LqReady) && !cand_mask[ge]))
    else $error("elm_lsu_lq: parked load is a replay candidate or not in LqReady");
    a_pin_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q[ge] && pin_q[ge]) |-> (32'(pslot_q[ge]) < NumAgus))
    else $error("elm_lsu_lq: load pinned to a miss slot that does not exist");
  end
  // The locked line replaces the invalidated line in the search: never both in one cycle.
  a_lock_no_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(snoop_valid_i && ad_lock_valid_i))
  else $error("elm_lsu_lq: line invalidation while the walker holds its A/D lock");
  a_dev_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_ld_take_i |-> dev_ld_valid_o)
  else $error("elm_lsu_lq: device load sent without a candidate");
  for (genvar ge = 0; ge < NumLq; ge++) begin : gen_chk_dev_mark
    a_dev_unmarked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q[ge] && dev_q[ge]) |-> !viol_q[ge])
    else $error("elm_lsu_lq: a device load is marked for refetch");
  end
  // The load-load search against a plain restatement of its rule (pairwise age compares of the
  // queue positions, no rotation, no late split): in a cycle with an invalidated or locked
  // line, every entry that has not read the line and may read it later, older than an entry that
  // read it, is marked at the edge (unless it is killed or flushed now, or found to be a device
  // load).
  logic [NumLq-1:0] chk_read;  // read the line: done, DC1 lookup of the line, DC2 with DcHit
  logic [NumLq-1:0] chk_wait;  // may read it later
  logic [NumLq-1:0] chk_mark;
  always_comb begin : chk_snoop
    for (int unsigned e = 0; e < NumLq; e++) begin
      logic d1;
      logic d2;
      logic hit2;
      logic nopa2;
      logic eq;
      d1 = 1'b0;
      d2 = 1'b0;
      hit2 = 1'b0;
      nopa2 = 1'b0;
      for (int unsigned p = 0; p < NumAgus; p++) begin
        if (dc1_ld_valid_i[p] && (32'(dc1_ld_idx_i[p]) == e) &&
            (dc1_ld_pa_i[p][PAddrWidth-1:SetIdxLsb] == inv_line[PAddrWidth-1:SetIdxLsb])) begin
          d1 = 1'b1;
        end
        if (dc2_ld_valid_i[p] && (32'(dc2_ld_idx_i[p]) == e)) begin
          d2    = 1'b1;
          hit2  = dc2_ld_hit_i[p];
          nopa2 = dc2_ld_nopa_i[p];
        end
      end
      eq = (pa_q[e][PAddrWidth-1:SetIdxLsb] == inv_line[PAddrWidth-1:SetIdxLsb]) || split_q[e];
      chk_read[e] = inv_valid && valid_q[e] && !dev_q[e] &&
          (((state_q[e] == LqDone) && eq) || d1 || (d2 && hit2 && eq));
      chk_wait[e] = inv_valid && valid_q[e] && !dev_q[e] && (state_q[e] != LqDone) &&
          (d2 ? (!hit2 && (eq || nopa2)) :
                (eq || (state_q[e] == LqIssue) || park_q[e] || xl_q[e]));
    end
    for (int unsigned e = 0; e < NumLq; e++) begin
      chk_mark[e] = 1'b0;
      for (int unsigned f = 0; f < NumLq; f++) begin
        if ((f != e) && chk_wait[e] && chk_read[f] && pos_older(
                {phase_q[e], QIdxWidth'(e)}, {phase_q[f], QIdxWidth'(f)}
            )) begin
          chk_mark[e] = 1'b1;
        end
      end
    end
  end
  for (genvar ge = 0; ge < NumLq; ge++) begin : gen_chk_snoop
    a_snoop_mark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chk_mark[ge] && !killed[ge] && !flush_i && !dev_d[ge]) |=> viol_q[ge])
    else $error("elm_lsu_lq: a load older than one that read an invalidated line is not marked");
  end
  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= (LqIdxWidth + 1)'(NumLq))
  else $error("elm_lsu_lq: free count above the queue size");
  // The registered ROB-head flag of the LQ head entry equals the compare it replaces in every
  // cycle (allocation into an empty queue and flushes included), so the device-load check and
  // the parking check at the head decide as the same-cycle compare would.
  a_head_rob_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[ix(
      head_q
  )] |-> (rob_head[ix(
      head_q
  )] == (rob_q[ix(
      head_q
  )] == head_idx_i)))
  else $error("elm_lsu_lq: ROB-head flag of the LQ head differs from the head compare");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_lsu_lq
