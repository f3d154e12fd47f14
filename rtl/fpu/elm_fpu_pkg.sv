// elm_fpu_pkg: types, constants and small functions shared by the floating-point unit.
//
// The unpacked operand holds one binary32 or binary64 value in the double-precision internal
// format: a 53-bit significand with the integer bit at bit 52 (binary32: 24 bits at 52:29) and a
// signed unbiased exponent. Subnormal inputs are normalized (exponent below the format minimum).
package elm_fpu_pkg;

  import elm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ExpWidth = 14;  // internal signed exponent
  localparam int unsigned ManWidth = 53;  // internal significand (binary64 precision)
  localparam int unsigned RndWidth = 64;  // significand field presented to the rounding logic

  typedef logic signed [ExpWidth-1:0] fp_exp_t;
  typedef logic [ManWidth-1:0] fp_man_t;

  localparam fp_exp_t BiasS = fp_exp_t'(127);  // binary32 exponent bias
  localparam fp_exp_t BiasD = fp_exp_t'(1023);  // binary64 exponent bias
  localparam fp_exp_t EminS = -fp_exp_t'(126);  // binary32 smallest normal exponent
  localparam fp_exp_t EminD = -fp_exp_t'(1022);  // binary64 smallest normal exponent
  localparam fp_exp_t EmaxBiasedS = fp_exp_t'(254);  // largest biased exponent of a finite
  localparam fp_exp_t EmaxBiasedD = fp_exp_t'(2046);

  localparam flen_t CanonicalNanS = 64'hffff_ffff_7fc0_0000;  // NaN-boxed binary32 quiet NaN
  localparam flen_t CanonicalNanD = 64'h7ff8_0000_0000_0000;  // binary64 quiet NaN

  // Flag bit positions in fflags_t {NV, DZ, OF, UF, NX}.
  localparam int unsigned FlagNv = 4;
  localparam int unsigned FlagDz = 3;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagUf = 1;
  localparam int unsigned FlagNx = 0;

  // ---------------------------------------------------------------------------------------------
  // Unpacked operand
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic    sign;     // sign bit
    logic    is_zero;  // +0 or -0
    logic    is_sub;   // subnormal (nonzero, exponent field zero)
    logic    is_inf;   // infinity
    logic    is_nan;   // quiet or signalling NaN (an improperly boxed binary32 is a quiet NaN)
    logic    is_snan;  // signalling NaN
    fp_exp_t exp;      // unbiased exponent of man[52] (normalized; meaningless for 0/inf/NaN)
    fp_man_t man;      // significand with the integer bit at 52 (zero for a zero)
    flen_t   value;    // the operand after the NaN-box check (binary32: boxed)
  } fp_unpacked_t;

  // Denormalization of a value presented to elm_fpu_round (for tininess after rounding).
  typedef enum logic [1:0] {
    DenormNone = 2'd0,  // normal, or the leading bit is at the smallest exponent
    DenormOne  = 2'd1,  // shifted right by exactly one position to the smallest exponent
    DenormMore = 2'd2   // shifted right by two or more positions
  } fp_denorm_e;

  // ---------------------------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------------------------
  // Canonical quiet NaN of a format.
  function automatic flen_t canonical_nan(fp_fmt_e fmt);
    return (fmt == FmtDouble) ? CanonicalNanD : CanonicalNanS;
  endfunction

  // Signed infinity of a format (binary32 NaN-boxed).
  function automatic flen_t signed_inf(fp_fmt_e fmt, logic sign);
    return (fmt == FmtDouble) ? {sign, 11'h7ff, 52'h0} : {32'hffff_ffff, sign, 8'hff, 23'h0};
  endfunction

  // Signed zero of a format (binary32 NaN-boxed).
  function automatic flen_t signed_zero(fp_fmt_e fmt, logic sign);
    return (fmt == FmtDouble) ? {sign, 63'h0} : {32'hffff_ffff, sign, 31'h0};
  endfunction

  // Round-up decision of one rounding step: lsb is the last kept bit, guard the first dropped
  // bit, sticky the OR of the bits below.
  function automatic logic round_up(rm_e rm, logic sign, logic lsb, logic guard, logic sticky);
    logic up;
    unique case (rm)
      RmRne:   up = guard && (sticky || lsb);
      RmRtz:   up = 1'b0;
      RmRdn:   up = sign && (guard || sticky);
      RmRup:   up = !sign && (guard || sticky);
      RmRmm:   up = guard;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

  // Rounding mode is one of the five defined ones (101, 110, 111 are reserved).
  function automatic logic rm_legal(rm_e rm);
    return (rm == RmRne) || (rm == RmRtz) || (rm == RmRdn) || (rm == RmRup) || (rm == RmRmm);
  endfunction

  // Operation reads rm (and is illegal with a reserved one).
  function automatic logic op_uses_rm(fp_op_e op);
    logic uses;
    unique case (op)
      FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul, FpDiv, FpSqrt, FpCvtFF, FpCvtFI,
      FpCvtIF:
      uses = 1'b1;
      default: uses = 1'b0;
    endcase
    return uses;
  endfunction

  // Operation writes an FP register (otherwise an integer register).
  function automatic logic op_writes_fp(fp_op_e op);
    logic fp;
    unique case (op)
      FpEq, FpLt, FpLe, FpClass, FpCvtFI, FpMvFX: fp = 1'b0;
      default: fp = 1'b1;
    endcase
    return fp;
  endfunction

  // Pipe of an operation.
  typedef enum logic [1:0] {
    PipeFma     = 2'd0,
    PipeMisc    = 2'd1,
    PipeDivSqrt = 2'd2
  } fp_pipe_e;

  function automatic fp_pipe_e op_pipe(fp_op_e op);
    fp_pipe_e pipe;
    unique case (op)
      FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul: pipe = PipeFma;
      FpDiv, FpSqrt: pipe = PipeDivSqrt;
      default: pipe = PipeMisc;
    endcase
    return pipe;
  endfunction

  // Tag fields that travel with a micro-op through every stage.
  typedef struct packed {
    logic     rd_valid;  // a destination register is written
    logic     fp;        // destination is the FP register file
    preg_t    pdst;      // destination physical register
    rob_idx_t rob_idx;   // reorder buffer entry
    br_mask_t br_mask;   // unresolved older branches
    logic     illegal;   // reserved rounding mode
  } fp_tag_t;

endpackage : elm_fpu_pkg
