// elm_lsu_hu: head sequencer of the load-store unit: LR, SC, AMOs, device stores and cacheable
// loads and stores crossing a doubleword, one at a time, with the instruction at the ROB head.
//
// Function: takes an operation (the DC2 pass of an LR/SC/AMO, the oldest uncommitted SQ entry
//   when it is a device or crossing store at the ROB head, or the LQ head when it is a crossing
//   load at the ROB head), keeps busy_o high so that elm_lsu takes no new work, waits for
//   empty pipes and written stores, then sends its passes down the last pipe (pass_*), follows
//   each pass's DC2 outcome (ev_i: done, next part, AMO value, retry, MSHR waits), computes
//   the AMO value and performs device stores on the device port. An access crossing a
//   doubleword first sends a translation pass for its second part (micro-TLB, permissions,
//   PMP; ev_pa_i), so neither part is performed before both are checked. Once drained, an AMO
//   asks the D-cache for its read-write window from a flop (win_req_o) and sends its read only
//   with the grant; snoops wait until the window closes with the AMO. While it performs an LR,
//   SC or AMO, walker_hold_o keeps the walker port's lookups out. Protocols: doc/units/lsu.rst.
// Latency: a pass takes three cycles (AG to DC2); an AMO is a cycle for its window request, a
//   read, a compute cycle and a write; a device store waits for its B response.
// Handshakes: pass_req_o/pass_take_i (same cycle); sq_take_o, ld_take_o in the cycle of the
//   offer; dev_take_o only while dev_ready_i and no device load is out; block_i stops issue,
//   so three cycles later (quiet) nothing more arrives; win_req_o/win_gnt_i request/grant
//   levels, the request held until the AMO ends (doc/units/dcache.rst, "Line holds").
module elm_lsu_hu
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- LSU state ------------------------------------------------------------------------------
    input logic flush_i,  // commit flush
    input logic block_i,  // elm_lsu takes no new work (this unit or FENCE.I)
    input logic pipes_empty_i,  // no operation in DC1 or DC2
    input logic sq_drained_i,  // every committed store is written
    input logic head_valid_i,  // head permission (registered)
    input rob_idx_t head_idx_i,  // ROB head (registered): the crossing load's ROB entry
    output logic busy_o,  // an operation is in progress
    output logic quiet_o,  // block_i has been high for three cycles
    output logic walker_hold_o,  // an LR, SC or AMO owns the pipes: no walker lookup
    // ---- AMO read-write window (D-cache snoop hold) ---------------------------------------------
    output logic win_req_o,  // the AMO asks for its window (until it ends)
    input logic win_gnt_i,  // the window is open: snoops wait
    // ---- LR, SC, AMO from the pipe (DC2) --------------------------------------------------------
    input logic amo_valid_i,  // the pass of an LR/SC/AMO without exception
    input amo_op_e amo_op_i,  // its operation
    input paddr_t amo_pa_i,  // physical address
    input xlen_t amo_va_i,  // virtual address
    input mem_size_e amo_size_i,  // word or doubleword
    input logic amo_sgn_i,  // sign-extend the loaded value
    input logic amo_has_rd_i,  // writes a register
    input preg_t amo_pdst_i,  // destination
    input rob_idx_t amo_rob_i,  // ROB entry
    input lq_idx_t amo_lq_idx_i,  // LR: LQ entry
    input qpos_t amo_lq_pos_i,  // SC/AMO: first younger load
    input xlen_t amo_src_i,  // rs2 cut to the size
    input be_t amo_be_i,  // byte enables
    input word_t amo_wdata_i,  // rs2 rotated to the byte offset (SC data)
    // ---- Store from the SQ (oldest uncommitted) -------------------------------------------------
    input logic sq_valid_i,  // a device or crossing store, every older store written
    input logic sq_dev_i,  // device store (else crossing)
    input rob_idx_t sq_rob_i,  // its ROB entry
    input logic sq_rob_head_i,  // ... is the ROB head index (registered flag of the SQ)
    input paddr_t sq_pa_i,  // address
    input xlen_t sq_va_i,  // virtual address
    input be_t sq_be_i,  // byte enables of the first doubleword
    input be_t sq_be_hi_i,  // byte enables of the next doubleword
    input word_t sq_data_i,  // data rotated to the byte offset
    input mem_size_e sq_size_i,  // size
    input qpos_t sq_lq_pos_i,  // first younger load
    output logic sq_take_o,  // taken: the entry is performed
    // ---- Crossing load from the LQ head ---------------------------------------------------------
    input logic ld_valid_i,  // LQ head is a crossing load at the ROB head
    input paddr_t ld_pa_i,  // address
    input xlen_t ld_va_i,  // virtual address, valid while pipes_empty_i (LQ read)
    input mem_size_e ld_size_i,  // size
    input logic ld_sgn_i,  // sign-extend
    input logic ld_fp_i,  // FP destination
    input logic ld_has_rd_i,  // writes a register
    input preg_t ld_pdst_i,  // destination
    input lq_idx_t ld_lq_idx_i,  // LQ entry
    output logic ld_take_o,  // taken
    // ---- Passes down the last pipe --------------------------------------------------------------
    output logic pass_req_o,  // a pass waits for the last pipe's AG slot
    input logic pass_take_i,  // it enters AG
    output logic pass_cpl_o,  // completion-only pass
    output logic pass_wr_o,  // write pass (else read)
    output logic pass_xl_o,  // translation pass of the second part of a crossing access
    output paddr_t pass_pa_o,  // address of this part
    output be_t pass_be_o,  // byte enables of this part
    output logic pass_has_rd_o,  // this pass writes the destination register
    output hd_kind_e kind_o,  // operation
    output logic step_o,  // second part (crossing) or the write (AMO)
    output xlen_t va_o,  // virtual address
    output mem_size_e size_o,  // size
    output logic sgn_o,  // sign-extend
    output logic fp_o,  // FP destination
    output preg_t pdst_o,  // destination
    output rob_idx_t rob_o,  // ROB entry
    output lq_idx_t lq_idx_o,  // LQ entry (LR, crossing load)
    output qpos_t lq_pos_o,  // first younger load (writes)
    output word_t data_o,  // write data rotated to the byte offset
    output xlen_t mem_wdata_o,  // value written (trace)
    output xlen_t rd_val_o,  // destination value (AMO old value, SC result)
    output word_t lo_o,  // crossing load: the first doubleword
    output logic exc_o,  // the completion is a store access fault
    // ---- Pass outcomes (DC2 of the last pipe) ---------------------------------------------------
    input hd_ev_e ev_i,  // outcome of a valid pass
    input mshr_idx_t ev_mshr_i,  // MSHR to wait for (miss)
    input word_t ev_lo_i,  // doubleword read (first part)
    input paddr_t ev_pa_i,  // translation pass: physical address of the second part
    input xlen_t ev_val_i,  // value for rd_val_o
    input logic [MaxMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic mshr_avail_i,  // an MSHR and a write-back entry are free
    // ---- Device port ----------------------------------------------------------------------------
    input logic dev_ready_i,  // device port idle
    input logic dev_ld_out_i,  // a device load is outstanding
    output logic dev_take_o,  // device store request this cycle (pa, size, be, data)
    output paddr_t dev_pa_o,  // its address
    input logic dev_st_rsp_i,  // B response of the device store
    input logic dev_st_err_i  // ... with SLVERR or DECERR
);

  typedef enum logic [3:0] {
    HuIdle      = 4'd0,  // nothing at the head
    HuDrain     = 4'd1,  // wait for quiet, empty pipes and written stores
    HuGo        = 4'd2,  // send the next pass down the last pipe
    HuInPipe    = 4'd3,  // a pass is in the pipe
    HuWaitMshr  = 4'd4,  // wait for MSHR mshr_q to finish
    HuWaitAvail = 4'd5,  // wait for a free MSHR
    HuCalc      = 4'd6,  // AMO: compute the new value
    HuDevReq    = 4'd7,  // device store: request
    HuDevWait   = 4'd8,  // device store: wait for B
    HuCpl       = 4'd9,  // send the completion pass
    HuWindow    = 4'd10  // AMO, drained: the window request is up, wait for its grant
  } hu_state_e;

  // An AMO's window request is up from the cycle after its drain's end to the AMO's end (write
  // outcome, read exception or flush): the states of that stretch.
  function automatic logic win_state(hd_kind_e kind, hu_state_e state);
    return (kind == HkAmo) &&
        (state inside {HuWindow, HuGo, HuInPipe, HuWaitMshr, HuWaitAvail, HuCalc, HuCpl});
  endfunction

  // New value of an AMO from the old memory value and rs2 (words on the low 32 bits).
  function automatic xlen_t amo_result(amo_op_e op, mem_size_e size, xlen_t old, xlen_t src);
    xlen_t a;
    xlen_t b;
    logic  lt_s;
    logic  lt_u;
    if (size == SizeWord) begin
      a = {{32{old[31]}}, old[31:0]};
      b = {{32{src[31]}}, src[31:0]};
    end else begin
      a = old;
      b = src;
    end
    lt_s = $signed(a) < $signed(b);
    // Unsigned word compare: the sign-extended upper halves are equal when the bit-31 values
    // are, and order like bit 31 otherwise, so a 64-bit unsigned compare is exact.
    lt_u = a < b;
    unique case (op)
      AmoSwap: return b;
      AmoAdd:  return a + b;
      AmoXor:  return a ^ b;
      AmoOr:   return a | b;
      AmoAnd:  return a & b;
      AmoMin:  return lt_s ? a : b;
      AmoMax:  return lt_s ? b : a;
      AmoMinu: return lt_u ? a : b;
      AmoMaxu: return lt_u ? b : a;
      default: return b;
    endcase
  endfunction

  // Control (reset)
  hu_state_e state_q, state_d;
  hd_kind_e kind_q, kind_d;
  logic step_q, step_d;  // second part (crossing) or write (AMO)
  logic [1:0] wait_q, wait_d;  // cycles since block_i rose (saturating)
  logic exc_q, exc_d;  // the completion carries a store access fault
  mshr_idx_t mshr_q, mshr_d;
  logic drop_q, drop_d;  // a flush came while a device store was on the bus
  logic xl_q, xl_d;  // crossing access: the second part is translated (pa2_q)
  logic win_req_q, win_req_d;  // the AMO's window request (a flop: no logic to the D-cache)
  // Operands (enable-loaded)
  paddr_t pa_q, pa_d;
  paddr_t pa2_q;  // crossing access: physical address of the second doubleword
  xlen_t va_q, va_d;
  mem_size_e size_q, size_d;
  logic sgn_q, sgn_d;
  logic fp_q, fp_d;
  logic has_rd_q, has_rd_d;
  preg_t pdst_q, pdst_d;
  rob_idx_t rob_q, rob_d;
  lq_idx_t lq_idx_q, lq_idx_d;
  qpos_t lq_pos_q, lq_pos_d;
  amo_op_e amo_op_q, amo_op_d;
  xlen_t src_q, src_d;  // AMO operand
  be_t be_q, be_d;
  be_t be_hi_q, be_hi_d;
  word_t data_q, data_d;  // write data rotated to the offset
  xlen_t mem_wdata_q, mem_wdata_d;  // value written (trace)
  xlen_t rd_val_q, rd_val_d;  // destination value
  word_t lo_q, lo_d;  // crossing load: first doubleword

  logic  take;  // a new operation is taken
  logic  drained;  // quiet, pipes empty, committed stores written
  logic  sq_take;
  logic  ld_take;
  logic  crossing;
  xlen_t amo_new;

  // ---------------------------------------------------------------------------------------------
  // Sources, in the idle state, in this order: the LR/SC/AMO pass, the SQ, the LQ head
  // ---------------------------------------------------------------------------------------------
  // The store is at the ROB head: the SQ's registered flag of the entry and the registered
  // permission, no compare against the head in this cycle.
  assign sq_take = (state_q == HuIdle) && !amo_valid_i && sq_valid_i && head_valid_i &&
                   sq_rob_head_i && !flush_i;
  assign ld_take = (state_q == HuIdle) && !amo_valid_i && !sq_take && ld_valid_i && !flush_i;
  assign take = amo_valid_i || sq_take || ld_take;
  assign amo_new = amo_result(amo_op_q, size_q, rd_val_q, src_q);
  assign crossing = (kind_q == HkLdSplit) || (kind_q == HkStSplit);

  always_comb begin : operand_next
    pa_d        = pa_q;
    va_d        = va_q;
    size_d      = size_q;
    sgn_d       = sgn_q;
    fp_d        = fp_q;
    has_rd_d    = has_rd_q;
    pdst_d      = pdst_q;
    rob_d       = rob_q;
    lq_idx_d    = lq_idx_q;
    lq_pos_d    = lq_pos_q;
    amo_op_d    = amo_op_q;
    src_d       = src_q;
    be_d        = be_q;
    be_hi_d     = be_hi_q;
    data_d      = data_q;
    mem_wdata_d = mem_wdata_q;
    if (amo_valid_i) begin
      pa_d        = amo_pa_i;
      va_d        = amo_va_i;
      size_d      = amo_size_i;
      sgn_d       = amo_sgn_i;
      fp_d        = 1'b0;
      has_rd_d    = amo_has_rd_i;
      pdst_d      = amo_pdst_i;
      rob_d       = amo_rob_i;
      lq_idx_d    = amo_lq_idx_i;
      lq_pos_d    = amo_lq_pos_i;
      amo_op_d    = amo_op_i;
      src_d       = amo_src_i;
      be_d        = amo_be_i;
      be_hi_d     = '0;
      data_d      = amo_wdata_i;
      mem_wdata_d = amo_src_i;
    end else if (sq_take) begin
      pa_d        = sq_pa_i;
      va_d        = sq_va_i;
      size_d      = sq_size_i;
      sgn_d       = 1'b0;
      fp_d        = 1'b0;
      has_rd_d    = 1'b0;
      rob_d       = sq_rob_i;
      lq_pos_d    = sq_lq_pos_i;
      be_d        = sq_be_i;
      be_hi_d     = sq_be_hi_i;
      data_d      = sq_data_i;
      mem_wdata_d = cut_size(rotr_bytes(sq_data_i, sq_pa_i[2:0]), sq_size_i);
    end else if (ld_take) begin
      pa_d     = ld_pa_i;
      va_d     = XLen'(ld_pa_i);  // replaced from the LQ while the pipes are empty
      size_d   = ld_size_i;
      sgn_d    = ld_sgn_i;
      fp_d     = ld_fp_i;
      has_rd_d = ld_has_rd_i;
      pdst_d   = ld_pdst_i;
      rob_d    = head_idx_i;
      lq_idx_d = ld_lq_idx_i;
    end
    // The LQ holds a load's virtual page; its read port is free once the pipes are empty.
    if ((state_q == HuDrain) && (kind_q == HkLdSplit) && pipes_empty_i) va_d = ld_va_i;
    if (state_q == HuCalc) begin
      data_d      = rotl_bytes(amo_new, pa_q[2:0]);
      mem_wdata_d = cut_size(amo_new, size_q);
    end
  end

  // Values reported by the passes.
  always_comb begin : pass_values_next
    lo_d     = lo_q;
    rd_val_d = rd_val_q;
    if ((state_q == HuInPipe) && (ev_i == HeNext)) lo_d = ev_lo_i;
    if ((state_q == HuInPipe) && ((ev_i == HeCalc) || (ev_i == HeCpl))) rd_val_d = ev_val_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin : quiet_count
    wait_d = block_i ? ((wait_q == 2'd3) ? 2'd3 : wait_q + 2'd1) : 2'd0;
  end

  always_comb begin : kind_select
    kind_d = kind_q;
    if (state_q == HuIdle) begin
      if (amo_valid_i) begin
        unique case (amo_op_i)
          AmoLr:   kind_d = HkLr;
          AmoSc:   kind_d = HkSc;
          default: kind_d = HkAmo;
        endcase
      end else if (sq_take) begin
        kind_d = sq_dev_i ? HkDevSt : HkStSplit;
      end else if (ld_take) begin
        kind_d = HkLdSplit;
      end
    end
  end

  always_comb begin : state_next
    state_d    = state_q;
    step_d     = step_q;
    exc_d      = exc_q;
    xl_d       = xl_q;
    mshr_d     = mshr_q;
    drop_d     = drop_q;
    dev_take_o = 1'b0;
    unique case (state_q)
      HuIdle: begin
        step_d = 1'b0;
        exc_d  = 1'b0;
        xl_d   = 1'b0;
        if (take) state_d = HuDrain;
      end
      HuDrain: begin
        // An AMO first raises its window request (registered), then waits for the grant.
        if (drained) begin
          unique case (kind_q)
            HkAmo:   state_d = HuWindow;
            HkDevSt: state_d = HuDevReq;
            default: state_d = HuGo;
          endcase
        end
      end
      // An AMO sends its read only inside its window: no snoop acts between read and write.
      // The drain stays complete: the operation is at the ROB head, so no older store commits,
      // block_i keeps new work out and walker_hold_o keeps the walker's lookups out.
      HuWindow: if (win_gnt_i) state_d = HuGo;
      HuGo: if (pass_take_i) state_d = HuInPipe;
      HuInPipe: begin
        unique case (ev_i)
          HeDone:  state_d = HuIdle;
          HeNext: begin
            // After the translation pass the first part goes; after the first the second.
            if (crossing && !xl_q) xl_d = 1'b1;
            else step_d = 1'b1;
            state_d = HuGo;
          end
          HeCalc:  state_d = HuCalc;
          HeRetry: state_d = HuGo;
          HeMshr: begin
            mshr_d  = ev_mshr_i;
            state_d = HuWaitMshr;
          end
          HeAvail: state_d = HuWaitAvail;
          HeCpl:   state_d = HuCpl;
          default: ;
        endcase
      end
      HuWaitMshr: if (!mshr_busy_i[mshr_q]) state_d = HuGo;
      HuWaitAvail: if (mshr_avail_i) state_d = HuGo;
      HuCalc: begin
        step_d  = 1'b1;
        state_d = HuGo;
      end
      HuDevReq: begin
        if (dev_ready_i && !dev_ld_out_i) begin
          dev_take_o = 1'b1;
          state_d    = HuDevWait;
        end
      end
      HuDevWait: begin
        if (dev_st_rsp_i) begin
          exc_d   = dev_st_err_i;
          state_d = drop_q ? HuIdle : HuCpl;
          drop_d  = 1'b0;
        end
      end
      HuCpl: if (pass_take_i) state_d = HuInPipe;
      default: state_d = HuIdle;
    endcase
    // The operation is at the ROB head, so no flush is expected while it runs; should one come,
    // a device store already on the bus still waits for its response.
    if (flush_i) begin
      if ((state_q == HuDevWait) && !dev_st_rsp_i) begin
        drop_d = 1'b1;
      end else begin
        state_d = HuIdle;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q   <= HuIdle;
      kind_q    <= HkAmo;
      step_q    <= 1'b0;
      xl_q      <= 1'b0;
      wait_q    <= 2'd0;
      exc_q     <= 1'b0;
      mshr_q    <= '0;
      drop_q    <= 1'b0;
      win_req_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      kind_q    <= kind_d;
      step_q    <= step_d;
      xl_q      <= xl_d;
      wait_q    <= wait_d;
      exc_q     <= exc_d;
      mshr_q    <= mshr_d;
      drop_q    <= drop_d;
      win_req_q <= win_req_d;
    end
  end

  always_ff @(posedge clk_i) begin : operand_regs
    if (take || (state_q == HuDrain)) va_q <= va_d;
    if ((state_q == HuInPipe) && (ev_i == HeNext) && crossing && !xl_q) pa2_q <= ev_pa_i;
    if (take) begin
      pa_q     <= pa_d;
      size_q   <= size_d;
      sgn_q    <= sgn_d;
      fp_q     <= fp_d;
      has_rd_q <= has_rd_d;
      pdst_q   <= pdst_d;
      rob_q    <= rob_d;
      lq_idx_q <= lq_idx_d;
      lq_pos_q <= lq_pos_d;
      amo_op_q <= amo_op_d;
      src_q    <= src_d;
      be_q     <= be_d;
      be_hi_q  <= be_hi_d;
    end
    if (take || (state_q == HuCalc)) begin
      data_q      <= data_d;
      mem_wdata_q <= mem_wdata_d;
    end
    if (state_q == HuInPipe) begin
      lo_q     <= lo_d;
      rd_val_q <= rd_val_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign busy_o = (state_q != HuIdle);
  assign drained = (wait_q == 2'd3) && pipes_empty_i && sq_drained_i;
  // The walker's lookups (page-table reads and A/D updates) stay out between the passes of an
  // operation that must be atomic; a crossing access's translation pass may need a walk.
  assign walker_hold_o = (state_q != HuIdle) && ((kind_q == HkAmo) || (kind_q == HkLr) ||
                                                 (kind_q == HkSc));
  // The request leaves a flop: the D-cache's grant, its snoop hold and so the DC2 freeze
  // compare of every lookup start at registers, not at the SQ's drained compare.
  assign win_req_d = win_state(kind_d, state_d);
  assign win_req_o = win_req_q;
  assign quiet_o = (wait_q == 2'd3);
  assign sq_take_o = sq_take;
  assign ld_take_o = ld_take;
  assign pass_req_o = (state_q == HuGo) || (state_q == HuCpl);
  assign pass_cpl_o = (state_q == HuCpl);
  assign pass_xl_o = crossing && !xl_q && (state_q != HuCpl);
  assign pass_wr_o = (kind_q == HkStSplit) || (kind_q == HkSc) || ((kind_q == HkAmo) && step_q);
  // The second part of a crossing access is the next doubleword, translated by its own pass,
  // with the same byte offset (the shift of the merge and of the store data).
  assign pass_pa_o = (step_q && crossing) ? {pa2_q[PAddrWidth-1:BankLsb], pa_q[BankLsb-1:0]} : pa_q;
  assign pass_be_o = (step_q && (kind_q == HkStSplit)) ? be_hi_q : be_q;
  assign pass_has_rd_o = has_rd_q && (state_q != HuCpl) &&
                         ((kind_q == HkLr) || (kind_q == HkSc) || ((kind_q == HkAmo) && !step_q) ||
                          ((kind_q == HkLdSplit) && step_q && xl_q));
  assign kind_o = kind_q;
  assign step_o = step_q;
  assign va_o = va_q;
  assign size_o = size_q;
  assign sgn_o = sgn_q;
  assign fp_o = fp_q;
  assign pdst_o = pdst_q;
  assign rob_o = rob_q;
  assign lq_idx_o = lq_idx_q;
  assign lq_pos_o = lq_pos_q;
  assign data_o = data_q;
  assign mem_wdata_o = mem_wdata_q;
  assign rd_val_o = rd_val_q;
  assign lo_o = lo_q;
  assign exc_o = exc_q;
  assign dev_pa_o = pa_q;

  // The translated second part keeps the byte offset of the first.
  logic unused_pa2_off;
  assign unused_pa2_off = ^pa2_q[BankLsb-1:0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Cfg.num_agus < 1) begin : gen_chk_agus
    $fatal(1, "elm_lsu_hu: Cfg.num_agus must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_take_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_valid_i |-> (state_q == HuIdle))
  else $error("elm_lsu_hu: LR/SC/AMO arrived while an operation is in progress");
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({amo_valid_i, sq_take, ld_take}))
  else $error("elm_lsu_hu: two operations taken in one cycle");
  a_pass_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_take_i |-> pass_req_o)
  else $error("elm_lsu_hu: pass taken without a request");
  a_pass_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_req_o |-> block_i)
  else $error("elm_lsu_hu: pass while the LSU takes new work");
  a_dev_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dev_take_o |-> dev_ready_i)
  else $error("elm_lsu_hu: device store while the port is busy");
  a_amo_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_take_i && (kind_q == HkAmo) && !pass_cpl_o |-> win_req_o && win_gnt_i)
  else $error("elm_lsu_hu: AMO pass sent outside its read-write window");
  a_hold_amo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_take_i && (kind_q inside {
      HkAmo, HkLr, HkSc}) |-> walker_hold_o)
  else $error("elm_lsu_hu: LR/SC/AMO pass without the walker hold");
  // Release: an LR, SC or AMO pass is sent only once every older (committed) store is written.
  a_release_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_take_i && (kind_q inside {
      HkAmo, HkLr, HkSc}) |-> sq_drained_i)
  else $error("elm_lsu_hu: LR/SC/AMO pass with an older store not yet written");
  // The registered request equals the decode of the state it stands for, in every cycle.
  a_win_req_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_req_q == win_state(kind_q, state_q))
  else $error("elm_lsu_hu: window request differs from the state of the AMO");
  a_window_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == HuWindow) |-> sq_drained_i)
  else $error("elm_lsu_hu: AMO window requested with an older store not yet written");
  a_ev_in_pipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ev_i != HeNone) |-> (state_q == HuInPipe))
  else $error("elm_lsu_hu: pass outcome without a pass in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_lsu_hu
