// elm_fpu_tb_op: one FPU micro-op of the testbench: the stimulus, the expected result from the
// reference model, and the cycle window in which its result must appear.
class elm_fpu_tb_op;

  // The members are set and read through handles in the other classes, which Verilator's
  // per-class lint does not follow.
  // verilator lint_off UNDRIVEN
  // verilator lint_off UNUSEDSIGNAL

  // Stimulus
  fp_op_e             op;
  fp_fmt_e            fmt;  // operation format (FCVT.S.D/D.S: destination format)
  fp_int_fmt_e        int_fmt;  // FCVT integer format
  logic        [ 2:0] rm;  // rounding mode as issued (101..111 are reserved)
  logic        [63:0] a;  // rs1_data
  logic        [63:0] b;  // rs2_data
  logic        [63:0] c;  // rs3_data
  reg_type_e          rd_type;
  preg_t              pdst;
  rob_idx_t           rob_idx;
  br_mask_t           br_mask;  // updated by the scoreboard as branches resolve
  string              origin;  // "random" or the directed vector's name

  // Expected result (reference model)
  logic        [63:0] exp_data;
  fflags_t            exp_flags;
  logic               exp_fp;
  logic               exp_illegal;

  // Timing
  int                 port;  // result port
  longint             issue_cycle;
  longint             min_cycle;  // earliest result cycle
  longint             max_cycle;  // latest result cycle
  longint             wake_cycle;  // cycle of the wakeup broadcast, -1 if none yet
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNDRIVEN

  function new();
    origin     = "random";
    wake_cycle = -1;
    rd_type    = RegFp;
    int_fmt    = IntFmtW;
    fmt        = FmtDouble;
    rm         = 3'd0;
    a          = '0;
    b          = '0;
    c          = '0;
    br_mask    = '0;
  endfunction

  // A new micro-op with the same stimulus (no expected values, no tags).
  function elm_fpu_tb_op copy_stimulus();
    elm_fpu_tb_op o = new();
    o.op = op;
    o.fmt = fmt;
    o.int_fmt = int_fmt;
    o.rm = rm;
    o.a = a;
    o.b = b;
    o.c = c;
    o.rd_type = rd_type;
    o.origin = origin;
    return o;
  endfunction

  function automatic string fmt_name(fp_fmt_e f);
    return (f == FmtDouble) ? "D" : "S";
  endfunction

  function automatic string int_name(fp_int_fmt_e f);
    unique case (f)
      IntFmtW:  return "W";
      IntFmtWu: return "WU";
      IntFmtL:  return "L";
      default:  return "LU";
    endcase
  endfunction

  // Assembly name of the operation, e.g. FMADD.D, FCVT.WU.S, FCVT.S.D.
  function string name();
    string f = fmt_name(fmt);
    unique case (op)
      FpMadd:  return {"FMADD.", f};
      FpMsub:  return {"FMSUB.", f};
      FpNmsub: return {"FNMSUB.", f};
      FpNmadd: return {"FNMADD.", f};
      FpAdd:   return {"FADD.", f};
      FpSub:   return {"FSUB.", f};
      FpMul:   return {"FMUL.", f};
      FpDiv:   return {"FDIV.", f};
      FpSqrt:  return {"FSQRT.", f};
      FpSgnj:  return {"FSGNJ.", f};
      FpSgnjn: return {"FSGNJN.", f};
      FpSgnjx: return {"FSGNJX.", f};
      FpMin:   return {"FMIN.", f};
      FpMax:   return {"FMAX.", f};
      FpEq:    return {"FEQ.", f};
      FpLt:    return {"FLT.", f};
      FpLe:    return {"FLE.", f};
      FpClass: return {"FCLASS.", f};
      FpCvtFF: return (fmt == FmtSingle) ? "FCVT.S.D" : "FCVT.D.S";
      FpCvtFI: return {"FCVT.", int_name(int_fmt), ".", f};
      FpCvtIF: return {"FCVT.", f, ".", int_name(int_fmt)};
      FpMvFX:  return {"FMV.X.", (fmt == FmtDouble) ? "D" : "W"};
      FpMvXF:  return {"FMV.", (fmt == FmtDouble) ? "D" : "W", ".X"};
      default: return "UNKNOWN";
    endcase
  endfunction

  function string rm_name();
    unique case (rm)
      3'd0:    return "RNE";
      3'd1:    return "RTZ";
      3'd2:    return "RDN";
      3'd3:    return "RUP";
      3'd4:    return "RMM";
      default: return $sformatf("reserved %03b", rm);
    endcase
  endfunction

  // One-line description of the stimulus, for mismatch messages.
  function string describe();
    return $sformatf(
        {
          "%s (%s) rm=%s a=%016h b=%016h c=%016h rd_type=%0d pdst=%0d rob_idx=%0d ",
          "issued in cycle %0d"
        },
        name(),
        origin,
        rm_name(),
        a,
        b,
        c,
        rd_type,
        pdst,
        rob_idx,
        issue_cycle
    );
  endfunction

  function string describe_expected();
    return $sformatf("data=%016h fflags=%05b fp=%0b illegal=%0b", exp_data, exp_flags, exp_fp,
                     exp_illegal);
  endfunction

endclass : elm_fpu_tb_op
