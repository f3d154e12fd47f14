// elm_lsu_dc2: DC2 stage of the load-store unit's address pipes: the outcome of each pass.
//
// Function: per pipe, from the DC2 stage register (s2_i), the D-cache response and the
//   forwarded bytes: the load result (merge of forwarded bytes over cache data, alignment,
//   extension), the cancel of the AG-cycle wakeup, the completion (load, store, fence,
//   exception, ordering mark), the next LQ state of the load (done, MSHR waits, replay, head,
//   predicted-store wait, parked on a micro-TLB miss), the store drain outcome, the head
//   sequencer's pass outcome, and the ordering marks sent by stores. Protocols:
//   doc/units/lsu.rst.
// Latency: combinational (DC2 cycle).
// Handshakes: none; the completions are valid for one cycle.
module elm_lsu_dc2
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumLq = Cfg.lq_entries
) (
    // ---- Clock and reset (assertions only) ------------------------------------------------------
    input  logic                       clk_i,               // clock
    input  logic                       rst_ni,              // asynchronous reset, active low
    // ---- Stage and recovery ---------------------------------------------------------------------
    input  stage_t       [NumAgus-1:0] s2_i,                // DC2 stage payload per pipe
    input  logic         [NumAgus-1:0] s2_vld_i,            // DC2 stage valid
    input  logic                       flush_i,             // commit flush
    input  br_update_t                 br_update_i,         // branch resolution
    // ---- D-cache and forwarding -----------------------------------------------------------------
    input  dc_rsp_t      [NumAgus-1:0] dc_rsp_i,            // lookup outcome
    input  word_t        [NumAgus-1:0] fwd_data_i,          // forwarded bytes
    input  be_t          [NumAgus-1:0] fwd_mask_i,          // bytes forwarded
    output logic         [NumAgus-1:0] dc_kill_o,           // squashed store drain
    // ---- Queue state ----------------------------------------------------------------------------
    input  logic         [  NumLq-1:0] lq_ent_viol_i,       // LQ entry marked for refetch
    input  logic         [  NumLq-1:0] lq_ent_live_i,       // LQ entry valid and not killed
    input  logic         [  NumLq-1:0] lq_ent_pred_wait_i,  // LQ entry waits for its store
    input  xlen_t        [NumAgus-1:0] lq_va_i,             // VA of the load in DC2
    input  logic         [NumAgus-1:0] viol_vld_i,          // store: an overlapping load
    input  lq_idx_t      [NumAgus-1:0] viol_idx_i,          // ... its LQ entry
    input  rob_idx_t     [NumAgus-1:0] viol_rob_i,          // ... its ROB entry
    input  word_t                      dev_data_i,          // device load data
    input  logic                       dev_err_i,           // device load error
    input  logic                       fq_valid_i,          // a fence waits in the fence queue
    input  logic         [NumAgus-1:0] fence_ok_i,          // DC2's fence was satisfied in DC1
    // ---- Head sequencer -------------------------------------------------------------------------
    input  hd_kind_e                   hu_kind_i,           // operation in progress
    input  logic                       hu_step_i,           // second part or AMO write
    input  word_t                      hu_lo_i,             // crossing load: first doubleword
    input  lq_idx_t                    hu_lq_idx_i,         // its LQ entry
    input  xlen_t                      hu_rd_val_i,         // destination value
    input  xlen_t                      hu_mem_wdata_i,      // value written (trace)
    input  logic                       hu_exc_i,            // completion is an access fault
    output hd_ev_e                     hu_ev_o,             // outcome of the pass
    output mshr_idx_t                  hu_ev_mshr_o,        // MSHR to wait for
    output word_t                      hu_ev_lo_o,          // doubleword read
    output xlen_t                      hu_ev_val_o,         // value for the destination
    output paddr_t                     hu_ev_pa_o,          // translated second part
    output logic                       hu_cap_amo_o,        // LR/SC/AMO pass to take
    output stage_t                     hu_cap_st_o,         // ... its operands
    // ---- Results --------------------------------------------------------------------------------
    output complete_t    [NumAgus-1:0] cpl_o,               // completion per pipe
    output logic         [NumAgus-1:0] cpl_primary_o,       // the pipe's completion is used
    output logic         [NumAgus-1:0] cpl_defer_o,         // store completion deferred
    output load_result_t [NumAgus-1:0] ld_res_o,            // load data
    output wakeup_t      [NumAgus-1:0] ld_cancel_o,         // data did not come
    output logic         [NumAgus-1:0] lq_res_valid_o,      // a load pass ended
    output lq_idx_t      [NumAgus-1:0] lq_res_idx_o,        // its entry
    output lq_state_e    [NumAgus-1:0] lq_res_state_o,      // next state
    output mshr_idx_t    [NumAgus-1:0] lq_res_mshr_o,       // MSHR to wait for
    output logic         [NumAgus-1:0] lq_res_tlb_wait_o,   // parked on a micro-TLB miss
    output logic         [NumAgus-1:0] viol_set_o,          // ordering mark sent
    output lq_idx_t      [NumAgus-1:0] viol_set_idx_o,      // marked entry
    output logic         [NumAgus-1:0] fq_push_o,           // fence enters the fence queue
    // ---- Store drain ----------------------------------------------------------------------------
    output logic                       drain_dc3_o,         // the drain hit: written in DC3
    output logic                       drain_fail_o,        // the oldest drain failed
    output sq_idx_t                    drain_fail_idx_o,    // its entry
    output dc_status_e                 drain_fail_st_o,     // why
    output mshr_idx_t                  drain_fail_mshr_o    // MSHR to wait for
);

  localparam int unsigned Last = NumAgus - 1;  // the pipe of the head sequencer's passes

  logic [NumAgus-1:0] viol_live;  // the load found in DC1 is still in the LQ

  // Ordering marks sent by stores in DC2 this cycle; a squashed drain is killed in the cache.
  // A load killed by a mispredict after the search is not marked (its ROB entry is gone).
  always_comb begin : dc2_marks
    for (int unsigned p = 0; p < NumAgus; p++) begin
      viol_live[p] = viol_vld_i[p] &&
          lq_ent_live_i[viol_idx_i[p][elm_cfg_pkg::idx_width(NumLq)-1:0]];
      viol_set_o[p] = s2_vld_i[p] && viol_live[p] && !flush_i &&
          !br_killed(s2_i[p].mask, br_update_i) &&
          (((s2_i[p].op == PipeStore) && !s2_i[p].exc_valid && !s2_i[p].hd) ||
           ((s2_i[p].op == PipeHdWr) && (dc_rsp_i[p].status == DcHit) && !dc_rsp_i[p].sc_fail));
      viol_set_idx_o[p] = viol_idx_i[p];
      dc_kill_o[p] = s2_vld_i[p] && (s2_i[p].op == PipeDrain) && s2_i[p].squash;
    end
  end

  always_comb begin : dc2_stage
    drain_dc3_o       = 1'b0;
    drain_fail_o      = 1'b0;
    drain_fail_idx_o  = '0;
    drain_fail_st_o   = DcConflict;
    drain_fail_mshr_o = '0;
    hu_ev_o           = HeNone;
    hu_ev_mshr_o      = dc_rsp_i[Last].mshr_idx;
    hu_ev_lo_o        = dc_rsp_i[Last].data;
    hu_ev_pa_o        = s2_i[Last].pa;
    hu_ev_val_o       = '0;
    hu_cap_amo_o      = 1'b0;
    hu_cap_st_o       = s2_i[0];
    for (int unsigned p = 0; p < NumAgus; p++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the search positions are used in DC1 only
      stage_t s;
      /* verilator lint_on UNUSEDSIGNAL */
      logic   live;
      logic   last_part;
      logic   marks;
      xlen_t  hu_val;
      be_t    ld_be;
      word_t  merged;
      logic   need_cache;
      logic   done;
      logic   marked;
      hd_ev_e ev;
      xlen_t  ev_val;
      s = s2_i[p];
      live = s2_vld_i[p] && ((s.op == PipeDrain) || (!flush_i && !br_killed(s.mask, br_update_i)));

      ld_be = size_be(s.pa[2:0], s.size);
      need_cache = |(ld_be & ~fwd_mask_i[p]);
      for (int unsigned b = 0; b < WordBytes; b++) begin
        merged[8*b+:8] = fwd_mask_i[p][b] ? fwd_data_i[p][8*b+:8] : dc_rsp_i[p].data[8*b+:8];
      end
      // A store in another pipe marking this load in the same cycle.
      marked = lq_ent_viol_i[s.lq_idx[elm_cfg_pkg::idx_width(NumLq)-1:0]];
      for (int unsigned q = 0; q < NumAgus; q++) begin
        marked |= viol_set_o[q] && (viol_set_idx_o[q] == s.lq_idx);
      end

      cpl_o[p]             = '0;
      cpl_o[p].rob_idx     = s.rob;
      cpl_o[p].tval        = s.va;
      cpl_o[p].mem_addr    = s.va;
      cpl_o[p].exc_cause   = s.exc_cause;
      ld_res_o[p]          = '0;
      ld_res_o[p].fp       = s.fp;
      ld_res_o[p].pdst     = s.pdst;
      ld_cancel_o[p]       = '0;
      ld_cancel_o[p].fp    = s.fp;
      ld_cancel_o[p].pdst  = s.pdst;
      lq_res_valid_o[p]    = live && (s.op == PipeLoad);
      lq_res_idx_o[p]      = s.lq_idx;
      lq_res_state_o[p]    = LqDone;
      lq_res_mshr_o[p]     = dc_rsp_i[p].mshr_idx;
      lq_res_tlb_wait_o[p] = 1'b0;
      cpl_defer_o[p]       = 1'b0;
      fq_push_o[p]         = 1'b0;
      done                 = 1'b0;
      ev                   = HeNone;
      ev_val               = '0;
      // A replay carries the PA only: its VA comes from the first pass (elm_mmu_lq_va).
      if (s.replay) begin
        cpl_o[p].tval     = lq_va_i[p];
        cpl_o[p].mem_addr = lq_va_i[p];
      end

      unique case (s.op)
        PipeLoad: begin
          if (s.exc_valid && s.xl_retry && !crosses(s.pa[2:0], s.size)) begin
            // Micro-TLB miss (or a fault record kept for the ROB head): the load parks in the
            // LQ, nothing completes; the LQ wakes it on the miss slot's levels (elm_lsu_lq)
            // and it replays with a lookup. A load crossing a doubleword completes with
            // refetch below (its second part is translated by the head sequencer).
            lq_res_state_o[p]    = LqReady;
            lq_res_tlb_wait_o[p] = 1'b1;
          end else if (s.exc_valid) begin
            cpl_o[p].valid     = live;
            cpl_o[p].exc_valid = !s.xl_retry;
            cpl_o[p].refetch   = s.xl_retry;
          end else if (s.dev_data) begin
            cpl_o[p].valid  = live;
            cpl_o[p].dev_ld = 1'b1;
            if (dev_err_i) begin
              cpl_o[p].exc_valid = 1'b1;
              cpl_o[p].exc_cause = ExcLoadAccessFault;
            end else begin
              ld_res_o[p].data = load_value(dev_data_i, s.pa[2:0], s.size, s.sgn, s.fp);
              done             = 1'b1;
            end
          end else if (s.dev || s.split) begin
            lq_res_state_o[p] = LqWaitHead;
          end else if (lq_ent_pred_wait_i[s.lq_idx[elm_cfg_pkg::idx_width(NumLq)-1:0]]) begin
            // Predicted to depend on an older store whose address is unknown: the load waits
            // in the LQ and replays once that store has its address.
            lq_res_state_o[p] = LqReady;
          end else if (!need_cache) begin
            ld_res_o[p].data = load_value(merged, s.pa[2:0], s.size, s.sgn, s.fp);
            done             = 1'b1;
          end else begin
            unique case (dc_rsp_i[p].status)
              DcHit: begin
                cpl_o[p].valid = live;
                if (dc_rsp_i[p].ecc_err) begin
                  cpl_o[p].exc_valid = 1'b1;
                  cpl_o[p].exc_cause = ExcHardwareError;
                end else if (dc_rsp_i[p].poisoned) begin
                  cpl_o[p].exc_valid = 1'b1;
                  cpl_o[p].exc_cause = ExcLoadAccessFault;
                end else begin
                  ld_res_o[p].data = load_value(merged, s.pa[2:0], s.size, s.sgn, s.fp);
                  done             = 1'b1;
                end
              end
              DcMiss:   lq_res_state_o[p] = LqWaitMshr;
              DcNoMshr: lq_res_state_o[p] = LqWaitAvail;
              default:  lq_res_state_o[p] = LqReady;
            endcase
          end
          if (done) begin
            cpl_o[p].valid    = live;
            cpl_o[p].refetch  = marked;
            cpl_o[p].wdata    = ld_res_o[p].data;
            ld_res_o[p].valid = live && s.has_rd;
          end
          ld_cancel_o[p].valid = live && s.has_rd && !done;
        end
        PipeStore: begin
          cpl_o[p].mem_wdata = s.st_value;
          if (s.exc_valid) begin
            cpl_o[p].valid     = live;
            cpl_o[p].exc_valid = !s.xl_retry;
            cpl_o[p].refetch   = s.xl_retry;
          end else if (s.hd) begin
            // Device and crossing stores complete from the head sequencer.
            cpl_o[p].valid = 1'b0;
          end else if (viol_live[p]) begin
            // The mark goes out now; the store's own completion comes later.
            cpl_o[p]         = '0;
            cpl_o[p].valid   = live;
            cpl_o[p].rob_idx = viol_rob_i[p];
            cpl_o[p].refetch = 1'b1;
            cpl_defer_o[p]   = live;
          end else begin
            cpl_o[p].valid = live;
          end
        end
        PipeAmo: begin
          // Exceptions complete here; anything else goes to the head sequencer (the micro-op
          // is at the ROB head, so only one is ever in flight).
          if (s.exc_valid) begin
            cpl_o[p].valid     = live;
            cpl_o[p].exc_valid = !s.xl_retry;
            cpl_o[p].refetch   = s.xl_retry;
          end else if (live) begin
            hu_cap_amo_o = 1'b1;
            hu_cap_st_o  = s;
          end
        end
        PipeHdRd: begin
          // AMO old value, LR, or one doubleword of a crossing load.
          xlen_t two;
          two = XLen'({dc_rsp_i[p].data, hu_lo_i} >> (8 * s.pa[2:0]));
          if (hu_kind_i == HkLdSplit) begin
            hu_val = load_value(two, 3'b000, s.size, s.sgn, s.fp);
          end else begin
            hu_val = load_value(dc_rsp_i[p].data, s.pa[2:0], s.size, s.sgn, s.fp);
          end
          lq_res_idx_o[p] = hu_lq_idx_i;
          unique case (dc_rsp_i[p].status)
            DcHit: begin
              if (dc_rsp_i[p].ecc_err || dc_rsp_i[p].poisoned) begin
                cpl_o[p].valid     = live;
                cpl_o[p].exc_valid = 1'b1;
                if (dc_rsp_i[p].ecc_err) cpl_o[p].exc_cause = ExcHardwareError;
                else if (hu_kind_i == HkAmo) cpl_o[p].exc_cause = ExcStoreAccessFault;
                else cpl_o[p].exc_cause = ExcLoadAccessFault;
                lq_res_valid_o[p] = live && (hu_kind_i != HkAmo);
                ev                = HeDone;
              end else if ((hu_kind_i == HkLdSplit) && !hu_step_i) begin
                ev = HeNext;
              end else begin
                ld_res_o[p].data = hu_val;
                done             = 1'b1;
                ev_val           = hu_val;
                if (hu_kind_i == HkAmo) begin
                  ev = HeCalc;
                end else begin
                  cpl_o[p].valid    = live;
                  cpl_o[p].wdata    = hu_val;
                  lq_res_valid_o[p] = live;
                  ev                = HeDone;
                end
              end
            end
            DcMiss:   ev = HeMshr;
            DcNoMshr: ev = HeAvail;
            default:  ev = HeRetry;
          endcase
          ld_res_o[p].valid    = live && s.has_rd && done;
          ld_cancel_o[p].valid = live && s.has_rd && !done;
        end
        PipeHdWr: begin
          // AMO new value, SC, or one doubleword of a crossing store. Ordering marks found in
          // DC1 go out first; the completion then follows in a pass of its own.
          last_part          = (hu_kind_i != HkStSplit) || hu_step_i;
          marks              = viol_set_o[p];
          hu_val             = (hu_kind_i == HkSc) ? {63'b0, dc_rsp_i[p].sc_fail} : hu_rd_val_i;
          cpl_o[p].mem_wdata = hu_mem_wdata_i;
          cpl_o[p].wdata     = hu_val;
          ev_val             = hu_val;
          if (dc_rsp_i[p].status == DcHit) begin
            done = (hu_kind_i == HkSc);
            ld_res_o[p].data = hu_val;
            if (marks) begin
              cpl_o[p]         = '0;
              cpl_o[p].valid   = live;
              cpl_o[p].rob_idx = viol_rob_i[p];
              cpl_o[p].refetch = 1'b1;
              ev               = last_part ? HeCpl : HeNext;
            end else if (last_part) begin
              // Memory is written: commit takes no interrupt before the instruction retires.
              cpl_o[p].valid  = live;
              cpl_o[p].dev_ld = 1'b1;
              ev              = HeDone;
            end else begin
              ev = HeNext;
            end
          end else if (dc_rsp_i[p].status == DcMiss) begin
            ev = HeMshr;
          end else if (dc_rsp_i[p].status == DcNoMshr) begin
            ev = HeAvail;
          end else begin
            ev = HeRetry;
          end
          ld_res_o[p].valid    = live && s.has_rd && done;
          ld_cancel_o[p].valid = live && s.has_rd && !done;
        end
        PipeHdXl: begin
          // Second part of a crossing access translated: a fault (stval: the first byte of
          // the second page when the access crosses a page, as the reference simulator
          // reports it, else the access address) or a micro-TLB miss (refetch) ends the
          // operation before either part is performed.
          lq_res_idx_o[p] = hu_lq_idx_i;
          if (s.exc_valid) begin
            cpl_o[p].valid     = live;
            cpl_o[p].exc_valid = !s.xl_retry;
            cpl_o[p].refetch   = s.xl_retry;
            if ((s.va[PageOffsetWidth-1:BankLsb] == '1) && (s.exc_cause != ExcLoadMisaligned) &&
                (s.exc_cause != ExcStoreMisaligned)) begin
              cpl_o[p].tval = {s.va[XLen-1:BankLsb] + 1'b1, 3'b000};
            end
            lq_res_valid_o[p] = live && (hu_kind_i == HkLdSplit);
            ev                = HeDone;
          end else begin
            ev = HeNext;
          end
        end
        PipeHdCpl: begin
          cpl_o[p].valid     = live;
          cpl_o[p].wdata     = hu_rd_val_i;
          cpl_o[p].mem_wdata = hu_mem_wdata_i;
          cpl_o[p].exc_valid = hu_exc_i;
          cpl_o[p].exc_cause = ExcStoreAccessFault;
          // The store has had its side effect: commit takes no interrupt before it.
          cpl_o[p].dev_ld    = 1'b1;
          ev                 = HeDone;
        end
        PipeFence: begin
          if (!fq_valid_i && fence_ok_i[p]) begin
            cpl_o[p].valid = live;
          end else begin
            fq_push_o[p] = live;
          end
        end
        PipeDrain: begin
          if (live && !s.squash) begin
            if (dc_rsp_i[p].status == DcHit) begin
              drain_dc3_o = 1'b1;
            end else begin
              drain_fail_o      = 1'b1;
              drain_fail_idx_o  = s.sq_idx;
              drain_fail_st_o   = dc_rsp_i[p].status;
              drain_fail_mshr_o = dc_rsp_i[p].mshr_idx;
            end
          end
        end
        default: ;
      endcase
      cpl_primary_o[p] = cpl_o[p].valid;
      // The stage registers are not reset and keep their payload when a stage empties: an
      // output the pipes share is driven by a valid stage only, never by a stale payload.
      if (s2_vld_i[p] && (ev != HeNone)) begin
        hu_ev_o     = ev;
        hu_ev_val_o = ev_val;
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1) begin : gen_chk_agus
    $fatal(1, "elm_lsu_dc2: Cfg.num_agus must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_pipe
    a_res_cancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ld_res_o[gp].valid && ld_cancel_o[gp].valid))
    else $error("elm_lsu_dc2: load result and cancel in the same cycle");
    a_mark_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni) viol_set_o[gp] |-> s2_vld_i[gp])
    else $error("elm_lsu_dc2: ordering mark without a pass in DC2");
    // Every live LR, SC or AMO pass without exception is handed to the head sequencer with its
    // own operands, whatever the other pipes' stage registers hold.
    a_cap_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_vld_i[gp] && (s2_i[gp].op == PipeAmo) && !s2_i[gp].exc_valid && !flush_i &&
       !br_killed(
        s2_i[gp].mask, br_update_i
    )) |-> (hu_cap_amo_o && (hu_cap_st_o == s2_i[gp])))
    else $error("elm_lsu_dc2: a live LR, SC or AMO pass was not handed to the head sequencer");
    // Head-sequencer passes run on the last pipe only.
    if (gp != Last) begin : gen_chk_hd_last
      a_hd_last :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(s2_vld_i[gp] && (s2_i[gp].op inside {PipeHdRd, PipeHdWr, PipeHdXl, PipeHdCpl})))
      else $error("elm_lsu_dc2: head-sequencer pass on a pipe other than the last");
    end
  end
  // A capture and a pass outcome come from a valid stage of that kind only.
  a_cap_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hu_cap_amo_o |-> cap_src())
  else $error("elm_lsu_dc2: head sequencer capture without a live LR, SC or AMO pass");
  a_ev_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hu_ev_o != HeNone) |-> (s2_vld_i[Last] &&
      (s2_i[Last].op inside {PipeHdRd, PipeHdWr, PipeHdXl, PipeHdCpl})))
  else $error("elm_lsu_dc2: head-sequencer outcome without a valid pass on the last pipe");

  function automatic logic cap_src();
    cap_src = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      cap_src |= s2_vld_i[p] && (s2_i[p].op == PipeAmo) && !s2_i[p].exc_valid && !flush_i &&
          !br_killed(s2_i[p].mask, br_update_i);
    end
  endfunction
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;
`endif

endmodule : elm_lsu_dc2
