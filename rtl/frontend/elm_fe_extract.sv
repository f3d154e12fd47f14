// elm_fe_extract: F2 instruction extraction, RVC realignment and prediction for one packet.
//
// Function: from the fetch block, the first parcel and the pending low parcel of a 32-bit
//   instruction that crossed into this block, finds the instruction boundaries (predecode
//   is32), takes up to FetchWidth instructions in program order and predicts each branch:
//   conditional taken when the BTB names it and the counter's upper bit is set; JAL, JALR
//   taken when the BTB names them; return taken to the return-stack top. The packet ends at the
//   first predicted-taken branch, after a call or return, after FetchWidth instructions or at
//   the block end. A 32-bit instruction starting in the last parcel becomes the new pending
//   parcel. Fault and miss responses are handled by the caller.
// Latency: combinational (F2).
module elm_fe_extract
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter int unsigned FetchWidth = 4  // instructions per packet
) (
    // ---- Inputs --------------------------------------------------------------------------------
    input fe_block_t blk_i,  // fetch block (a hit)
    input parcel_idx_t start_i,  // first parcel to take
    input fe_pend_t pend_i,  // pending low parcel
    input xlen_t ras_top_i,  // return-stack top
    input logic ras_top_valid_i,  // top entry written
    // ---- Packet --------------------------------------------------------------------------------
    output logic [$clog2(FetchWidth+1)-1:0] count_o,  // instructions in the packet
    output xlen_t pc0_o,  // address of slot 0
    output logic [FetchWidth-1:0][ILen-1:0] insn_o,  // raw bits per slot
    output logic [FetchWidth-1:0] is_rvc_o,  // 16-bit instruction per slot
    output cf_kind_e [FetchWidth-1:0] cf_o,  // branch kind per slot
    output ghist_t [FetchWidth-1:0] ghist_o,  // history of the slot's row
    output logic taken_o,  // last slot predicted taken
    output xlen_t target_o,  // its predicted target
    // ---- Next state ----------------------------------------------------------------------------
    output logic done_o,  // block finished
    output parcel_idx_t next_start_o,  // first parcel next cycle
    output fe_pend_t pend_o,  // new pending low parcel
    output logic [$clog2(FetchWidth+1)-1:0] hist_n_o,  // conditional branches in packet
    output logic hist_taken_o,  // the last of them is taken
    output logic ras_push_o,  // a call is in the packet
    output logic ras_pop_o,  // a return is in the packet
    output xlen_t ras_link_o,  // return address of the call
    output logic resume_o,  // keep the block for resume
    output xlen_t resume_pc_o  // fall-through address
);

  localparam int unsigned CountWidth = $clog2(FetchWidth + 1);
  localparam int unsigned BlockEnd = FetchParcels;  // parcel position past the block

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ParcelIdxWidth:0] pos_t;  // 0 .. FetchParcels

  xlen_t    base;
  xlen_t    next_block;
  cf_kind_e pend_kind;
  logic     pend_is32;

  assign base       = {blk_i.vaddr[XLen-1:4], 4'b0000};
  assign next_block = {blk_i.vaddr[XLen-1:4] + 60'd1, 4'b0000};

  // Kind of the crossing instruction from its assembled bits (the cache's predecode of the
  // last parcel lacked rs1[4:1]).
  elm_ic_predecode u_pend_pd (
      .lo_i     (pend_i.parcel),
      .hi_i     (blk_i.data[3:0]),
      .is32_o   (pend_is32),
      .cf_kind_o(pend_kind)
  );

  // Helpers read a few fields of their arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] parcel(fe_block_t b, parcel_idx_t p);
    return b.data[16*p+:16];
  endfunction

  // Address of a parcel position in this block; position 8 is the next block.
  function automatic xlen_t pos_pc(xlen_t bs, xlen_t nb, pos_t p);
    return p[ParcelIdxWidth] ? nb : {bs[XLen-1:4], p[ParcelIdxWidth-1:0], 1'b0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : extract
    pos_t        pos;
    pos_t        end_pos;
    logic        stop;
    count_t      cnt;
    count_t      ncond;
    parcel_idx_t p;
    logic        is32;
    cf_kind_e    kind;
    logic        btb_ok;
    xlen_t       btb_tgt;
    logic        ctr_hi;  // upper bit of the branch's counter
    logic        t;
    logic        emit;

    pos          = pos_t'(start_i);
    stop         = 1'b0;
    cnt          = '0;
    ncond        = '0;
    insn_o       = '0;
    is_rvc_o     = '0;
    cf_o         = {FetchWidth{CfNone}};
    ghist_o      = '0;
    taken_o      = 1'b0;
    target_o     = '0;
    pend_o       = '0;
    hist_taken_o = 1'b0;
    ras_push_o   = 1'b0;
    ras_pop_o    = 1'b0;
    ras_link_o   = '0;
    resume_o     = 1'b0;
    resume_pc_o  = '0;
    pc0_o        = pend_i.valid ? pend_i.pc : pos_pc(base, next_block, pos);

    for (int k = 0; k < FetchWidth; k++) begin
      emit    = 1'b0;
      p       = pos[ParcelIdxWidth-1:0];
      is32    = 1'b0;
      kind    = CfNone;
      btb_ok  = 1'b0;
      btb_tgt = '0;
      ctr_hi  = 1'b0;
      t       = 1'b0;
      end_pos = pos;
      if (!stop) begin
        if (k == 0 && pend_i.valid) begin
          emit       = 1'b1;
          is32       = 1'b1;
          kind       = pend_kind;
          insn_o[k]  = {blk_i.data[15:0], pend_i.parcel};
          ghist_o[k] = pend_i.ghist;
          btb_ok     = pend_i.btb_match && (pend_i.btb_kind == pend_kind);
          btb_tgt    = pend_i.btb_target;
          ctr_hi     = pend_i.counter[1];
          end_pos    = pos_t'(1);
        end else if (pos[ParcelIdxWidth]) begin
          stop = 1'b1;
        end else if (blk_i.pd_is32[p] && p == parcel_idx_t'(FetchParcels - 1)) begin
          stop = 1'b1;  // crossing instruction: made pending below
        end else begin
          emit = 1'b1;
          is32 = blk_i.pd_is32[p];
          kind = blk_i.pd_cf[p];
          insn_o[k] = is32 ?
              {parcel(blk_i, p + 1'b1), parcel(blk_i, p)} : {16'h0000, parcel(blk_i, p)};
          ghist_o[k] = blk_i.ghist;
          for (int b = 0; b < BtbBanks; b++) begin
            if (blk_i.btb_hit[b] && (blk_i.btb_off[b] == p) && (blk_i.btb_kind[b] == kind)) begin
              btb_ok  = 1'b1;
              btb_tgt = blk_i.btb_target[b];
            end
          end
          ctr_hi  = blk_i.gs_row[2*(p^blk_i.ghist[ParcelIdxWidth-1:0])+1];
          end_pos = pos + (is32 ? pos_t'(2) : pos_t'(1));
        end
      end
      if (emit) begin
        cnt         = cnt + 1'b1;
        is_rvc_o[k] = !is32;
        cf_o[k]     = kind;
        pos         = end_pos;
        unique case (kind)
          CfCond: begin
            ncond = ncond + 1'b1;
            t     = btb_ok && ctr_hi;
          end
          CfJump, CfIndirect: t = btb_ok;
          CfCall: begin
            t          = btb_ok;
            stop       = 1'b1;
            ras_push_o = 1'b1;
            ras_link_o = pos_pc(base, next_block, end_pos);
          end
          CfReturn: begin
            t         = ras_top_valid_i;
            btb_tgt   = ras_top_i;
            stop      = 1'b1;
            ras_pop_o = 1'b1;
          end
          default:            t = 1'b0;
        endcase
        if (t) begin
          stop     = 1'b1;
          taken_o  = 1'b1;
          target_o = btb_tgt;
          if (kind == CfCond) begin
            hist_taken_o = 1'b1;
            resume_o     = !end_pos[ParcelIdxWidth];
            resume_pc_o  = pos_pc(base, next_block, end_pos);
          end
        end
      end
    end

    // A 32-bit instruction in the last parcel waits for the next block.
    if (!taken_o && pos == pos_t'(FetchParcels - 1) && blk_i.pd_is32[FetchParcels-1]) begin
      pend_o.valid  = 1'b1;
      pend_o.parcel = parcel(blk_i, parcel_idx_t'(FetchParcels - 1));
      pend_o.pc     = pos_pc(base, next_block, pos);
      for (int b = 0; b < BtbBanks; b++) begin
        if (blk_i.btb_hit[b] && (blk_i.btb_off[b] == parcel_idx_t'(FetchParcels - 1))) begin
          pend_o.btb_match  = 1'b1;
          pend_o.btb_kind   = blk_i.btb_kind[b];
          pend_o.btb_target = blk_i.btb_target[b];
        end
      end
      pend_o.counter    = blk_i.gs_row[2*(parcel_idx_t'(FetchParcels-1)^
                                          blk_i.ghist[ParcelIdxWidth-1:0])+:2];
      pend_o.ghist = blk_i.ghist;
      pos = pos_t'(BlockEnd);
    end

    count_o      = cnt;
    hist_n_o     = ncond;
    done_o       = taken_o || pos[ParcelIdxWidth];
    next_start_o = pos[ParcelIdxWidth-1:0];
  end

  logic unused_pend;
  assign unused_pend = ^{pend_is32, pend_i.counter[0]};

endmodule
