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

  // A source as dispatch hands it to a queue: its state in the dispatch cycle (the busy table's
  // registered state, before this cycle's wakeups and cancels, or a constant) and whether it is
  // compared with this cycle's wakeup buses (a register the busy tables track, not written by an
  // older slot of the same group). The queue (elm_iq_src) gives it this cycle's cancels and
  // wakeups.
  typedef struct packed {
    src_state_t state;
    logic       match;  // takes the wakeups of the dispatch cycle
  } alloc_src_t;

  localparam spec_wakeup_t [MaxWake-1:0] NoWake = '0;  // no wakeup bus valid

  // Next state of an operand with register file fp and tag tag, given the wakeup buses and
  // the cancel bits of this cycle. A fresh matching wakeup whose dependence is not cancelled
  // makes the operand ready; a ready operand whose resolving dependence is cancelled is not.
  // The result is the field-wise OR of a kept part, src_next(cur, .., NoWake, ..), and a taken
  // part, src_next(SrcBusy, .., wake, ..): elm_iq_src computes the two apart for a source in
  // its dispatch cycle.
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

  // ---------------------------------------------------------------------------------------------
  // Per-queue payloads: what an entry and a register-read slot hold besides the sources (tags,
  // register files and operand state are in elm_iq_src). Each holds the fields that the units
  // behind the queue read from issue_t.uop, plus what register read needs (source types and
  // tags) and what select needs (at_head, rob_idx, pdst, br_mask); the other fields of uop_t
  // leave register read as zero. Every queue payload has the fields at_head, rob_idx, pdst and
  // br_mask (elm_iq_age reads them by name).
  // ---------------------------------------------------------------------------------------------
  // Integer queue: elm_exec (ALUs, branch unit, CSR and SFENCE.VMA path, multiplier, divider,
  // completion and branch update).
  typedef struct packed {
    xlen_t       pc;           // link value, AUIPC, branch target, predictor training
    insn_t       insn;         // CSR address, tval of an illegal CSR access
    logic        is_rvc;       // link value
    fu_e         fu;
    logic        at_head;
    alu_op_e     alu_op;
    br_op_e      br_op;
    mul_op_e     mul_op;
    div_op_e     div_op;
    logic        is_word;
    csr_op_e     csr_op;
    logic        csr_imm;
    sys_op_e     sys_op;       // SFENCE.VMA on the CSR path
    cf_kind_e    cf_kind;
    op1_sel_e    op1_sel;
    op2_sel_e    op2_sel;
    logic [31:0] imm;
    reg_type_e   rs1_type;
    areg_t       rs1;          // CSR immediate and the CSR write rule
    reg_type_e   rs2_type;
    reg_type_e   rd_type;
    logic        pred_taken;
    xlen_t       pred_target;
    bp_meta_t    bp_meta;
    preg_t       prs1;
    preg_t       prs2;
    preg_t       pdst;
    rob_idx_t    rob_idx;
    lq_idx_t     lq_idx;       // tails a mispredicted branch restores
    sq_idx_t     sq_idx;
    br_mask_t    br_mask;
    br_tag_t     br_tag;
  } int_payload_t;

  // Memory queue: the address pipes of elm_lsu (address, access, LQ/SQ entry, store-set PC hash).
  typedef struct packed {
    xlen_t       pc;          // store-set predictor index at AG
    fu_e         fu;
    logic        at_head;
    mem_size_e   mem_size;
    logic        mem_signed;
    amo_op_e     amo_op;
    logic [31:0] imm;         // address offset
    reg_type_e   rs1_type;
    reg_type_e   rs2_type;    // store data: integer or FP file
    reg_type_e   rd_type;
    preg_t       prs1;
    preg_t       prs2;
    preg_t       pdst;
    rob_idx_t    rob_idx;
    lq_idx_t     lq_idx;
    sq_idx_t     sq_idx;
    br_mask_t    br_mask;
  } mem_payload_t;

  // FP queue: elm_fpu (operation, formats, rounding mode; result tag).
  typedef struct packed {
    logic        at_head;
    fp_op_e      fp_op;
    fp_fmt_e     fp_fmt;
    fp_int_fmt_e fp_int_fmt;
    rm_e         rm;          // as encoded; register read resolves RmDyn
    reg_type_e   rs1_type;
    reg_type_e   rs2_type;
    reg_type_e   rs3_type;
    reg_type_e   rd_type;
    preg_t       prs1;
    preg_t       prs2;
    preg_t       prs3;
    preg_t       pdst;
    rob_idx_t    rob_idx;
    br_mask_t    br_mask;
  } fp_payload_t;

  // The payload keeps some fields of the micro-op; the others are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int_payload_t int_payload(uop_t u);
    int_payload_t p;
    p.pc          = u.pc;
    p.insn        = u.insn;
    p.is_rvc      = u.is_rvc;
    p.fu          = u.fu;
    p.at_head     = u.at_head;
    p.alu_op      = u.alu_op;
    p.br_op       = u.br_op;
    p.mul_op      = u.mul_op;
    p.div_op      = u.div_op;
    p.is_word     = u.is_word;
    p.csr_op      = u.csr_op;
    p.csr_imm     = u.csr_imm;
    p.sys_op      = u.sys_op;
    p.cf_kind     = u.cf_kind;
    p.op1_sel     = u.op1_sel;
    p.op2_sel     = u.op2_sel;
    p.imm         = u.imm;
    p.rs1_type    = u.rs1_type;
    p.rs1         = u.rs1;
    p.rs2_type    = u.rs2_type;
    p.rd_type     = u.rd_type;
    p.pred_taken  = u.pred_taken;
    p.pred_target = u.pred_target;
    p.bp_meta     = u.bp_meta;
    p.prs1        = u.prs1;
    p.prs2        = u.prs2;
    p.pdst        = u.pdst;
    p.rob_idx     = u.rob_idx;
    p.lq_idx      = u.lq_idx;
    p.sq_idx      = u.sq_idx;
    p.br_mask     = u.br_mask;
    p.br_tag      = u.br_tag;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The micro-op of issue_t from an integer payload; fields elm_exec does not read are zero.
  function automatic uop_t int_uop(int_payload_t p);
    uop_t u;
    u             = '0;
    u.iq          = IqInt;
    u.pc          = p.pc;
    u.insn        = p.insn;
    u.is_rvc      = p.is_rvc;
    u.fu          = p.fu;
    u.at_head     = p.at_head;
    u.alu_op      = p.alu_op;
    u.br_op       = p.br_op;
    u.mul_op      = p.mul_op;
    u.div_op      = p.div_op;
    u.is_word     = p.is_word;
    u.csr_op      = p.csr_op;
    u.csr_imm     = p.csr_imm;
    u.sys_op      = p.sys_op;
    u.cf_kind     = p.cf_kind;
    u.op1_sel     = p.op1_sel;
    u.op2_sel     = p.op2_sel;
    u.imm         = p.imm;
    u.rs1_type    = p.rs1_type;
    u.rs1         = p.rs1;
    u.rs2_type    = p.rs2_type;
    u.rd_type     = p.rd_type;
    u.pred_taken  = p.pred_taken;
    u.pred_target = p.pred_target;
    u.bp_meta     = p.bp_meta;
    u.prs1        = p.prs1;
    u.prs2        = p.prs2;
    u.pdst        = p.pdst;
    u.rob_idx     = p.rob_idx;
    u.lq_idx      = p.lq_idx;
    u.sq_idx      = p.sq_idx;
    u.br_mask     = p.br_mask;
    u.br_tag      = p.br_tag;
    return u;
  endfunction

  // The payload keeps some fields of the micro-op; the others are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mem_payload_t mem_payload(uop_t u);
    mem_payload_t p;
    p.pc         = u.pc;
    p.fu         = u.fu;
    p.at_head    = u.at_head;
    p.mem_size   = u.mem_size;
    p.mem_signed = u.mem_signed;
    p.amo_op     = u.amo_op;
    p.imm        = u.imm;
    p.rs1_type   = u.rs1_type;
    p.rs2_type   = u.rs2_type;
    p.rd_type    = u.rd_type;
    p.prs1       = u.prs1;
    p.prs2       = u.prs2;
    p.pdst       = u.pdst;
    p.rob_idx    = u.rob_idx;
    p.lq_idx     = u.lq_idx;
    p.sq_idx     = u.sq_idx;
    p.br_mask    = u.br_mask;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The micro-op of issue_t from a memory payload; fields the address pipes do not read are
  // zero (is_fence follows fu).
  function automatic uop_t mem_uop(mem_payload_t p);
    uop_t u;
    u            = '0;
    u.iq         = IqMem;
    u.pc         = p.pc;
    u.fu         = p.fu;
    u.at_head    = p.at_head;
    u.is_fence   = (p.fu == FuFence);
    u.mem_size   = p.mem_size;
    u.mem_signed = p.mem_signed;
    u.amo_op     = p.amo_op;
    u.imm        = p.imm;
    u.rs1_type   = p.rs1_type;
    u.rs2_type   = p.rs2_type;
    u.rd_type    = p.rd_type;
    u.prs1       = p.prs1;
    u.prs2       = p.prs2;
    u.pdst       = p.pdst;
    u.rob_idx    = p.rob_idx;
    u.lq_idx     = p.lq_idx;
    u.sq_idx     = p.sq_idx;
    u.br_mask    = p.br_mask;
    return u;
  endfunction

  // The payload keeps some fields of the micro-op; the others are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fp_payload_t fp_payload(uop_t u);
    fp_payload_t p;
    p.at_head    = u.at_head;
    p.fp_op      = u.fp_op;
    p.fp_fmt     = u.fp_fmt;
    p.fp_int_fmt = u.fp_int_fmt;
    p.rm         = u.rm;
    p.rs1_type   = u.rs1_type;
    p.rs2_type   = u.rs2_type;
    p.rs3_type   = u.rs3_type;
    p.rd_type    = u.rd_type;
    p.prs1       = u.prs1;
    p.prs2       = u.prs2;
    p.prs3       = u.prs3;
    p.pdst       = u.pdst;
    p.rob_idx    = u.rob_idx;
    p.br_mask    = u.br_mask;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The micro-op of issue_t from an FP payload; fields the FPU does not read are zero.
  function automatic uop_t fp_uop(fp_payload_t p);
    uop_t u;
    u            = '0;
    u.iq         = IqFp;
    u.fu         = FuFpu;
    u.at_head    = p.at_head;
    u.fp_op      = p.fp_op;
    u.fp_fmt     = p.fp_fmt;
    u.fp_int_fmt = p.fp_int_fmt;
    u.rm         = p.rm;
    u.rs1_type   = p.rs1_type;
    u.rs2_type   = p.rs2_type;
    u.rs3_type   = p.rs3_type;
    u.rd_type    = p.rd_type;
    u.prs1       = p.prs1;
    u.prs2       = p.prs2;
    u.prs3       = p.prs3;
    u.pdst       = p.pdst;
    u.rob_idx    = p.rob_idx;
    u.br_mask    = p.br_mask;
    return u;
  endfunction

endpackage : elm_issue_pkg
