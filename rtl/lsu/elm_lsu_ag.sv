// elm_lsu_ag: AG stage of the load-store unit's address pipes.
//
// Function: per pipe, the source of the AG slot (the issue unit's micro-op, or in an empty
//   slot a head-sequencer pass, a stream-prefetch lookup, a store drain or a load replay, in
//   that order of priority on the last pipe and replays on the others), the virtual address
//   (rs1 + immediate), the data micro-TLB lookup request of every load and store (misaligned
//   ones included, PMP for the bytes of the first doubleword), of the head sequencer's
//   translation pass and of a prefetch lookup (nonspec from the LQ's and SQ's registered
//   ROB-head flags of the micro-op's entry), the alignment checks of LR/SC/AMOs, and the
//   AG-cycle outputs: D-cache request (set and bank from the address's page offset), LQ
//   virtual-address write and load wakeup. The translation outcome is taken in DC1
//   (elm_lsu_dc1). Protocols: doc/units/lsu.rst.
// Latency: combinational (AG cycle; the micro-TLB answers in DC1).
// Handshakes: the *_take outputs accept the internal operations offered in this cycle.
module elm_lsu_ag
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned SsitW = 8,  // SSIT index width of the store-set predictor
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumLq = Cfg.lq_entries,
    localparam int unsigned NumSq = Cfg.sq_entries,
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb
) (
    // ---- Clock and reset (assertions only) -------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    input issue_t [NumAgus-1:0] mem_issue_i,  // micro-ops from the issue unit
    input logic flush_i,  // commit flush
    input br_update_t br_update_i,  // branch resolution
    input rob_idx_t head_idx_i,  // ROB head (registered; checked against)
    input logic [NumLq-1:0] lq_rob_head_i,  // LQ entry's ROB index is the head (registered)
    input logic [NumSq-1:0] sq_rob_head_i,  // SQ entry's ROB index is the head (registered)
    input logic [NumAgus-1:0][SsitW-1:0] ag_pc_idx_i,  // SSIT index of the micro-op PC
    input qpos_t [NumLq-1:0] lq_ent_sq_pos_i,  // first younger store per LQ entry
    input qpos_t [NumSq-1:0] sq_ent_lq_pos_i,  // first younger load per SQ entry
    input logic lsu_block_i,  // head sequencer or FENCE.I: no replays or prefetches
    input logic sq_cpl_valid_i,  // a deferred store completion waits
    input logic fq_head_ok_i,  // the oldest waiting fence completes
    input logic [NumAgus-1:0] repl_valid_i,  // LQ replay candidate k
    input lq_idx_t [NumAgus-1:0] repl_idx_i,  // its entry
    input paddr_t [NumAgus-1:0] repl_pa_i,  // its address
    input mem_size_e [NumAgus-1:0] repl_size_i,  // its size
    input logic [NumAgus-1:0] repl_signed_i,  // sign extension
    input logic [NumAgus-1:0] repl_fp_i,  // FP destination
    input logic [NumAgus-1:0] repl_has_rd_i,  // writes a register
    input preg_t [NumAgus-1:0] repl_pdst_i,  // destination
    input rob_idx_t [NumAgus-1:0] repl_rob_i,  // ROB entry
    input qpos_t [NumAgus-1:0] repl_sq_pos_i,  // first younger store
    input br_mask_t [NumAgus-1:0] repl_mask_i,  // branch mask
    input logic [NumAgus-1:0] repl_dev_i,  // device load with its data
    input logic drain_valid_i,  // a committed store to drain
    input sq_idx_t drain_idx_i,  // its entry
    input paddr_t drain_pa_i,  // its address
    input be_t drain_be_i,  // its byte enables
    input word_t drain_data_i,  // its data
    input logic drain_fail_i,  // the oldest drain failed in DC2
    input logic pf_valid_i,  // a prefetch lookup waits
    input logic [LineW-1:0] pf_line_i,  // its line
    input xlen_t pf_va_i,  // its virtual address (translated and checked like a load)
    input logic rr_drain_i,  // drain and replay alternate: drain next
    input logic hu_pass_req_i,  // head sequencer pass waits
    input logic hu_pass_cpl_i,  // completion-only pass
    input logic hu_pass_xl_i,  // translation pass
    input logic hu_pass_wr_i,  // write pass
    input logic hu_pass_has_rd_i,  // the pass writes the destination
    input paddr_t hu_pass_pa_i,  // address of the pass
    input be_t hu_pass_be_i,  // byte enables of the pass
    input hd_kind_e hu_kind_i,  // operation
    input xlen_t hu_va_i,  // virtual address
    input mem_size_e hu_size_i,  // size
    input logic hu_sgn_i,  // sign extension
    input logic hu_fp_i,  // FP destination
    input preg_t hu_pdst_i,  // destination
    input rob_idx_t hu_rob_i,  // ROB entry
    input lq_idx_t hu_lq_idx_i,  // LQ entry
    input qpos_t hu_lq_pos_i,  // first younger load
    input word_t hu_data_i,  // write data
    input xlen_t hu_mem_wdata_i,  // value written (trace)
    output stage_t [NumAgus-1:0] ag_o,  // AG stage payload
    output logic [NumAgus-1:0] ag_valid_o,  // AG stage valid
    output tlb_lookup_req_t [NumAgus-1:0] dtlb_req_o,  // micro-TLB lookup
    output dc_req_t [NumAgus-1:0] dc_req_o,  // D-cache lookup
    output wakeup_t [NumAgus-1:0] ld_wakeup_o,  // load destination wakeup
    output logic hu_pass_take_o,  // the head sequencer pass enters AG
    output logic pf_take_o,  // a prefetch lookup enters AG
    output logic drain_take_o,  // a store drain enters AG
    output logic rr_drain_o,  // drain next (when both wait)
    output logic [NumAgus-1:0] repl_take_o,  // replay candidate k enters AG
    output logic [NumAgus-1:0] lq_ag_valid_o,  // first pass of a load
    output lq_idx_t [NumAgus-1:0] lq_ag_idx_o,  // its LQ entry
    output xlen_t [NumAgus-1:0] lq_ag_va_o  // its virtual address
);

  localparam int unsigned Last = NumAgus - 1;  // the pipe that carries internal operations
  localparam int unsigned CandW = elm_cfg_pkg::idx_width(NumAgus);
  localparam int unsigned LqIdxW = elm_cfg_pkg::idx_width(NumLq);
  localparam int unsigned SqIdxW = elm_cfg_pkg::idx_width(NumSq);

  logic use_int;  // the last pipe's empty slot carries an internal operation
  logic int_is_drain;  // ... and it is a store drain
  logic [NumAgus-1:0] pipe_repl;  // the pipe carries a replay this cycle
  logic [NumAgus-1:0][CandW-1:0] pipe_cand;  // which replay candidate
  xlen_t hu_va2;  // virtual address of a crossing access's second part

  // Internal operation for an empty slot of the last pipe: a head-sequencer pass first, else a
  // load replay or a store drain, alternating when both wait. Replays (which complete) pause
  // while a deferred completion waits for an empty completion slot, and, like prefetches,
  // while the head sequencer or a FENCE.I clean holds the pipes.
  always_comb begin : int_select
    int unsigned next_cand;
    logic        replays_ok;
    logic        pf_ok;
    replays_ok = !sq_cpl_valid_i && !fq_head_ok_i && !flush_i && !lsu_block_i;
    pf_ok = pf_valid_i && !lsu_block_i;
    hu_pass_take_o = hu_pass_req_i && !mem_issue_i[Last].valid && !flush_i;
    // A prefetch goes first: it is at most one lookup per line of a stream.
    int_is_drain = drain_valid_i && (!(repl_valid_i[0] && replays_ok) || rr_drain_i) && !pf_ok;
    use_int      = !mem_issue_i[Last].valid && !hu_pass_take_o &&
                   ((repl_valid_i[0] && replays_ok) || drain_valid_i || pf_ok);
    pf_take_o = use_int && pf_ok;
    drain_take_o = use_int && int_is_drain;
    rr_drain_o = rr_drain_i;
    if (use_int && !pf_ok) rr_drain_o = !int_is_drain;
    // Replays: the last pipe's internal slot first, then every other empty issue slot.
    repl_take_o = '0;
    pipe_repl   = '0;
    pipe_cand   = '0;
    next_cand   = 0;
    if (use_int && !pf_take_o && !drain_take_o) begin
      pipe_repl[Last] = 1'b1;
      repl_take_o[0]  = 1'b1;
      next_cand       = 1;
    end
    for (int p = 0; p < int'(Last); p++) begin
      if (!mem_issue_i[p].valid && replays_ok && (next_cand < NumAgus)) begin
        if (repl_valid_i[CandW'(next_cand)]) begin
          pipe_repl[p]                   = 1'b1;
          pipe_cand[p]                   = CandW'(next_cand);
          repl_take_o[CandW'(next_cand)] = 1'b1;
          next_cand                      = next_cand + 1;
        end
      end
    end
  end

  always_comb begin : ag_stage
    for (int unsigned p = 0; p < NumAgus; p++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // rs3_data and rm belong to the FP issue port
      issue_t                   iss;
      /* verilator lint_on UNUSEDSIGNAL */
      xlen_t                    va;
      logic                     crossing;
      logic                     is_lr;
      logic   [2*WordBytes-1:0] be2;
      iss              = mem_issue_i[p];
      va               = iss.rs1_data + sext_imm(iss.uop.imm);
      // Only the page offset of the address and the micro-op decide here: the translation,
      // the main-memory range check and what follows from them (device access, access
      // fault, head-sequencer store) are taken in DC1 from the micro-TLB's answer.
      crossing         = crosses(va[2:0], iss.uop.mem_size);
      is_lr            = (iss.uop.amo_op == AmoLr);
      be2              = size_be2(va[2:0], iss.uop.mem_size);

      ag_o[p]          = '0;
      ag_o[p].va       = va;
      ag_o[p].pa       = va[PAddrWidth-1:0];
      ag_o[p].size     = iss.uop.mem_size;
      ag_o[p].sgn      = iss.uop.mem_signed;
      ag_o[p].fp       = (iss.uop.rd_type == RegFp);
      ag_o[p].has_rd   = (iss.uop.rd_type != RegNone);
      ag_o[p].pdst     = iss.uop.pdst;
      ag_o[p].rob      = iss.uop.rob_idx;
      ag_o[p].lq_idx   = iss.uop.lq_idx;
      ag_o[p].sq_idx   = iss.uop.sq_idx;
      ag_o[p].sq_pos   = lq_ent_sq_pos_i[iss.uop.lq_idx[elm_cfg_pkg::idx_width(NumLq)-1:0]];
      ag_o[p].lq_pos   = sq_ent_lq_pos_i[iss.uop.sq_idx[elm_cfg_pkg::idx_width(NumSq)-1:0]];
      ag_o[p].mask     = br_mask_update(iss.uop.br_mask, br_update_i);
      ag_o[p].be       = be2[WordBytes-1:0];
      ag_o[p].be_hi    = be2[2*WordBytes-1:WordBytes];
      ag_o[p].wdata    = rotl_bytes(iss.rs2_data, va[2:0]);
      ag_o[p].st_value = cut_size(iss.rs2_data, iss.uop.mem_size);
      ag_o[p].amo_op   = iss.uop.amo_op;
      ag_o[p].pc_idx   = MaxSsitW'(ag_pc_idx_i[p]);
      unique case (iss.uop.fu)
        FuLoad: begin
          ag_o[p].op    = PipeLoad;
          ag_o[p].split = crossing;
        end
        FuStore: begin
          ag_o[p].op = PipeStore;
          ag_o[p].hd = crossing;
        end
        FuFence: ag_o[p].op = PipeFence;
        FuAmo: begin
          // LR, SC and AMOs need natural alignment: a misaligned one raises its exception
          // without a translation; an aligned one is checked in DC1.
          ag_o[p].op        = PipeAmo;
          ag_o[p].exc_valid = misaligned(va[2:0], iss.uop.mem_size);
          ag_o[p].exc_cause = is_lr ? ExcLoadMisaligned : ExcStoreMisaligned;
        end
        default: ag_o[p].op = PipeNone;
      endcase
      ag_valid_o[p] = iss.valid && !flush_i && !br_killed(iss.uop.br_mask, br_update_i) &&
          (ag_o[p].op != PipeNone);

      if (((p == Last) && (hu_pass_take_o || pf_take_o || drain_take_o)) || pipe_repl[p]) begin
        ag_o[p] = '0;
        if ((p == Last) && hu_pass_take_o) begin
          if (hu_pass_cpl_i) ag_o[p].op = PipeHdCpl;
          else if (hu_pass_xl_i) ag_o[p].op = PipeHdXl;
          else ag_o[p].op = hu_pass_wr_i ? PipeHdWr : PipeHdRd;
          ag_o[p].pa       = hu_pass_pa_i;
          ag_o[p].va       = hu_va_i;
          ag_o[p].size     = hu_size_i;
          ag_o[p].sgn      = hu_sgn_i;
          ag_o[p].fp       = hu_fp_i;
          ag_o[p].has_rd   = hu_pass_has_rd_i;
          ag_o[p].pdst     = hu_pdst_i;
          ag_o[p].rob      = hu_rob_i;
          ag_o[p].lq_idx   = hu_lq_idx_i;
          ag_o[p].lq_pos   = hu_lq_pos_i;
          ag_o[p].be       = hu_pass_be_i;
          ag_o[p].wdata    = hu_data_i;
          ag_o[p].st_value = hu_mem_wdata_i;
          // A translation pass (PipeHdXl) takes the second part's address and checks in DC1.
        end else if ((p == Last) && pf_take_o) begin
          ag_o[p].op = PipePrefetch;
          ag_o[p].pa = {pf_line_i, 6'b000000};
          ag_o[p].va = pf_va_i;
        end else if ((p == Last) && drain_take_o) begin
          ag_o[p].op     = PipeDrain;
          ag_o[p].pa     = drain_pa_i;
          ag_o[p].va     = XLen'(drain_pa_i);
          ag_o[p].be     = drain_be_i;
          ag_o[p].wdata  = drain_data_i;
          ag_o[p].sq_idx = drain_idx_i;
          ag_o[p].squash = drain_fail_i;
        end else begin
          ag_o[p].op       = PipeLoad;
          ag_o[p].replay   = 1'b1;
          ag_o[p].dev      = repl_dev_i[pipe_cand[p]];
          ag_o[p].dev_data = repl_dev_i[pipe_cand[p]];
          ag_o[p].pa       = repl_pa_i[pipe_cand[p]];
          ag_o[p].va       = XLen'(repl_pa_i[pipe_cand[p]]);
          ag_o[p].size     = repl_size_i[pipe_cand[p]];
          ag_o[p].sgn      = repl_signed_i[pipe_cand[p]];
          ag_o[p].fp       = repl_fp_i[pipe_cand[p]];
          ag_o[p].has_rd   = repl_has_rd_i[pipe_cand[p]];
          ag_o[p].pdst     = repl_pdst_i[pipe_cand[p]];
          ag_o[p].rob      = repl_rob_i[pipe_cand[p]];
          ag_o[p].lq_idx   = repl_idx_i[pipe_cand[p]];
          ag_o[p].sq_pos   = repl_sq_pos_i[pipe_cand[p]];
          ag_o[p].mask     = br_mask_update(repl_mask_i[pipe_cand[p]], br_update_i);
        end
        ag_valid_o[p] = !(pipe_repl[p] && br_killed(repl_mask_i[pipe_cand[p]], br_update_i)) &&
            !(pipe_repl[p] && flush_i);
      end
    end
  end

  // Data micro-TLB lookup of a first pass (the answer comes in DC1, elm_lsu_dc1).
  // Every load and store is translated, misaligned ones too (PMP sees the bytes of the first
  // doubleword); a misaligned LR, SC or AMO raises its exception without an access. The last
  // pipe's port serves the head sequencer's translation pass, in a slot without an issue.
  assign hu_va2 = {hu_va_i[XLen-1:BankLsb] + 1'b1, 3'b000};

  always_comb begin : ag_dtlb
    for (int unsigned p = 0; p < NumAgus; p++) begin
      xlen_t     va;
      mem_size_e size;
      logic      is_amo;
      va = mem_issue_i[p].rs1_data + sext_imm(mem_issue_i[p].uop.imm);
      size = mem_issue_i[p].uop.mem_size;
      is_amo = (mem_issue_i[p].uop.fu == FuAmo);
      dtlb_req_o[p] = '0;
      dtlb_req_o[p].valid = mem_issue_i[p].valid && !flush_i &&
          !br_killed(mem_issue_i[p].uop.br_mask, br_update_i) &&
          ((mem_issue_i[p].uop.fu == FuLoad) || (mem_issue_i[p].uop.fu == FuStore) ||
           (is_amo && !misaligned(va[2:0], size)));
      dtlb_req_o[p].vaddr = va;
      dtlb_req_o[p].access = ((mem_issue_i[p].uop.fu == FuLoad) ||
                              (is_amo && (mem_issue_i[p].uop.amo_op == AmoLr))) ? AccLoad : AccStore;
      dtlb_req_o[p].size = part1_pmp_size(va[2:0], size);
      // At the ROB head: the registered flag of the micro-op's own LQ entry (load, LR) or SQ
      // entry (store, SC, AMO), which holds its ROB index, not a compare with the head here.
      if (uses_lq(mem_issue_i[p].uop.fu, mem_issue_i[p].uop.amo_op)) begin
        dtlb_req_o[p].nonspec = lq_rob_head_i[mem_issue_i[p].uop.lq_idx[LqIdxW-1:0]];
      end else begin
        dtlb_req_o[p].nonspec = sq_rob_head_i[mem_issue_i[p].uop.sq_idx[SqIdxW-1:0]];
      end
      // A prefetch lookup is translated like a load (PMP, main memory); the address mux is
      // selected by registered state only (no issued micro-op, no translation pass), its
      // valid by the AG choice.
      if ((p == Last) && !mem_issue_i[p].valid) begin
        dtlb_req_o[p].valid   = pf_take_o;
        dtlb_req_o[p].vaddr   = pf_va_i;
        dtlb_req_o[p].access  = AccLoad;
        dtlb_req_o[p].size    = 3'd4;
        dtlb_req_o[p].nonspec = 1'b0;
      end
      if ((p == Last) && hu_pass_take_o && hu_pass_xl_i) begin
        dtlb_req_o[p].valid   = 1'b1;
        dtlb_req_o[p].vaddr   = hu_va2;
        dtlb_req_o[p].access  = (hu_kind_i == HkLdSplit) ? AccLoad : AccStore;
        dtlb_req_o[p].size    = part2_pmp_size(hu_va_i[2:0], hu_size_i);
        dtlb_req_o[p].nonspec = 1'b1;
      end
    end
  end

  // D-cache requests, the LQ virtual-address write and wakeups of the AG cycle.
  always_comb begin : ag_outputs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic first_load;
      first_load = ag_valid_o[p] && (ag_o[p].op == PipeLoad) && !ag_o[p].replay;
      lq_ag_valid_o[p] = first_load;
      lq_ag_idx_o[p] = ag_o[p].lq_idx;
      lq_ag_va_o[p] = ag_o[p].va;

      // The request depends on the micro-op, the address's page offset and registered state
      // only: a first-pass load asks unless it crosses a doubleword (split); one that turns
      // out to fault or to be a device access in DC1 is killed in DC2 (no allocation). Only
      // PA[11:0] is read here: the page follows in DC1 (dc_ppn_o of elm_lsu).
      dc_req_o[p] = '0;
      dc_req_o[p].valid = ag_valid_o[p] &&
                          (((ag_o[p].op == PipeLoad) && !ag_o[p].exc_valid && !ag_o[p].dev &&
                            !ag_o[p].split) || (ag_o[p].op == PipeDrain) ||
                           (ag_o[p].op == PipePrefetch) || (ag_o[p].op == PipeHdRd) ||
                           (ag_o[p].op == PipeHdWr));
      unique case (ag_o[p].op)
        PipeDrain: dc_req_o[p].op = DcOpStore;
        PipeHdRd:  dc_req_o[p].op = (hu_kind_i == HkLr) ? DcOpLr : DcOpLoad;
        PipeHdWr:  dc_req_o[p].op = (hu_kind_i == HkSc) ? DcOpSc : DcOpStore;
        default:   dc_req_o[p].op = DcOpLoad;
      endcase
      dc_req_o[p].pa = ag_o[p].pa;
      dc_req_o[p].be = ag_o[p].be;
      dc_req_o[p].wdata = ag_o[p].wdata;

      ld_wakeup_o[p].valid = ag_valid_o[p] && ag_o[p].has_rd &&
                             ((ag_o[p].op == PipeLoad) || (ag_o[p].op == PipeHdRd) ||
                              (ag_o[p].op == PipeHdWr));
      ld_wakeup_o[p].fp = ag_o[p].fp;
      ld_wakeup_o[p].pdst = ag_o[p].pdst;
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_lsu_ag: Cfg.num_agus must be in 1..MaxAgus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  a_one_internal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hu_pass_take_o, pf_take_o, drain_take_o}
  ))
  else $error("elm_lsu_ag: two internal operations in one slot");
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_repl
    a_repl_issue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_repl[gp] |-> !mem_issue_i[gp].valid)
    else $error("elm_lsu_ag: replay in a slot with an issued micro-op");
    // The lookup of an issued micro-op is nonspec exactly when the micro-op is the ROB head: the
    // registered flag of its queue entry equals the compare it replaces.
    a_nonspec_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mem_issue_i[gp].valid && dtlb_req_o[gp].valid) |->
        (dtlb_req_o[gp].nonspec == (mem_issue_i[gp].uop.rob_idx == head_idx_i)))
    else $error("elm_lsu_ag: nonspec of an issued micro-op differs from the head compare");
  end
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_clk;
  assign unused_clk = clk_i ^ rst_ni;
`endif

endmodule : elm_lsu_ag
