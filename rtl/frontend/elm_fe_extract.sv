// elm_fe_extract: F2 instruction extraction and RVC realignment of one fetch window.
//
// Function: per parcel, in parallel: a parcel at or after the first one starts an instruction
//   when the parcel before it does not start a 32-bit one. The F1 prediction is accepted when
//   its parcel starts an instruction of the predicted kind and size; instructions after an
//   accepted taken branch are not written. Each start (and the pending low parcel of a 32-bit
//   instruction from the previous window, as slot 0) gets its rank among the window's
//   instructions; slot k is the start of rank k, so up to PushWidth slots are written per
//   cycle and the rest of the window follows in the next cycle. A 32-bit instruction starting in
//   the last parcel becomes the new pending parcel. Also gives the history after the slots,
//   the resume-buffer allocation, and the registered (F3) redirect: a prediction F2 rejects,
//   or a taken branch across the window end. Fault and miss responses are handled by the
//   caller.
// Latency: combinational (F2); its outputs reach F0 only through registers.
module elm_fe_extract
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned WinParcels = 16,  // parcels per window
    parameter int unsigned PushWidth  = 8    // slots written per cycle
) (
    // ---- Inputs --------------------------------------------------------------------------------
    input fe_block_t blk_i,  // fetch window (a hit)
    input wparcel_t start_i,  // first parcel to take
    input fe_pend_t pend_i,  // pending low parcel
    input ghist_t ghist_i,  // speculative history before the slots
    // ---- Slots ---------------------------------------------------------------------------------
    output logic [$clog2(PushWidth+1)-1:0] count_o,  // slots written
    output fetch_slot_t [PushWidth-1:0] slots_o,  // slots, valid contiguous from 0
    // ---- Next state ----------------------------------------------------------------------------
    output logic done_o,  // window finished this cycle
    output wparcel_t next_start_o,  // first parcel next cycle (not done)
    output fe_pend_t pend_o,  // new pending low parcel (when done)
    output ghist_t ghist_o,  // history after the slots
    output logic resume_o,  // keep the window for resume
    output xlen_t resume_pc_o,  // its fall-through address
    output xlen_t resume_next_o,  // address of the window after it
    output fe_f3_t f3_o  // redirect for the next cycle (when done)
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

  assign pend_taken = pend_i.valid && pend_i.taken && (pend_i.kind == pend_kind);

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
  assign cross_here = st[WinParcels-1] && is32[WinParcels-1];
  assign pred_ok    = blk_i.pred.taken && (pt <= LastParcel) && st[pti] &&
                      (kind[pti] == blk_i.pred.kind) && (is32[pti] == !blk_i.pred.rvc) &&
                      !(pt == LastParcel && is32[pti]);

  // Written instructions: starts, not the crossing one, none after an accepted taken branch,
  // none at all when the pending instruction is taken.
  for (genvar p = 0; p < WinParcels; p++) begin : gen_emit
    assign emit[p] = st[p] && !(p == WinParcels - 1 && is32[p]) &&
                     !(pred_ok && wparcel_t'(p) > pt) && !pend_taken;
  end

  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  // Rank: the pending instruction is slot 0; each start counts the starts before it.
  always_comb begin : ranks
    rank_t r;
    r = rank_t'(pend_i.valid);
    for (int p = 0; p < WinParcels; p++) begin
      rank[p] = r;
      r       = r + rank_t'(emit[p]);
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
      slot_base[k].bp_meta.ras_ptr       = blk_i.ras.ptr;
      slot_base[k].bp_meta.ras_top       = blk_i.ras.top;
      slot_base[k].bp_meta.ras_top_valid = blk_i.ras.top_valid;
      if (k == 0 && pend_i.valid) begin
        slot_base[k].valid         = 1'b1;
        slot_base[k].pc            = pend_i.pc;
        slot_base[k].insn          = {blk_i.data[15:0], pend_i.parcel};
        slot_base[k].is_rvc        = 1'b0;
        slot_base[k].cf_kind       = pend_kind;
        slot_base[k].pred_taken    = pend_taken;
        slot_base[k].pred_target   = pend_i.target;
        slot_base[k].bp_meta.ghist = pend_i.ghist;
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
          end
        end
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

  assign count_o = (total > rank_t'(PushWidth)) ? CountWidth'(PushWidth) : CountWidth'(total);
  assign done_o  = (total <= rank_t'(PushWidth));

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
    if (cross_here && !pred_ok && !pend_taken) begin
      pend_o.valid  = 1'b1;
      pend_o.parcel = parcel(blk_i, WinParcels - 1);
      pend_o.pc     = {base[XLen-1:WinOffWidth], WinOffWidth'(2 * (WinParcels - 1))};
      pend_o.taken  = blk_i.pred.span;
      pend_o.kind   = blk_i.pred.span_kind;
      pend_o.target = blk_i.pred.span_target;
      pend_o.ghist  = blk_i.ghist;
    end
  end

  assign resume_o      = pred_ok && (blk_i.pred.kind == CfCond) && !ft_off[WinOffWidth];
  assign resume_pc_o   = {base[XLen-1:WinOffWidth], ft_off[WinOffWidth-1:0]};
  assign resume_next_o = base_next;

  always_comb begin : f3_next
    f3_o     = '0;
    f3_o.ras = blk_i.ras;
    if (pend_taken) begin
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

endmodule
