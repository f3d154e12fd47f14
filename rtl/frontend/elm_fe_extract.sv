// elm_fe_extract: F2 instruction extraction and RVC realignment of one fetch window.
//
// Function: per parcel, in parallel: a parcel at or after the first one starts an instruction
//   when the parcel before it does not start a 32-bit one. The F1 prediction is accepted when
//   its parcel starts an instruction of the predicted kind and size; instructions after an
//   accepted taken branch are not written. Each start (and the pending low parcel of a 32-bit
//   instruction from the previous window, as slot 0) gets its rank; slot k is the start of rank
//   k, so up to PushWidth slots are written per cycle and the rest follows in the next cycle. A
//   32-bit instruction starting in the last parcel becomes the new pending parcel. Fetch PMP per
//   instruction: the first instruction with a parcel in a failing granule is written as a
//   fault slot (fault_hi when only its second parcel fails) and ends the window (fault_o).
//   Also gives the history after the slots, the resume-buffer allocation, and the registered
//   (F3) redirect. Fault and miss responses of the whole window are handled by the caller.
// Latency: combinational (F2); its outputs reach F0 only through registers. clk_i and rst_ni
//   clock the assertions only.
// Handshakes: none; outputs count only with valid_i (the window is taken this cycle).
module elm_fe_extract
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned WinParcels = 16,  // parcels per window
    parameter int unsigned PushWidth  = 8    // slots written per cycle
) (
    // ---- Clock and reset (assertions) ----------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Inputs --------------------------------------------------------------------------------
    input logic valid_i,  // the window is taken this cycle (else count_o is 0)
    input fe_block_t blk_i,  // fetch window (a hit)
    input wparcel_t start_i,  // first parcel to take
    input fe_pend_t pend_i,  // pending low parcel
    input ghist_t ghist_i,  // speculative history before the slots
    // ---- Slots ---------------------------------------------------------------------------------
    output logic [$clog2(PushWidth+1)-1:0] count_o,  // slots written
    output fetch_slot_t [PushWidth-1:0] slots_o,  // slots, valid contiguous from 0
    // ---- Next state ----------------------------------------------------------------------------
    output logic done_o,  // window finished this cycle
    output logic fault_o,  // ... with a fetch-fault slot: fetch stops
    output wparcel_t next_start_o,  // first parcel next cycle (not done)
    output fe_pend_t pend_o,  // new pending low parcel (valid only when done)
    output ghist_t ghist_o,  // history after the slots
    output logic resume_o,  // keep the window for resume
    output xlen_t resume_pc_o,  // its fall-through address
    output xlen_t resume_next_o,  // address of the window after it
    output fe_f3_t f3_o  // redirect for the next cycle (valid only when done)
);

  localparam int unsigned RankWidth = $clog2(MaxWinParcels + 2);
  localparam int unsigned CountWidth = $clog2(PushWidth + 1);
  localparam int unsigned WinOffWidth = $clog2(2 * WinParcels);  // byte offset in a window
  localparam wparcel_t LastParcel = wparcel_t'(WinParcels - 1);
  localparam int unsigned ColWidth = $clog2(WinParcels);

  typedef logic [RankWidth-1:0] rank_t;

  xlen_t                     base;  // window address
  xlen_t                     base_next;  // next window
  logic     [WinParcels-1:0] is32;
  cf_kind_e [WinParcels-1:0] kind;
  logic     [WinParcels-1:0] st;  // an instruction starts here
  logic     [WinParcels-1:0] emit;  // ... and is written (this or a later cycle)
  rank_t    [WinParcels-1:0] rank;  // slot number of the instruction starting here
  wparcel_t                  first;  // first parcel that can start an instruction
  logic                      cross_here;  // a 32-bit instruction starts in the last parcel
  logic                      pred_ok;  // F1's taken prediction names an instruction start
  wparcel_t                  pt;  // its parcel
  logic     [  ColWidth-1:0] pti;  // ... as an index into this window
  cf_kind_e                  pend_kind;
  logic                      pend_is32;
  logic                      pend_taken;  // the pending instruction is predicted taken

  assign base      = {blk_i.vaddr[XLen-1:WinOffWidth], WinOffWidth'(0)};
  assign base_next = base + xlen_t'(2 * WinParcels);
  assign pt        = blk_i.pred.off;
  assign pti       = pt[ColWidth-1:0];

  // The cache predecodes each 16-byte half alone: the kind of a 32-bit instruction starting in
  // a half's last parcel lacked rs1[4:1]; inside the window it is recomputed here.
  for (genvar p = 0; p < WinParcels; p++) begin : gen_pd
    assign is32[p] = blk_i.pd_is32[p];
    if (p % FetchParcels == FetchParcels - 1 && p != WinParcels - 1) begin : gen_fix
      logic unused_is32;
      elm_ic_predecode u_pd (
          .lo_i     (blk_i.data[16*p+:16]),
          .hi_i     (blk_i.data[16*(p+1)+:4]),
          .is32_o   (unused_is32),
          .cf_kind_o(kind[p])
      );
    end else begin : gen_keep
      assign kind[p] = blk_i.pd_cf[p];
    end
  end

  // Kind of the crossing instruction from its assembled bits (the cache's predecode of the
  // last parcel lacked rs1[4:1]).
  elm_ic_predecode u_pend_pd (
      .lo_i     (pend_i.parcel),
      .hi_i     (blk_i.data[3:0]),
      .is32_o   (pend_is32),
      .cf_kind_o(pend_kind)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch PMP per instruction: an instruction faults when its first parcel, or the second
  // parcel of a 32-bit one, lies in a granule that fails. The second parcel of the pending
  // instruction is parcel 0; that of a 32-bit instruction in the last parcel is the next
  // window's (checked there, as the pending instruction).
  // ---------------------------------------------------------------------------------------------
  logic [WinParcels-1:0] pf;  // parcel p lies in a failing granule
  logic [WinParcels-1:0] xf;  // the instruction starting at p faults
  logic [WinParcels-1:0] xf_hi;  // ... on its second parcel only
  logic                  pend_fault;  // the pending instruction faults (second parcel)

  for (genvar p = 0; p < WinParcels; p++) begin : gen_pf
    assign pf[p] = blk_i.pmp_fault[p/2];
  end

  assign pend_fault = pend_i.valid && pf[0];
  assign pend_taken = pend_i.valid && pend_i.taken && (pend_i.kind == pend_kind) && !pend_fault;

  // ---------------------------------------------------------------------------------------------
  // Instruction starts: the parcel after the pending instruction's upper half, or the fetch
  // offset, starts one; each later parcel starts one unless the parcel before starts a 32-bit
  // instruction.
  // ---------------------------------------------------------------------------------------------
  assign first = pend_i.valid ? wparcel_t'(1) : start_i;

  for (genvar p = 0; p < WinParcels; p++) begin : gen_start
    if (p == 0) begin : gen_p0
      assign st[p] = (first == '0);
    end else begin : gen_pn
      assign st[p] = (wparcel_t'(p) == first) ||
                     ((wparcel_t'(p) > first) && !(st[p-1] && is32[p-1]));
    end
  end

  // Compares against the window size are constant in one configuration.
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  for (genvar p = 0; p < WinParcels; p++) begin : gen_xf
    if (p < WinParcels - 1) begin : gen_inner
      assign xf_hi[p] = is32[p] && !pf[p] && pf[p+1];
    end else begin : gen_last
      assign xf_hi[p] = 1'b0;
    end
    assign xf[p] = st[p] && (pf[p] || xf_hi[p]);
  end

  // The crossing instruction is pending unless its first parcel faults (then it is written).
  assign cross_here = st[WinParcels-1] && is32[WinParcels-1] && !pf[WinParcels-1];
  assign pred_ok    = blk_i.pred.taken && (pt <= LastParcel) && st[pti] &&
                      (kind[pti] == blk_i.pred.kind) && (is32[pti] == !blk_i.pred.rvc) &&
                      !(pt == LastParcel && is32[pti]);

  // Written instructions: starts, not the pending crossing one, none after an accepted taken
  // branch, none at all when the pending instruction is taken, none after a faulting one (a
  // prefix OR along the parcels, in parallel with the rank count).
  logic [WinParcels-1:0] emit_pre;  // written unless an earlier instruction faults
  logic [WinParcels-1:0] cut;  // an earlier written instruction faults
  logic                  fault_any;  // the window ends with a fault slot

  for (genvar p = 0; p < WinParcels; p++) begin : gen_emit
    assign emit_pre[p] = st[p] && !(p == WinParcels - 1 && cross_here) &&
                         !(pred_ok && wparcel_t'(p) > pt) && !pend_taken;
    if (p == 0) begin : gen_c0
      assign cut[p] = pend_fault;
    end else begin : gen_cn
      assign cut[p] = cut[p-1] || (emit_pre[p-1] && xf[p-1]);
    end
    assign emit[p] = emit_pre[p] && !cut[p];
  end

  assign fault_any = pend_fault || (|(emit & xf));

  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  // Rank: the pending instruction is slot 0; each start counts the starts before it. Counted
  // over emit_pre, in parallel with the fault cut: an instruction that is written has no
  // fault before it, so the two counts agree wherever emit is set.
  always_comb begin : ranks
    rank_t r;
    r = rank_t'(pend_i.valid);
    for (int p = 0; p < WinParcels; p++) begin
      rank[p] = r;
      r       = r + rank_t'(emit_pre[p]);
    end
  end

  rank_t total;  // instructions of the window left to write

  assign total = rank_t'(pend_i.valid) + rank_t'($countones(emit));

  // ---------------------------------------------------------------------------------------------
  // Slots: slot k is the instruction of rank k.
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] parcel(fe_block_t b, int p);
    return b.data[16*p+:16];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [PushWidth-1:0] slot_cond;  // slot holds a conditional branch
  fetch_slot_t [PushWidth-1:0] slot_base;  // slot before its speculative history
  ghist_t      [PushWidth-1:0] slot_hist;  // history just before the slot

  for (genvar k = 0; k < PushWidth; k++) begin : gen_slot
    always_comb begin : slot_sel
      slot_base[k]                       = '0;
      slot_base[k].fault_cause           = ExcInsnAccessFault;
      slot_base[k].bp_meta.ghist         = blk_i.ghist;
      slot_base[k].bp_meta.ras_tos       = blk_i.ras.tos;
      slot_base[k].bp_meta.ras_tos_valid = blk_i.ras.tos_valid;
      slot_base[k].bp_meta.ras_alloc     = blk_i.ras.alloc;
      if (k == 0 && pend_i.valid) begin
        slot_base[k].valid         = 1'b1;
        slot_base[k].pc            = pend_i.pc;
        slot_base[k].insn          = {blk_i.data[15:0], pend_i.parcel};
        slot_base[k].is_rvc        = 1'b0;
        slot_base[k].cf_kind       = pend_kind;
        slot_base[k].pred_taken    = pend_taken;
        slot_base[k].pred_target   = pend_i.target;
        slot_base[k].bp_meta.ghist = pend_i.ghist;
        slot_base[k].fault         = pend_fault;
        slot_base[k].fault_hi      = pend_fault;
      end else begin
        for (int p = 0; p < WinParcels; p++) begin
          if (emit[p] && rank[p] == rank_t'(k)) begin
            slot_base[k].valid = 1'b1;
            slot_base[k].pc = {base[XLen-1:WinOffWidth], WinOffWidth'(2 * p)};
            slot_base[k].insn = is32[p] ? {parcel(blk_i, (p + 1) % WinParcels), parcel(blk_i, p)} :
                {16'h0000, parcel(blk_i, p)};
            slot_base[k].is_rvc = !is32[p];
            slot_base[k].cf_kind = kind[p];
            slot_base[k].pred_taken = pred_ok && (wparcel_t'(p) == pt);
            slot_base[k].pred_target = blk_i.pred.target;
            slot_base[k].fault = xf[p];
            slot_base[k].fault_hi = xf_hi[p];
          end
        end
      end
      // A fault slot carries no instruction bits and no prediction (decode raises the fault).
      if (slot_base[k].fault) begin
        slot_base[k].insn       = '0;
        slot_base[k].cf_kind    = CfNone;
        slot_base[k].pred_taken = 1'b0;
      end
    end
    assign slot_cond[k] = slot_base[k].valid && (slot_base[k].cf_kind == CfCond);
  end

  // History before each slot: the earlier conditionals of this cycle are predicted not taken,
  // so each shifts in a zero.
  always_comb begin : spec_hist
    ghist_t h;
    h = ghist_i;
    for (int k = 0; k < PushWidth; k++) begin
      slot_hist[k] = h;
      if (slot_cond[k]) begin
        h = {h[MaxGhistWidth-2:0], 1'b0};
      end
    end
    ghist_o = h;
    for (int k = 0; k < PushWidth; k++) begin
      if (slot_cond[k] && slot_base[k].pred_taken) begin
        ghist_o = h | ghist_t'(1);
      end
    end
  end

  always_comb begin : slot_out
    for (int k = 0; k < PushWidth; k++) begin
      slots_o[k]                    = slot_base[k];
      slots_o[k].bp_meta.spec_ghist = slot_hist[k];
    end
  end

  logic done;  // the rest of the window fits this cycle

  assign done = (total <= rank_t'(PushWidth));
  assign count_o = !valid_i ? '0 :
                   (total > rank_t'(PushWidth)) ? CountWidth'(PushWidth) : CountWidth'(total);
  assign done_o = valid_i && done;
  assign fault_o = valid_i && done && fault_any;

  always_comb begin : next_start
    next_start_o = '0;
    for (int p = 0; p < WinParcels; p++) begin
      if (emit[p] && rank[p] == rank_t'(PushWidth)) begin
        next_start_o = wparcel_t'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pending parcel, resume allocation, F3 redirect (all when the window is done)
  // ---------------------------------------------------------------------------------------------
  logic [WinOffWidth:0] ft_off;  // byte offset after the predicted branch

  assign ft_off = {1'b0, pti, 1'b0} + (blk_i.pred.rvc ? (WinOffWidth + 1)'(2) :
                                                         (WinOffWidth + 1)'(4));

  always_comb begin : pend_next
    pend_o = '0;
    if (valid_i && done && cross_here && !pred_ok && !pend_taken && !fault_any) begin
      pend_o.valid  = 1'b1;
      pend_o.parcel = parcel(blk_i, WinParcels - 1);
      pend_o.pc     = {base[XLen-1:WinOffWidth], WinOffWidth'(2 * (WinParcels - 1))};
      pend_o.taken  = blk_i.pred.span;
      pend_o.kind   = blk_i.pred.span_kind;
      pend_o.target = blk_i.pred.span_target;
      pend_o.ghist  = blk_i.ghist;
    end
  end

  // Only a branch that is written: not when the pending instruction is taken (none of the
  // window is written) or a fault slot ends the window.
  assign resume_o = valid_i && done && pred_ok && (blk_i.pred.kind == CfCond) &&
                    !ft_off[WinOffWidth] && !fault_any && !pend_taken;
  assign resume_pc_o = {base[XLen-1:WinOffWidth], ft_off[WinOffWidth-1:0]};
  assign resume_next_o = base_next;

  // No redirect after a fault slot: fetch stops until the back end redirects it.
  always_comb begin : f3_next
    f3_o     = '0;
    f3_o.ras = blk_i.ras;
    if (!valid_i || !done || fault_any) begin
      f3_o.valid = 1'b0;
    end else if (pend_taken) begin
      f3_o.valid  = 1'b1;
      f3_o.target = pend_i.target;
      f3_o.push   = (pend_kind == CfCall) || (pend_kind == CfCallRet);
      f3_o.pop    = (pend_kind == CfReturn) || (pend_kind == CfCallRet);
      f3_o.link   = pend_i.pc + 64'd4;
    end else if (pred_ok && blk_i.pred.late) begin
      f3_o.valid  = 1'b1;
      f3_o.target = blk_i.pred.target;
    end else if (blk_i.pred.taken && !pred_ok) begin
      f3_o.valid     = 1'b1;
      f3_o.target    = base_next;
      f3_o.keep_pend = 1'b1;
    end
  end

  logic unused_pend;
  assign unused_pend = ^{pend_is32, base[WinOffWidth-1:0], pt};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (WinParcels != FetchParcels && WinParcels != MaxWinParcels) begin : gen_chk_parcels
    $fatal(1, "elm_fe_extract: WinParcels must be one or two 16-byte halves");
  end
  if (PushWidth < 1 || PushWidth > WinParcels) begin : gen_chk_push
    $fatal(1, "elm_fe_extract: PushWidth must be between 1 and WinParcels");
  end

`ifndef SYNTHESIS
  // Program order of the written slots: each follows the one before it by that one's size.
  logic [PushWidth-1:0] chk_seq_bad;  // slot k + 1 does not follow slot k
  logic [PushWidth-1:0] chk_flow_bad;  // a prediction or fault slot is not the last written
  logic [PushWidth-1:0] chk_valid;  // slot valid
  logic [PushWidth-1:0] chk_fault;  // fault slot
  logic [PushWidth-1:0] chk_cond_taken;  // predicted-taken conditional

  always_comb begin : chk_slots
    chk_seq_bad  = '0;
    chk_flow_bad = '0;
    for (int k = 0; k < PushWidth; k++) begin
      chk_valid[k] = slots_o[k].valid;
      chk_fault[k] = slots_o[k].valid && slots_o[k].fault;
      chk_cond_taken[k] = slots_o[k].valid && slots_o[k].pred_taken &&
                          (slots_o[k].cf_kind == CfCond);
    end
    for (int k = 0; k + 1 < PushWidth; k++) begin
      if (slots_o[k+1].valid) begin
        chk_seq_bad[k] = !slots_o[k].valid ||
            (slots_o[k+1].pc != slots_o[k].pc + (slots_o[k].is_rvc ? 64'd2 : 64'd4));
        chk_flow_bad[k] = slots_o[k].pred_taken || slots_o[k].fault;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Input contract: a pending low parcel comes with the window that follows it, from parcel 0.
  a_pend_next_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && pend_i.valid) |-> (start_i == '0) && (pend_i.pc + 64'd2 == base))
  else $error("elm_fe_extract: pending parcel without the window after it");
  // Constant in the configuration whose window has 2**WinParcelIdxWidth parcels.
  /* verilator lint_off CMPCONST */
  a_start_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (start_i <= LastParcel))
  else $error("elm_fe_extract: start parcel outside the window");
  /* verilator lint_on CMPCONST */
  a_block_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> blk_i.hit && !blk_i.fault)
  else $error("elm_fe_extract: a miss or fault window taken for extraction");
  // Output contract.
  a_count_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (32'($countones(
      chk_valid
  )) == 32'(count_o)) && (count_o != '0 || done_o))
  else $error("elm_fe_extract: slot count does not match the valid slots");
  a_slots_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> chk_seq_bad == '0)
  else $error("elm_fe_extract: slots not contiguous or not in program order");
  a_first_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && slots_o[0].valid) |->
        slots_o[0].pc == (pend_i.valid ? pend_i.pc :
                          {base[XLen-1:WinOffWidth], start_i[WinOffWidth-2:0], 1'b0}))
  else $error("elm_fe_extract: first slot is not the first instruction of the window");
  a_taken_or_fault_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> chk_flow_bad == '0)
  else $error("elm_fe_extract: a slot follows a predicted-taken or faulting slot");
  a_fault_ends_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o |-> !pend_o.valid && !f3_o.valid && !resume_o)
  else $error("elm_fe_extract: a fault slot with a pending parcel, redirect or resume");
  a_fault_slot_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_i && (|chk_fault)) |-> fault_o)
  else $error("elm_fe_extract: a fault slot without the end of the window");
  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_i && !done_o) |-> (count_o == CountWidth'(PushWidth)) && (next_start_o > start_i) &&
                             !pend_o.valid && !f3_o.valid && !resume_o && !fault_o)
  else $error("elm_fe_extract: window not finished without progress");
  a_pend_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_o.valid |-> done_o && !resume_o)
  else $error("elm_fe_extract: new pending parcel before the window is done");
  a_resume_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_o |-> done_o && (|chk_cond_taken))
  else $error("elm_fe_extract: resume allocation without a predicted-taken conditional");
`endif

endmodule
