// elm_fpu_tb_ref: reference model of the FPU, from the FPU specification (doc/units/fpu.rst) and
// the RISC-V F and D chapters, on Berkeley SoftFloat.
//
// SoftFloat computes the IEEE 754 results and flags. This class adds what RISC-V defines on top:
// NaN-boxed binary32 results, improperly boxed binary32 operands read as the canonical NaN
// (except by FMV.X.W), FSGNJ*, FMV, W/WU results sign-extended from bit 31, compares and FCLASS
// written to an integer register, the FMADD/FMSUB/FNMSUB/FNMADD negations, and illegal with a
// reserved rounding mode. FMIN/FMAX and FCLASS come from softfloat_dpi.c, written from the
// specification. Every NaN the library returns is checked to be the canonical NaN.
class elm_fpu_tb_ref;

  longint unsigned nan_results;  // NaN results of SoftFloat operations, all checked canonical

  function new();
    elm_sf_init();
    nan_results = 0;
  endfunction

  // Fill o.exp_* from the stimulus in o.
  function void predict(elm_fpu_tb_op o);
    logic [63:0] r;
    logic [31:0] as;
    logic [31:0] bs;
    logic [31:0] cs;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    int          flags;
    int          rm;
    int          ifmt;
    bit          single;
    bit          from_lib;  // the result is a SoftFloat floating-point result

    single = (o.fmt == FmtSingle);
    a = o.a;
    b = o.b;
    c = o.c;
    as = unbox(a);
    bs = unbox(b);
    cs = unbox(c);
    rm = int'(o.rm);
    ifmt = int'(o.int_fmt);
    o.exp_fp = op_dest_fp(o.op);
    o.exp_illegal = 1'b0;
    if (op_reads_rm(o.op) && !rm_is_legal(o.rm)) begin
      o.exp_illegal = 1'b1;
      o.exp_data = '0;
      o.exp_flags = '0;
      return;
    end
    // Operations that ignore rm may arrive with a reserved code; they do not round.
    elm_sf_set_rm(rm_is_legal(o.rm) ? rm : 0);
    elm_sf_clear_flags();
    from_lib = 1'b1;
    unique case (o.op)
      FpMadd: r = single ? box(elm_sf_f32_mul_add(as, bs, cs)) : elm_sf_f64_mul_add(a, b, c);
      FpMsub:
      r = single ? box(elm_sf_f32_mul_add(as, bs, cs ^ 32'h8000_0000)) :
          elm_sf_f64_mul_add(a, b, c ^ 64'h8000_0000_0000_0000);
      FpNmsub:
      r = single ? box(elm_sf_f32_mul_add(as ^ 32'h8000_0000, bs, cs)) :
          elm_sf_f64_mul_add(a ^ 64'h8000_0000_0000_0000, b, c);
      FpNmadd:
      r = single ? box(elm_sf_f32_mul_add(as ^ 32'h8000_0000, bs, cs ^ 32'h8000_0000)) :
          elm_sf_f64_mul_add(a ^ 64'h8000_0000_0000_0000, b, c ^ 64'h8000_0000_0000_0000);
      FpAdd: r = single ? box(elm_sf_f32_add(as, bs)) : elm_sf_f64_add(a, b);
      FpSub: r = single ? box(elm_sf_f32_sub(as, bs)) : elm_sf_f64_sub(a, b);
      FpMul: r = single ? box(elm_sf_f32_mul(as, bs)) : elm_sf_f64_mul(a, b);
      FpDiv: r = single ? box(elm_sf_f32_div(as, bs)) : elm_sf_f64_div(a, b);
      FpSqrt: r = single ? box(elm_sf_f32_sqrt(as)) : elm_sf_f64_sqrt(a);
      FpSgnj: begin
        from_lib = 1'b0;
        r = single ? box({bs[31], as[30:0]}) : {b[63], a[62:0]};
      end
      FpSgnjn: begin
        from_lib = 1'b0;
        r = single ? box({~bs[31], as[30:0]}) : {~b[63], a[62:0]};
      end
      FpSgnjx: begin
        from_lib = 1'b0;
        r = single ? box({as[31] ^ bs[31], as[30:0]}) : {a[63] ^ b[63], a[62:0]};
      end
      FpMin: r = single ? box(elm_sf_f32_minmax(as, bs, 0)) : elm_sf_f64_minmax(a, b, 0);
      FpMax: r = single ? box(elm_sf_f32_minmax(as, bs, 1)) : elm_sf_f64_minmax(a, b, 1);
      FpEq: r = 64'(single ? elm_sf_f32_eq(as, bs) : elm_sf_f64_eq(a, b));
      FpLt: r = 64'(single ? elm_sf_f32_lt(as, bs) : elm_sf_f64_lt(a, b));
      FpLe: r = 64'(single ? elm_sf_f32_le(as, bs) : elm_sf_f64_le(a, b));
      FpClass: r = 64'(single ? elm_sf_f32_class(as) : elm_sf_f64_class(a));
      // fmt is the destination format; the source is the other one.
      FpCvtFF: r = single ? box(elm_sf_f64_to_f32(a)) : elm_sf_f32_to_f64(as);
      FpCvtFI: r = single ? elm_sf_f32_to_int(as, ifmt, rm) : elm_sf_f64_to_int(a, ifmt, rm);
      FpCvtIF: r = single ? box(elm_sf_int_to_f32(a, ifmt)) : elm_sf_int_to_f64(a, ifmt);
      FpMvFX: begin
        from_lib = 1'b0;
        r = single ? {{32{a[31]}}, a[31:0]} : a;
      end
      FpMvXF: begin
        from_lib = 1'b0;
        r = single ? box(a[31:0]) : a;
      end
      default: $fatal(1, "reference model: unknown operation %0d", o.op);
    endcase
    flags = elm_sf_get_flags();
    o.exp_data = r;
    o.exp_flags = flags[4:0];
    if (from_lib && o.exp_fp) check_canonical(o);
  endfunction

  // Every NaN produced by arithmetic must be the canonical NaN (RISC-V); the library built with
  // the RISC-V specialization gives it. A library that propagates payloads stops the test here.
  function void check_canonical(elm_fpu_tb_op o);
    bit nan;
    bit ok;
    if (o.fmt == FmtSingle) begin
      nan = is_nan_s(o.exp_data[31:0]);
      ok  = (o.exp_data == CanonNanS);
      if (o.exp_data[63:32] != 32'hffff_ffff) begin
        $fatal(1, "reference model: unboxed binary32 result for %s", o.describe());
      end
    end else begin
      nan = is_nan_d(o.exp_data);
      ok  = (o.exp_data == CanonNanD);
    end
    if (nan) begin
      nan_results++;
      if (!ok) $fatal(1, "SoftFloat returned a non-canonical NaN for %s", o.describe());
    end
  endfunction

endclass : elm_fpu_tb_ref
