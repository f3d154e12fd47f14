// elm_lsu_dc1: DC1 stage of the load-store unit's address pipes: the translation outcome.
//
// Function: per pipe, the micro-TLB's answer to the AG lookup of a first pass (or of the head
//   sequencer's translation pass) completes the registered AG payload: physical address,
//   main-memory range check (device access), exception and refetch, misaligned device
//   accesses, loads crossing a doubleword (split) and stores for the head sequencer. It gives
//   the D-cache the physical page of every lookup in DC1, the LQ and SQ their address writes,
//   the queue searches their enables, and flags a load that an older store in DC1 of another
//   pipe overlaps in the same cycle (neither sees the other in the queues: the load replays).
//   Protocols and stage budgets: doc/units/lsu.rst.
// Latency: combinational in DC1 (the micro-TLB answers one cycle after its AG lookup).
// Handshakes: none; dtlb_kill_o drops the micro-TLB lookup of a killed DC1 operation.
module elm_lsu_dc1
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumRob = Cfg.rob_entries
) (
    // ---- Clock and reset (assertions only) -------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- DC1 stage registers and recovery -------------------------------------------------------
    input stage_t [NumAgus-1:0] s1_i,  // AG payload, registered
    input logic [NumAgus-1:0] s1_vld_i,  // DC1 stage valid
    input logic [NumAgus-1:0] s1_xl_i,  // the operation looked up the micro-TLB in AG
    input logic flush_i,  // commit flush
    input br_update_t br_update_i,  // branch resolution
    input rob_idx_t head_idx_i,  // ROB head (age of same-cycle pairs)
    input hd_kind_e hu_kind_i,  // head-sequencer operation (translation pass)
    // ---- Micro-TLB answer (elm_mmu) --------------------------------------------------------------
    input tlb_lookup_rsp_t [NumAgus-1:0] dtlb_rsp_i,  // answer to the AG lookup
    output logic [NumAgus-1:0] dtlb_kill_o,  // the operation is killed: drop the lookup
    // ---- Translated payload ----------------------------------------------------------------------
    output stage_t [NumAgus-1:0] s1_o,  // DC1 payload with the physical address
    output logic [NumAgus-1:0] st_overlap_o,  // load overlapped by an older store in DC1
    // ---- D-cache --------------------------------------------------------------------------------
    output logic [NumAgus-1:0][TagWidth-1:0] dc_ppn_o,  // PA[55:12] of the DC1 lookup
    // ---- Queue writes and searches --------------------------------------------------------------
    output logic [NumAgus-1:0] lq_wr_valid_o,  // first pass of a load writes its LQ entry
    output logic [NumAgus-1:0] lq_wr_ok_o,  // no exception: the address is usable
    output logic [NumAgus-1:0] sq_wr_valid_o,  // a store writes its SQ entry
    output logic [NumAgus-1:0] sq_wr_nop_o,  // SC or AMO: no data
    output logic [NumAgus-1:0] fwd_search_o,  // load searches the SQ
    output logic [NumAgus-1:0] st_search_o  // store searches the LQ
);

  // ROB age relative to the head (no divider: compare and add).
  function automatic logic [RobIdxWidth:0] rob_age(rob_idx_t idx, rob_idx_t head);
    if (idx >= head) return {1'b0, idx} - {1'b0, head};
    return {1'b0, idx} + (RobIdxWidth + 1)'(NumRob) - {1'b0, head};
  endfunction

  logic [NumAgus-1:0] killed;  // flushed or on a mispredicted path

  // ---------------------------------------------------------------------------------------------
  // Translation outcome: a first pass (or translation pass) takes the micro-TLB's physical
  // address and status; replays, drains, prefetches and the other head-sequencer passes keep
  // their registered address.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : translate
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic hit;
      logic mis;
      logic crossing;
      logic is_lr;
      s1_o[p]  = s1_i[p];
      hit      = (dtlb_rsp_i[p].status == TlbHit);
      mis      = misaligned(s1_i[p].va[2:0], s1_i[p].size);
      crossing = crosses(s1_i[p].va[2:0], s1_i[p].size);
      is_lr    = (s1_i[p].amo_op == AmoLr);
      if (s1_xl_i[p]) begin
        s1_o[p].pa        = dtlb_rsp_i[p].pa;
        s1_o[p].dev       = !elm_cfg_pkg::in_mem(Cfg, 64'(dtlb_rsp_i[p].pa));
        s1_o[p].exc_valid = !hit;
        s1_o[p].exc_cause = dtlb_rsp_i[p].cause;
        // A micro-TLB miss: a load not crossing a doubleword parks in the LQ until the miss
        // slot's outcome (elm_lsu_dc2) and replays translated; other accesses complete with
        // refetch, the walk runs meanwhile and the access comes back from the ROB head.
        s1_o[p].xl_retry  = !hit && (dtlb_rsp_i[p].status != TlbFault);
        unique case (s1_i[p].op)
          // A misaligned device access raises the misaligned exception; in memory it is
          // performed (across a doubleword by the head sequencer).
          PipeLoad: begin
            if (hit && s1_o[p].dev && mis) begin
              s1_o[p].exc_valid = 1'b1;
              s1_o[p].exc_cause = ExcLoadMisaligned;
            end
            s1_o[p].split = crossing && !s1_o[p].dev;
          end
          // Device and crossing stores go to the head sequencer, decided on the physical
          // address.
          PipeStore: begin
            if (hit && s1_o[p].dev && mis) begin
              s1_o[p].exc_valid = 1'b1;
              s1_o[p].exc_cause = ExcStoreMisaligned;
            end
            s1_o[p].hd = s1_o[p].dev || crossing;
          end
          // LR, SC and AMOs need cacheable memory.
          PipeAmo: begin
            if (hit && s1_o[p].dev) begin
              s1_o[p].exc_valid = 1'b1;
              s1_o[p].exc_cause = is_lr ? ExcLoadAccessFault : ExcStoreAccessFault;
            end
          end
          // Second part of a crossing access: in device space the misaligned exception.
          PipeHdXl: begin
            if (hit && s1_o[p].dev) begin
              s1_o[p].exc_valid = 1'b1;
              s1_o[p].exc_cause = (hu_kind_i == HkLdSplit) ? ExcLoadMisaligned : ExcStoreMisaligned;
            end
          end
          default: ;
        endcase
      end
      dc_ppn_o[p] = s1_o[p].pa[PAddrWidth-1:TagLsb];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Queue writes and search enables
  // ---------------------------------------------------------------------------------------------
  // The searches are enabled from the registered payload only (a first-pass load that faults,
  // is a device access or splits completes without using the forwarded bytes; a store's
  // ordering mark is used in DC2 only if it has no exception and is not performed at the
  // head), so the micro-TLB status is not on the search path.
  always_comb begin : queue_ports
    for (int unsigned p = 0; p < NumAgus; p++) begin
      killed[p] = flush_i || br_killed(s1_i[p].mask, br_update_i);
      dtlb_kill_o[p] = s1_vld_i[p] && s1_xl_i[p] && killed[p];
      // A translated replay (a load that was parked on a micro-TLB miss) writes its address too.
      lq_wr_valid_o[p] = s1_vld_i[p] && (s1_i[p].op == PipeLoad) &&
                         (!s1_i[p].replay || s1_xl_i[p]) && !killed[p];
      lq_wr_ok_o[p] = !s1_o[p].exc_valid;
      // SC and AMO entries get no data: they are released when they retire.
      sq_wr_valid_o[p] = s1_vld_i[p] && !killed[p] && !s1_o[p].exc_valid &&
                       ((s1_i[p].op == PipeStore) || ((s1_i[p].op == PipeAmo) &&
                                                      (s1_i[p].amo_op != AmoLr)));
      sq_wr_nop_o[p] = (s1_i[p].op == PipeAmo);
      fwd_search_o[p] = s1_vld_i[p] && (s1_i[p].op == PipeLoad) && !s1_i[p].exc_valid &&
                        !s1_i[p].dev && !s1_i[p].split;
      // Stores performed at the head search when they write (PipeHdWr), not at issue.
      st_search_o[p] = s1_vld_i[p] && (((s1_i[p].op == PipeStore) && !s1_i[p].exc_valid &&
                                        !s1_i[p].hd) || (s1_i[p].op == PipeHdWr));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Same-cycle pairs: a store writes its SQ entry at the end of DC1 and a load's LQ address is
  // written then too, so a load and an older store in DC1 of two pipes see each other in
  // neither search. An overlap of their doublewords and bytes makes the load replay (it looks
  // again once the store is in the SQ and forwards from it).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : same_cycle_pairs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic ld_ok;
      be_t  ld_be;
      ld_ok = fwd_search_o[p] && !s1_o[p].exc_valid && !s1_o[p].dev && !s1_o[p].split;
      ld_be = size_be(s1_o[p].pa[2:0], s1_o[p].size);
      st_overlap_o[p] = 1'b0;
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if ((q != p) && st_search_o[q] && !s1_o[q].exc_valid && !s1_o[q].hd && ld_ok &&
            (s1_o[q].pa[PAddrWidth-1:BankLsb] == s1_o[p].pa[PAddrWidth-1:BankLsb]) &&
            (|(ld_be & s1_o[q].be)) &&
            (rob_age(
                s1_i[q].rob, head_idx_i
            ) < rob_age(
                s1_i[p].rob, head_idx_i
            ))) begin
          st_overlap_o[p] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_lsu_dc1: Cfg.num_agus must be in 1..MaxAgus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_xl
    a_xl_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s1_vld_i[gp] && s1_xl_i[gp]) |-> dtlb_rsp_i[gp].valid)
    else $error("elm_lsu_dc1: no micro-TLB answer for a DC1 lookup");
    a_xl_first_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s1_vld_i[gp] && s1_xl_i[gp]) |-> ((s1_i[gp].op == PipeLoad) || (!s1_i[gp].replay &&
        ((s1_i[gp].op == PipeStore) || (s1_i[gp].op == PipeAmo) || (s1_i[gp].op == PipeHdXl) ||
        (s1_i[gp].op == PipePrefetch)))))
    else $error("elm_lsu_dc1: micro-TLB answer taken by an operation that did not look up");
    // A translated replay carries no device data and no exception of its own (AG found none).
    a_xl_replay_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s1_vld_i[gp] && s1_xl_i[gp] && s1_i[gp].replay) |-> (!s1_i[gp].dev_data &&
        !s1_i[gp].exc_valid))
    else $error("elm_lsu_dc1: translated replay of a device load or with an exception");
  end
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;
`endif

endmodule : elm_lsu_dc1
