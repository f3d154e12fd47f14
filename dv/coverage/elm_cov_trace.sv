// elm_cov_trace: functional coverage of the retire trace: trap causes (exceptions and
// interrupts), instruction classes and their privilege level, and FP operations by format and
// rounding mode (static modes, dynamic). Queue occupancy, hazard pairs and
// MSHR states are sampled from the core's internals once their hierarchical names are fixed.
// sample() is called by the testbench for every valid trace slot; the results are read from
// the coverage data file with verilator_coverage.
module elm_cov_trace;
  typedef enum int {
    ClsAlu,
    ClsMul,
    ClsDiv,
    ClsBranch,
    ClsJump,
    ClsLoad,
    ClsStore,
    ClsAmo,
    ClsLrSc,
    ClsCsr,
    ClsSystem,
    ClsFence,
    ClsFp,
    ClsCompressed,
    ClsOther
  } insn_class_e;

  typedef enum int {
    FpAdd,
    FpSub,
    FpMul,
    FpDiv,
    FpSqrt,
    FpSgnj,
    FpMinMax,
    FpCvtFF,
    FpCmp,
    FpCvtFI,
    FpCvtIF,
    FpMvClass,
    FpMvIF,
    FpMadd,
    FpMsub,
    FpNmsub,
    FpNmadd,
    FpOther
  } fp_op_e;

  int unsigned exc_cause;
  int unsigned irq_cause;
  insn_class_e cls;
  int unsigned priv;
  fp_op_e      fp_op;
  int unsigned fp_fmt;
  int unsigned fp_rm;

  covergroup cg_trap;
    cp_exc: coverpoint exc_cause {
      bins insn_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_s = {9};
      bins ecall_m = {11};
      bins insn_page = {12};
      bins load_page = {13};
      bins store_page = {15};
      bins hw_error = {19};
    }
  endgroup

  covergroup cg_irq;
    cp_irq: coverpoint irq_cause {
      bins s_soft = {1};
      bins m_soft = {3};
      bins s_timer = {5};
      bins m_timer = {7};
      bins s_ext = {9};
      bins m_ext = {11};
      bins bus_error = {16};
    }
  endgroup

  covergroup cg_insn;
    cp_cls: coverpoint cls;
    cp_priv: coverpoint priv {bins u = {0}; bins s = {1}; bins m = {3};}
    x_cls_priv: cross cp_cls, cp_priv;
  endgroup

  // FP operations of the OP-FP and FMA opcodes: operation, format (S, D) and the rm field of
  // the forms that round (FpSgnj, FpMinMax, FpCmp, FpMvClass and FpMvIF use it as funct3).
  covergroup cg_fp;
    cp_op: coverpoint fp_op {ignore_bins other = {FpOther};}
    cp_fmt: coverpoint fp_fmt {bins s = {0}; bins d = {1};}
    cp_rm: coverpoint fp_rm {
      bins rne = {0};
      bins rtz = {1};
      bins rdn = {2};
      bins rup = {3};
      bins rmm = {4};
      bins dyn = {7};
    }
    x_op_fmt: cross cp_op, cp_fmt;
    x_op_rm: cross cp_op, cp_rm;
  endgroup

  cg_trap c_trap = new();
  cg_irq  c_irq = new();
  cg_insn c_insn = new();
  cg_fp   c_fp = new();

  function automatic fp_op_e fp_classify(logic [31:0] i);
    unique case (i[6:0])
      7'h43:   return FpMadd;
      7'h47:   return FpMsub;
      7'h4b:   return FpNmsub;
      7'h4f:   return FpNmadd;
      7'h53: begin
        unique case (i[31:27])
          5'b00000: return FpAdd;
          5'b00001: return FpSub;
          5'b00010: return FpMul;
          5'b00011: return FpDiv;
          5'b01011: return FpSqrt;
          5'b00100: return FpSgnj;
          5'b00101: return FpMinMax;
          5'b01000: return FpCvtFF;
          5'b10100: return FpCmp;
          5'b11000: return FpCvtFI;
          5'b11010: return FpCvtIF;
          5'b11100: return FpMvClass;
          5'b11110: return FpMvIF;
          default:  return FpOther;
        endcase
      end
      default: return FpOther;
    endcase
  endfunction

  function automatic insn_class_e classify(logic [31:0] i);
    if (i[1:0] != 2'b11) return ClsCompressed;
    unique case (i[6:0])
      7'h13, 7'h1b, 7'h37, 7'h17: return ClsAlu;
      7'h33, 7'h3b: return (i[25] == 1'b0) ? ClsAlu : (i[14] ? ClsDiv : ClsMul);
      7'h63: return ClsBranch;
      7'h6f, 7'h67: return ClsJump;
      7'h03, 7'h07: return ClsLoad;
      7'h23, 7'h27: return ClsStore;
      7'h2f: return (i[31:28] == 4'b0001) ? ClsLrSc : ClsAmo;
      7'h73: return (i[14:12] != 3'b000) ? ClsCsr : ClsSystem;
      7'h0f: return ClsFence;
      7'h43, 7'h47, 7'h4b, 7'h4f, 7'h53: return ClsFp;
      default: return ClsOther;
    endcase
  endfunction

  function automatic void sample (logic trap, logic interrupt, logic [63:0] cause,
                                  logic [31:0] insn, logic [1:0] p);
    if (trap && interrupt) begin
      irq_cause = int'(cause);
      c_irq.sample();
    end else if (trap) begin
      exc_cause = int'(cause);
      c_trap.sample();
    end else begin
      cls  = classify(insn);
      priv = p;
      c_insn.sample();
      if (cls == ClsFp) begin
        fp_op  = fp_classify(insn);
        fp_fmt = int'(insn[26:25]);
        fp_rm  = int'(insn[14:12]);
        c_fp.sample();
      end
    end
  endfunction
endmodule : elm_cov_trace
