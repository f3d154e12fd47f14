// elm_issue_pkg: types and functions internal to the issue unit.
//
// The speculative wakeup bus and the operand state shared by the busy tables and every issue
// queue source. An operand state is a ready bit plus, per address pipe, the dependence on the
// load wakeup of that pipe one cycle ago (dq0) and two cycles ago (dq1, resolved by
// ld_cancel in this cycle). src_next() gives the state of the next cycle; it is the only place
// where wakeup and cancel rules are written.
package elm_issue_pkg;

  import elm_pkg::*;
  import elm_cfg_pkg::*;

  // Wakeup buses: one per ALU (select), one per ALU position of elm_exec (the last one carries
  // the multiplier/divider), one per address pipe (loads), two from the FPU result ports and
  // the early FMA wakeup (heard by FP-queue sources only).
  localparam int unsigned MaxWake = 2 * MaxAlus + MaxAgus + 3;
  localparam int unsigned WakeFmaEarly = MaxWake - 1;  // bus of the early FMA wakeup

  typedef logic [MaxAgus-1:0] ld_dep_t;  // one bit per address pipe

  // Wakeup broadcast with the load dependence of its producer, in the frame of the current
  // cycle c: ld_new = this is the load wakeup of the pipe (c), dep1 = producer rests on the
  // load wakeup of c - 1, dep2 = on the load wakeup of c - 2 (resolved now).
  typedef struct packed {
    logic    valid;
    logic    fp;      // floating-point register file
    preg_t   pdst;
    ld_dep_t ld_new;
    ld_dep_t dep1;
    ld_dep_t dep2;
  } spec_wakeup_t;

  // Operand state (registered).
  typedef struct packed {
    logic    rdy;  // value available (possibly speculatively, see dq0/dq1)
    ld_dep_t dq0;  // rests on the load wakeup of one cycle ago
    ld_dep_t dq1;  // rests on the load wakeup of two cycles ago (cancel decides now)
  } src_state_t;

  localparam src_state_t SrcReady = '{rdy: 1'b1, dq0: '0, dq1: '0};
  localparam src_state_t SrcBusy = '{rdy: 1'b0, dq0: '0, dq1: '0};

  // Next state of an operand with register file fp and tag tag, given the wakeup buses and
  // the cancel bits of this cycle. A fresh matching wakeup whose dependence is not cancelled
  // makes the operand ready; a ready operand whose resolving dependence is cancelled is not.
  function automatic src_state_t src_next(src_state_t cur, logic fp, preg_t tag,
                                          spec_wakeup_t [MaxWake-1:0] wake, ld_dep_t cancel);
    src_state_t nxt;
    logic       keep;
    logic       take;
    ld_dep_t    take_dq0;
    ld_dep_t    take_dq1;
    keep     = cur.rdy && ((cur.dq1 & cancel) == '0);
    take     = 1'b0;
    take_dq0 = '0;
    take_dq1 = '0;
    for (int unsigned w = 0; w < MaxWake; w++) begin
      if (wake[w].valid && (wake[w].fp == fp) && (wake[w].pdst == tag) &&
          ((wake[w].dep2 & cancel) == '0)) begin
        take     = 1'b1;
        take_dq0 = take_dq0 | wake[w].ld_new;
        take_dq1 = take_dq1 | wake[w].dep1;
      end
    end
    nxt.rdy = keep | take;
    nxt.dq0 = take_dq0;
    nxt.dq1 = (keep ? cur.dq0 : '0) | take_dq1;
    return nxt;
  endfunction

  // Integer queue class of a micro-op: which ALU may take it, chosen at select.
  typedef enum logic [1:0] {
    ClsSingle = 2'd0,  // FuAlu: result in EX, either ALU
    ClsAlu0   = 2'd1,  // FuBranch, FuCsr: result in EX, ALU 0 only, priority there
    ClsMul    = 2'd2,  // FuMul: last ALU, result two cycles after EX on its own port
    ClsDiv    = 2'd3   // FuDiv: last ALU, divider
  } int_cls_e;

  // FP queue class: the FPU pipe.
  typedef enum logic [1:0] {
    ClsFma     = 2'd0,  // FMADD..FNMADD, FADD, FSUB, FMUL
    ClsMisc    = 2'd1,  // compare, convert, move, sign injection, min/max, classify
    ClsDivSqrt = 2'd2   // FDIV, FSQRT
  } fp_cls_e;

  function automatic logic [1:0] int_class(fu_e fu);
    unique case (fu)
      FuBranch: return ClsAlu0;
      FuCsr:    return ClsAlu0;
      FuMul:    return ClsMul;
      FuDiv:    return ClsDiv;
      default:  return ClsSingle;
    endcase
  endfunction

  function automatic logic [1:0] fp_class(fp_op_e op);
    unique case (op)
      FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul: return ClsFma;
      FpDiv, FpSqrt: return ClsDivSqrt;
      default: return ClsMisc;
    endcase
  endfunction

endpackage : elm_issue_pkg
