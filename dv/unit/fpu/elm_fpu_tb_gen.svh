// elm_fpu_tb_gen: stimulus generator of the FPU testbench. Picks an operation for one of the
// pipes allowed in the cycle, a format, a rounding mode (reserved codes included) and operands
// shaped for the operation: corner values (zeros, subnormals, extreme normals, infinities, quiet
// and signalling NaNs, improperly boxed binary32), rounding boundaries (ties and one unit
// beyond, from sparse significands and near-cancellation), products and quotients that
// underflow or overflow, FMA addends that cancel the product, and integer-conversion limits.
// Uses $urandom only (no randomize()), so it is cheap enough to call every cycle.
class elm_fpu_tb_gen;

  // Operations of each pipe.
  fp_op_e      fma_ops                                                          [$];
  fp_op_e      misc_ops                                                         [$];
  fp_op_e      div_ops                                                          [$];

  int unsigned reserved_rm_pct;  // percentage of reserved rounding modes
  int unsigned unboxed_pct;  // percentage of improperly boxed binary32 operands

  function new();
    fma_ops = '{FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul};
    misc_ops = '{
        FpSgnj,
        FpSgnjn,
        FpSgnjx,
        FpMin,
        FpMax,
        FpEq,
        FpLt,
        FpLe,
        FpClass,
        FpCvtFF,
        FpCvtFI,
        FpCvtIF,
        FpMvFX,
        FpMvXF
    };
    div_ops = '{FpDiv, FpSqrt};
    reserved_rm_pct = 4;
    unboxed_pct = 2;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned pct();
    return $urandom_range(99, 0);
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int irange(int lo, int hi);
    return lo + int'($urandom_range(32'(hi - lo), 0));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Format parameters
  // ---------------------------------------------------------------------------------------------
  function automatic int man_bits(fp_fmt_e f);  // stored significand bits
    return (f == FmtDouble) ? 52 : 23;
  endfunction

  function automatic int bias(fp_fmt_e f);
    return (f == FmtDouble) ? 1023 : 127;
  endfunction

  function automatic int exp_max(fp_fmt_e f);  // all-ones biased exponent
    return (f == FmtDouble) ? 2047 : 255;
  endfunction

  // Pack sign, biased exponent and significand (low man_bits bits of man). A biased exponent
  // below 1 gives a subnormal with the same significand field, above the maximum an infinity.
  function automatic logic [63:0] pack(fp_fmt_e f, bit sign, int e, logic [63:0] man);
    logic [63:0] m;
    int mb = man_bits(f);
    m = man & ((64'd1 << mb) - 1);
    if (e < 0) e = 0;
    if (e >= exp_max(f)) begin
      e = exp_max(f);
      m = '0;
    end
    if (f == FmtDouble) return {sign, 11'(e), m[51:0]};
    return {32'h0, sign, 8'(e), m[22:0]};
  endfunction

  // Significand patterns: random, sparse (a few bits), runs of ones, ties around a position.
  function automatic logic [63:0] rand_man(fp_fmt_e f);
    int mb = man_bits(f);
    logic [63:0] m;
    int k;
    unique case ($urandom_range(
        7, 0
    ))
      0, 1, 2: m = rand64();
      3: begin  // one to three bits
        m = '0;
        k = irange(1, 3);
        for (int i = 0; i < k; i++) m[$urandom_range(mb-1, 0)] = 1'b1;
      end
      4: m = '1;  // all ones
      5: begin  // ones above a random position
        k = irange(0, mb - 1);
        m = ~((64'd1 << k) - 1);
      end
      6: begin  // ones below a random position
        k = irange(1, mb);
        m = (64'd1 << k) - 1;
      end
      default: begin  // random high bits, then exact zeros below a position
        k = irange(0, mb - 1);
        m = rand64() & ~((64'd1 << k) - 1);
      end
    endcase
    return m & ((64'd1 << mb) - 1);
  endfunction

  // Corner values of a format (raw, unboxed).
  function automatic logic [63:0] corner(fp_fmt_e f);
    bit s = $urandom_range(1, 0) == 1;
    int mb = man_bits(f);
    int em = exp_max(f);
    unique case ($urandom_range(
        15, 0
    ))
      0: return pack(f, s, 0, 0);  // zero
      1: return pack(f, s, em, 0);  // infinity
      2: return pack(f, 0, em, 64'd1 << (mb - 1));  // canonical quiet NaN
      3: return pack(f, s, em, (64'd1 << (mb - 1)) | rand_man(f));  // quiet NaN with payload
      4: return pack(f, s, em, 64'd1);  // signalling NaN, smallest payload
      5: return pack(f, s, em, (rand_man(f) >> 1) | 64'd1);  // signalling NaN
      6: return pack(f, s, 0, 64'd1);  // smallest subnormal
      7: return pack(f, s, 0, '1);  // largest subnormal
      8: return pack(f, s, 1, 0);  // smallest normal
      9: return pack(f, s, em - 1, '1);  // largest normal
      10: return pack(f, s, bias(f), 0);  // 1.0
      11: return pack(f, s, bias(f), 64'd1);  // 1.0 + ulp
      12: return pack(f, s, bias(f) - 1, '1);  // 1.0 - ulp/2
      13: return pack(f, s, bias(f) - 1, 0);  // 0.5
      14: return pack(f, s, 0, rand_man(f));  // subnormal
      default: return pack(f, s, bias(f) + 1, 64'd1 << (mb - 1));  // 3.0
    endcase
  endfunction

  // A floating-point value (raw, unboxed) of any class.
  function automatic logic [63:0] rand_fp(fp_fmt_e f);
    bit s = $urandom_range(1, 0) == 1;
    int k = pct();
    int em = exp_max(f);
    if (k < 18) return corner(f);
    if (k < 28) return (f == FmtDouble) ? rand64() : {32'h0, $urandom()};
    if (k < 36) return pack(f, s, 0, rand_man(f));  // subnormal (or zero)
    if (k < 44) return pack(f, s, irange(1, 4), rand_man(f));  // near the smallest normal
    if (k < 50) return pack(f, s, irange(em - 4, em - 1), rand_man(f));  // near the largest
    if (k < 80) return pack(f, s, irange(bias(f) - 12, bias(f) + 12), rand_man(f));
    return pack(f, s, irange(1, em - 1), rand_man(f));
  endfunction

  // A register value holding f: binary32 NaN-boxed, now and then improperly boxed.
  function automatic logic [63:0] to_reg(fp_fmt_e f, logic [63:0] v);
    if (f == FmtDouble) return v;
    if (pct() < unboxed_pct) begin
      unique case ($urandom_range(
          2, 0
      ))
        0: return {32'h0, v[31:0]};
        1: return {32'hffff_fffe, v[31:0]};
        default: return {$urandom() & 32'h7fff_ffff, v[31:0]};
      endcase
    end
    return box(v[31:0]);
  endfunction

  // Biased exponent and sign of a raw value.
  function automatic int exp_of(fp_fmt_e f, logic [63:0] v);
    return (f == FmtDouble) ? int'(v[62:52]) : int'(v[30:23]);
  endfunction

  function automatic logic [63:0] sign_bit(fp_fmt_e f);
    return (f == FmtDouble) ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
  endfunction

  // A finite nonzero value with a given biased exponent (a subnormal below 1).
  function automatic logic [63:0] with_exp(fp_fmt_e f, int e);
    return pack(f, $urandom_range(1, 0) == 1, e, rand_man(f));
  endfunction

  // SoftFloat product rounded toward zero (to steer FMA addends and quotients); flags are
  // cleared by the reference model before it computes the expected result.
  function automatic logic [63:0] mul_rtz(fp_fmt_e f, logic [63:0] x, logic [63:0] y);
    elm_sf_set_rm(1);
    if (f == FmtDouble) return elm_sf_f64_mul(x, y);
    return {32'h0, 32'(elm_sf_f32_mul(x[31:0], y[31:0]))};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operand shapes per operation
  // ---------------------------------------------------------------------------------------------
  // Addition: exponent difference from 0 (cancellation) to beyond the precision (sticky, ties).
  function automatic void gen_add(fp_fmt_e f, output logic [63:0] x, output logic [63:0] y);
    int d;
    int p = man_bits(f) + 1;
    x = rand_fp(f);
    if (pct() < 35) begin
      y = rand_fp(f);
      return;
    end
    d = (pct() < 80) ? irange(0, p + 3) : irange(0, 3 * p);
    y = with_exp(f, exp_of(f, x) - d);
    if (pct() < 15) y = x ^ sign_bit(f);  // exact cancellation
    else if (pct() < 20) y = (x ^ sign_bit(f)) + 64'($urandom_range(3, 0)) - 1;
  endfunction

  // Product exponents aimed at the subnormal range, at underflow to zero and at overflow.
  function automatic void gen_mul(fp_fmt_e f, output logic [63:0] x, output logic [63:0] y);
    int p = man_bits(f) + 1;
    int bs = bias(f);
    int target;
    int ex;
    int k = pct();
    if (k < 40) begin
      x = rand_fp(f);
      y = rand_fp(f);
      return;
    end
    // Unbiased exponent of the product's leading bit.
    if (k < 75) target = irange(1 - bs - p - 2, 2 - bs);  // tiny results
    else if (k < 90) target = irange(bs - 2, bs + 1);  // around overflow
    else target = irange(-8, 8);
    ex = irange(target / 2 - 20, target / 2 + 20);
    x  = with_exp(f, ex + bs);
    y  = with_exp(f, target - ex + bs);
    if (pct() < 10) x = pack(f, $urandom_range(1, 0) == 1, 0, rand_man(f));
  endfunction

  // FMA: the addend near the negated product (massive cancellation), near the product's
  // exponent, far from it, or independent.
  function automatic void gen_fma(fp_fmt_e f, output logic [63:0] x, output logic [63:0] y,
                                  output logic [63:0] z);
    logic [63:0] prod;
    int k = pct();
    int p = man_bits(f) + 1;
    if (pct() < 30) gen_mul(f, x, y);
    else begin
      x = rand_fp(f);
      y = rand_fp(f);
    end
    prod = mul_rtz(f, x, y);
    if (k < 25) z = rand_fp(f);
    else if (k < 60) z = (prod ^ sign_bit(f)) + 64'($urandom_range(4, 0)) - 2;
    else if (k < 70) z = prod;
    else z = with_exp(f, exp_of(f, prod) + irange(-2 * p - 3, p + 3));
    if (f == FmtSingle) z[63:32] = '0;
  endfunction

  // Division: exact quotients, under- and overflowing quotients, division by zero.
  function automatic void gen_div(fp_fmt_e f, output logic [63:0] x, output logic [63:0] y);
    int k = pct();
    int bs = bias(f);
    int p = man_bits(f) + 1;
    y = rand_fp(f);
    if (k < 35) x = rand_fp(f);
    else if (k < 60) begin  // x = y * q with a short q: often exact
      x = mul_rtz(
          f,
          y,
          pack(
              f,
              $urandom_range(
                  1, 0
              ) == 1,
              bs + irange(
                  0, 6
              ),
              rand_man(
                  f
              ) & ~((64'd1 << (man_bits(
                  f) - 4)) - 1))
      );
    end else if (k < 75) x = with_exp(f, exp_of(f, y) - bs + irange(1 - p - 2, 2));
    else if (k < 85) x = with_exp(f, exp_of(f, y) + bs + irange(-2, 2));
    else if (k < 92) begin
      x = rand_fp(f);
      y = pack(f, $urandom_range(1, 0) == 1, 0, 0);
    end else x = y;
    if (f == FmtSingle) x[63:32] = '0;
  endfunction

  // Square root: perfect squares, negative numbers, any value.
  function automatic void gen_sqrt(fp_fmt_e f, output logic [63:0] x);
    logic [63:0] r;
    int k = pct();
    if (k < 40) begin
      x = rand_fp(f);
      x &= ~sign_bit(f);
    end else if (k < 65) begin
      r = pack(f, 0, irange(1, exp_max(f) - 1), rand_man(f) & ~((64'd1 << (man_bits(f) / 2)) - 1));
      x = mul_rtz(f, r, r);
    end else if (k < 75) begin
      x = rand_fp(f);
      x |= sign_bit(f);
    end else x = rand_fp(f);
    if (f == FmtSingle) x[63:32] = '0;
  endfunction

  // Compare and FMIN/FMAX: equal operands, neighbours, signed zeros, NaNs.
  function automatic void gen_cmp(fp_fmt_e f, output logic [63:0] x, output logic [63:0] y);
    int k = pct();
    x = rand_fp(f);
    if (k < 30) y = x;
    else if (k < 50) y = x + 64'($urandom_range(2, 0)) - 1;
    else if (k < 60) begin
      x = pack(f, $urandom_range(1, 0) == 1, 0, 0);
      y = x ^ sign_bit(f);
    end else if (k < 65) y = x ^ sign_bit(f);
    else y = rand_fp(f);
    if (f == FmtSingle) y[63:32] = '0;
  endfunction

  // FCVT to an integer: values around 2^31, 2^32, 2^63, 2^64, halves and small values.
  function automatic logic [63:0] gen_fp_for_int(fp_fmt_e f);
    int k = pct();
    int bs = bias(f);
    int e;
    if (k < 15) return rand_fp(f);
    if (k < 50) begin
      unique case ($urandom_range(
          3, 0
      ))
        0: e = 31;
        1: e = 32;
        2: e = 63;
        default: e = 64;
      endcase
      e += irange(-2, 1);
      return pack(f, $urandom_range(1, 0) == 1, bs + e, rand_man(f));
    end
    if (k < 80) return pack(f, $urandom_range(1, 0) == 1, bs + irange(-3, 2), rand_man(f));
    return pack(f, $urandom_range(1, 0) == 1, bs + irange(-30, 66), rand_man(f));
  endfunction

  // FCVT from an integer: widths, limits, and values around the rounding position.
  function automatic logic [63:0] gen_int(fp_fmt_e f);
    logic [63:0] v;
    int k = pct();
    int s;
    int p = man_bits(f) + 1;
    if (k < 20) begin
      unique case ($urandom_range(
          9, 0
      ))
        0: v = 64'd0;
        1: v = 64'd1;
        2: v = '1;
        3: v = 64'h0000_0000_7fff_ffff;
        4: v = 64'hffff_ffff_8000_0000;
        5: v = 64'h0000_0000_8000_0000;
        6: v = 64'h0000_0000_ffff_ffff;
        7: v = 64'h7fff_ffff_ffff_ffff;
        8: v = 64'h8000_0000_0000_0000;
        default: v = 64'h0000_0000_0100_0001;
      endcase
    end else if (k < 45) v = rand64() >> $urandom_range(63, 0);
    else if (k < 75) begin  // p + 1 random bits at a shift, then a rounding pattern below
      s = irange(1, 64 - p - 1);
      v = (rand64() & ((64'd1 << (p + 1)) - 1)) << s;
      unique case ($urandom_range(
          4, 0
      ))
        0: v |= 64'd1 << (s - 1);
        1: v |= (64'd1 << (s - 1)) | 64'd1;
        2: v |= (64'd1 << (s - 1)) - 1;
        3: v |= (64'd1 << s) - 1;
        default: ;
      endcase
    end else v = rand64();
    if (pct() < 30) v = -v;
    if (pct() < 50) v[63:32] = $urandom();  // upper half of a W/WU source: ignored
    return v;
  endfunction

  // FCVT.S.D sources: exponents across the binary32 range edges, rounding at bit 28.
  function automatic logic [63:0] gen_d_for_s();
    int k = pct();
    logic [63:0] m;
    if (k < 20) return rand_fp(FmtDouble);
    m = rand_man(FmtDouble);
    if (pct() < 50) begin
      m[28:0] = '0;
      unique case ($urandom_range(
          3, 0
      ))
        0: m[28] = 1'b1;
        1: m[28:0] = 29'h1000_0001;
        2: m[28:0] = 29'h0fff_ffff;
        default: m[28:0] = 29'($urandom());
      endcase
    end
    if (k < 55) return pack(FmtDouble, $urandom_range(1, 0) == 1, 1023 + irange(-152, -124), m);
    if (k < 75) return pack(FmtDouble, $urandom_range(1, 0) == 1, 1023 + irange(125, 129), m);
    return pack(FmtDouble, $urandom_range(1, 0) == 1, 1023 + irange(-20, 20), m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One operation for one of the pipes set in allowed[PipeFma..PipeDiv]
  // ---------------------------------------------------------------------------------------------
  function elm_fpu_tb_op next(bit [2:0] allowed);
    elm_fpu_tb_op o = new();
    int pipe;
    logic [63:0] x;
    logic [63:0] y;
    logic [63:0] z;
    fp_fmt_e src;
    // Choose a pipe: keep the divider busy, otherwise FMA and misc alike.
    if (allowed[PipeDiv] && (pct() < 60 || allowed[1:0] == 2'b00)) pipe = PipeDiv;
    else if (allowed[PipeFma] && allowed[PipeMisc]) pipe = (pct() < 50) ? PipeFma : PipeMisc;
    else if (allowed[PipeFma]) pipe = PipeFma;
    else pipe = PipeMisc;
    unique case (pipe)
      PipeFma: o.op = fma_ops[$urandom_range(fma_ops.size()-1, 0)];
      PipeDiv: o.op = div_ops[$urandom_range(div_ops.size()-1, 0)];
      default: o.op = misc_ops[$urandom_range(misc_ops.size()-1, 0)];
    endcase
    o.fmt = ($urandom_range(1, 0) == 1) ? FmtDouble : FmtSingle;
    o.int_fmt = fp_int_fmt_e'($urandom_range(3, 0));
    o.rm = (pct() < reserved_rm_pct) ? 3'(irange(5, 7)) : 3'(irange(0, 4));
    x = rand_fp(o.fmt);
    y = rand_fp(o.fmt);
    z = rand_fp(o.fmt);
    unique case (o.op)
      FpMadd, FpMsub, FpNmsub, FpNmadd: gen_fma(o.fmt, x, y, z);
      FpAdd, FpSub: gen_add(o.fmt, x, y);
      FpMul: gen_mul(o.fmt, x, y);
      FpDiv: gen_div(o.fmt, x, y);
      FpSqrt: gen_sqrt(o.fmt, x);
      FpMin, FpMax, FpEq, FpLt, FpLe: gen_cmp(o.fmt, x, y);
      FpCvtFI: x = gen_fp_for_int(o.fmt);
      default: ;
    endcase
    // Register values: NaN-boxed binary32 operands; the third operand is random junk outside
    // the FMA pipe, and so is the second for one-operand operations.
    o.a = to_reg(o.fmt, x);
    o.b = to_reg(o.fmt, y);
    o.c = (pipe == PipeFma) ? to_reg(o.fmt, z) : rand64();
    unique case (o.op)
      FpSqrt, FpClass, FpCvtFI, FpMvFX: o.b = rand64();
      FpCvtIF: begin
        o.a = gen_int(o.fmt);
        o.b = rand64();
      end
      FpMvXF: begin
        o.a = rand64();
        o.b = rand64();
      end
      FpCvtFF: begin
        src = (o.fmt == FmtSingle) ? FmtDouble : FmtSingle;
        o.a = to_reg(src, (src == FmtDouble) ? gen_d_for_s() : rand_fp(src));
        o.b = rand64();
      end
      default: ;
    endcase
    if (o.op == FpMvFX && pct() < 30) o.a = rand64();
    // Destination: FP register, or an integer register (x0 now and then).
    if (op_dest_fp(o.op)) o.rd_type = RegFp;
    else o.rd_type = (pct() < 10) ? RegNone : RegInt;
    return o;
  endfunction

endclass : elm_fpu_tb_gen
