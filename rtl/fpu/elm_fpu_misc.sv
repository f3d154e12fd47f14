// elm_fpu_misc: three-stage add/convert/compare pipe of the FPU, one operation per cycle.
//
// Function: FSGNJ/FSGNJN/FSGNJX, FMIN/FMAX, FEQ/FLT/FLE, FCLASS, FMV.X.W/D and FMV.W/D.X are
//   computed in M1 and carried through M2 and M3. FCVT from an integer: M1 selects and negates
//   the integer, M2 normalizes it (64-bit leading-zero count, shift), M3 rounds. FCVT to an
//   integer: M2 shifts the significand into a 64-bit integer with guard and sticky bits and
//   compares it with the saturation limit, M3 rounds, negates and saturates in one 64-bit add.
//   FCVT.S.D/FCVT.D.S: M1 rebiases the exponent, M2 denormalizes a tiny binary32 result, M3
//   rounds.
// Latency: valid_i in cycle t gives res_o in t + 2 (the caller registers it: port 1 in t + 3)
//   and wake_o in t + 1. m2_busy_o says the port-1 slot two cycles later is taken.
// Handshakes: none (one operation per cycle). Every stage applies br_update_i and flush_i.
module elm_fpu_misc
  import elm_pkg::*;
  import elm_fpu_pkg::*;
(
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic        clk_i,        // clock
    input  logic        rst_ni,       // asynchronous reset, active low
    // ---- Operation (M1) -------------------------------------------------------------------------
    input  logic        valid_i,      // a misc-pipe operation enters (not killed)
    input  fp_op_e      op_i,         // operation
    input  fp_fmt_e     fmt_i,        // format (FCVT.S.D/D.S: destination format)
    input  fp_int_fmt_e int_fmt_i,    // integer format of FCVT
    input  rm_e         rm_i,         // rounding mode
    input  flen_t       a_i,          // operand a (rs1: FP or integer register)
    input  flen_t       b_i,          // operand b (rs2)
    input  fp_tag_t     tag_i,        // destination, ROB entry, branch mask, illegal
    // ---- Kill -----------------------------------------------------------------------------------
    input  br_update_t  br_update_i,  // branch resolution
    input  logic        flush_i,      // drop every operation
    // ---- Wakeup, slot and result ----------------------------------------------------------------
    output wakeup_t     wake_o,       // result on port 1 two cycles later
    output logic        m2_busy_o,    // M2 holds an operation (port-1 slot in two cycles taken)
    output fpu_result_t res_o,        // M3 result (combinational; valid gated by kill)
    output br_mask_t    res_mask_o    // branch mask of res_o, updated for this cycle
);

  localparam int unsigned IntWidth = 64;
  localparam int unsigned CvtWidth = IntWidth + ManWidth;  // 117-bit FP-to-integer field
  localparam int unsigned LzWidth = $clog2(IntWidth + 1);

  // Result computed in M1 (moves, compares, sign injection, class, special conversions).
  typedef struct packed {
    logic    valid;
    flen_t   data;
    fflags_t fflags;
  } final_t;

  // ---------------------------------------------------------------------------------------------
  // M1
  // ---------------------------------------------------------------------------------------------
  fp_fmt_e      fmt_src;  // format of operand a
  fp_unpacked_t ua;
  fp_unpacked_t ub;

  assign fmt_src = (op_i == FpCvtFF) ? ((fmt_i == FmtDouble) ? FmtSingle : FmtDouble) : fmt_i;

  elm_fpu_unpack u_unpack_a (
      .data_i(a_i),
      .fmt_i (fmt_src),
      .op_o  (ua)
  );

  elm_fpu_unpack u_unpack_b (
      .data_i(b_i),
      .fmt_i (fmt_i),
      .op_o  (ub)
  );

  // Compare of two non-NaN operands: sign-magnitude order with +0 == -0.
  logic         both_zero;
  logic         a_lt_b;
  logic         a_eq_b;
  logic         a_lt_b_z;  // -0 is below +0 (FMIN/FMAX)
  logic         nan_any;
  logic         snan_any;
  xlen_t        mag_a;
  xlen_t        mag_b;

  // Magnitude compare by one prefix subtraction: mag_a - mag_b borrows when mag_a < mag_b.
  logic         mag_ge;  // mag_a >= mag_b
  logic         mag_eq;
  logic  [62:0] unused_cmp_sum0;
  logic  [62:0] unused_cmp_sum1;
  logic         unused_cmp_cout0;

  assign mag_a = (fmt_i == FmtDouble) ? {1'b0, ua.value[62:0]} : {33'h0, ua.value[30:0]};
  assign mag_b = (fmt_i == FmtDouble) ? {1'b0, ub.value[62:0]} : {33'h0, ub.value[30:0]};

  elm_fpu_add #(
      .Width(63)
  ) u_cmp (
      .a_i    (mag_a[62:0]),
      .b_i    (~mag_b[62:0]),
      .sum0_o (unused_cmp_sum0),
      .sum1_o (unused_cmp_sum1),
      .cout0_o(unused_cmp_cout0),
      .cout1_o(mag_ge)
  );

  always_comb begin : compare
    mag_eq    = (mag_a == mag_b);
    both_zero = ua.is_zero && ub.is_zero;
    if (ua.sign != ub.sign) a_lt_b = ua.sign && !both_zero;
    else if (!ua.sign) a_lt_b = !mag_ge;
    else a_lt_b = mag_ge && !mag_eq;
    a_eq_b   = both_zero || (ua.value == ub.value);
    a_lt_b_z = a_lt_b || (both_zero && ua.sign && !ub.sign);
    nan_any  = ua.is_nan || ub.is_nan;
    snan_any = ua.is_snan || ub.is_snan;
  end

  logic [9:0] fclass;

  always_comb begin : classify
    logic normal;
    normal    = !ua.is_zero && !ua.is_sub && !ua.is_inf && !ua.is_nan;
    fclass[0] = ua.sign && ua.is_inf;
    fclass[1] = ua.sign && normal;
    fclass[2] = ua.sign && ua.is_sub;
    fclass[3] = ua.sign && ua.is_zero;
    fclass[4] = !ua.sign && ua.is_zero;
    fclass[5] = !ua.sign && ua.is_sub;
    fclass[6] = !ua.sign && normal;
    fclass[7] = !ua.sign && ua.is_inf;
    fclass[8] = ua.is_snan;
    fclass[9] = ua.is_nan && !ua.is_snan;
  end

  // FCVT from an integer: operand and magnitude.
  logic  int_signed;
  xlen_t int_val;
  logic  int_neg;
  xlen_t int_mag;

  // Negation ~x + 1 by a prefix incrementer.
  xlen_t int_val_neg;
  xlen_t unused_neg_sum0;
  logic  unused_neg_cout0;
  logic  unused_neg_cout1;

  elm_fpu_add #(
      .Width(XLen)
  ) u_neg (
      .a_i    (~int_val),
      .b_i    ('0),
      .sum0_o (unused_neg_sum0),
      .sum1_o (int_val_neg),
      .cout0_o(unused_neg_cout0),
      .cout1_o(unused_neg_cout1)
  );

  assign int_signed = !int_fmt_i[0];
  assign int_val = int_fmt_i[1] ? a_i : (int_signed ? {{32{a_i[31]}}, a_i[31:0]} :
                                                     {32'h0, a_i[31:0]});

  always_comb begin : int_operand
    int_neg = int_signed && int_val[63];
    int_mag = int_neg ? int_val_neg : int_val;
  end

  final_t final_m1;

  always_comb begin : m1_results
    logic sgn;
    final_m1 = '0;
    unique case (op_i)
      FpSgnj, FpSgnjn, FpSgnjx: begin
        unique case (op_i)
          FpSgnj:  sgn = ub.sign;
          FpSgnjn: sgn = !ub.sign;
          default: sgn = ua.sign ^ ub.sign;
        endcase
        final_m1.valid = 1'b1;
        final_m1.data  = (fmt_i == FmtDouble) ? {sgn, ua.value[62:0]} :
                                                {32'hffff_ffff, sgn, ua.value[30:0]};
      end
      FpMin, FpMax: begin
        final_m1.valid          = 1'b1;
        final_m1.fflags[FlagNv] = snan_any;
        if (ua.is_nan && ub.is_nan) final_m1.data = canonical_nan(fmt_i);
        else if (ua.is_nan) final_m1.data = ub.value;
        else if (ub.is_nan) final_m1.data = ua.value;
        else if ((op_i == FpMin) == a_lt_b_z) final_m1.data = ua.value;
        else final_m1.data = ub.value;
      end
      FpEq: begin
        final_m1.valid          = 1'b1;
        final_m1.data           = {63'h0, !nan_any && a_eq_b};
        final_m1.fflags[FlagNv] = snan_any;
      end
      FpLt: begin
        final_m1.valid          = 1'b1;
        final_m1.data           = {63'h0, !nan_any && a_lt_b};
        final_m1.fflags[FlagNv] = nan_any;
      end
      FpLe: begin
        final_m1.valid          = 1'b1;
        final_m1.data           = {63'h0, !nan_any && (a_lt_b || a_eq_b)};
        final_m1.fflags[FlagNv] = nan_any;
      end
      FpClass: begin
        final_m1.valid = 1'b1;
        final_m1.data  = {54'h0, fclass};
      end
      FpMvFX: begin
        final_m1.valid = 1'b1;
        final_m1.data  = (fmt_i == FmtDouble) ? a_i : {{32{a_i[31]}}, a_i[31:0]};
      end
      FpMvXF: begin
        final_m1.valid = 1'b1;
        final_m1.data  = (fmt_i == FmtDouble) ? a_i : {32'hffff_ffff, a_i[31:0]};
      end
      FpCvtFF: begin
        // NaN, infinity and zero convert without rounding.
        if (ua.is_nan) begin
          final_m1.valid          = 1'b1;
          final_m1.data           = canonical_nan(fmt_i);
          final_m1.fflags[FlagNv] = ua.is_snan;
        end else if (ua.is_inf) begin
          final_m1.valid = 1'b1;
          final_m1.data  = signed_inf(fmt_i, ua.sign);
        end else if (ua.is_zero) begin
          final_m1.valid = 1'b1;
          final_m1.data  = signed_zero(fmt_i, ua.sign);
        end
      end
      FpCvtIF: begin
        if (int_val == '0) begin
          final_m1.valid = 1'b1;
          final_m1.data  = signed_zero(fmt_i, 1'b0);
        end
      end
      default: ;
    endcase
  end

  // FCVT.S.D / FCVT.D.S: exponent rebiased to the destination format.
  fp_exp_t exp_dst;
  assign exp_dst = ua.exp + ((fmt_i == FmtDouble) ? BiasD : BiasS);

  // Unpacked fields the misc pipe does not read (b is only compared and sign-injected).
  logic unused_unpack;
  assign unused_unpack = ^{ub.is_sub, ub.is_inf, ub.exp, ub.man, unused_cmp_sum0, unused_cmp_sum1,
                          unused_cmp_cout0, unused_neg_sum0, unused_neg_cout0, unused_neg_cout1};

  // ---------------------------------------------------------------------------------------------
  // M1 -> M2 register
  // ---------------------------------------------------------------------------------------------
  logic        m2_valid_q;
  fp_tag_t     m2_tag_q;
  fp_op_e      m2_op_q;
  fp_fmt_e     m2_fmt_q;
  fp_int_fmt_e m2_int_fmt_q;
  rm_e         m2_rm_q;
  final_t      m2_final_q;
  logic        m2_sign_q;  // sign of the FP operand or of the integer
  fp_exp_t     m2_exp_q;  // FP operand exponent (FCVT.S.D/D.S: rebiased)
  fp_man_t     m2_man_q;  // FP operand significand
  logic        m2_nan_q;  // FP operand is a NaN
  logic        m2_inf_q;  // FP operand is an infinity
  xlen_t       m2_int_q;  // integer magnitude (FCVT from an integer)

  logic        m2_valid_d;
  fp_tag_t     m2_tag_d;

  always_comb begin : m2_next
    m2_valid_d       = valid_i && !flush_i && !br_killed(tag_i.br_mask, br_update_i);
    m2_tag_d         = tag_i;
    m2_tag_d.br_mask = br_mask_update(tag_i.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : m2_ctrl_reg
    if (!rst_ni) m2_valid_q <= 1'b0;
    else m2_valid_q <= m2_valid_d;
  end

  always_ff @(posedge clk_i) begin : m2_data_reg
    if (m2_valid_d) begin
      m2_tag_q     <= m2_tag_d;
      m2_op_q      <= op_i;
      m2_fmt_q     <= fmt_i;
      m2_int_fmt_q <= int_fmt_i;
      m2_rm_q      <= rm_i;
      m2_final_q   <= final_m1;
      m2_sign_q    <= (op_i == FpCvtIF) ? int_neg : ua.sign;
      m2_exp_q     <= (op_i == FpCvtFF) ? exp_dst : ua.exp;
      m2_man_q     <= ua.man;
      m2_nan_q     <= ua.is_nan;
      m2_inf_q     <= ua.is_inf;
      m2_int_q     <= int_mag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // M2
  // ---------------------------------------------------------------------------------------------
  // FCVT from an integer: normalize.
  logic    [ LzWidth-1:0] int_lz;
  logic                   int_zero;
  logic    [RndWidth-1:0] int_norm;
  fp_exp_t                int_exp;

  elm_fpu_lzc #(
      .Width(IntWidth)
  ) u_int_lzc (
      .in_i  (m2_int_q),
      .cnt_o (int_lz),
      .zero_o(int_zero)
  );

  // A zero integer has its result in M1 already.
  logic unused_int_zero;
  assign unused_int_zero = int_zero;

  always_comb begin : int_normalize
    int_norm = m2_int_q << int_lz;
    int_exp  = ((m2_fmt_q == FmtDouble) ? BiasD : BiasS) + fp_exp_t'(63) - fp_exp_t'(int_lz);
  end

  // FCVT.S.D: denormalize a tiny binary32 result; FCVT.D.S is exact.
  logic       [RndWidth-1:0] ff_man;
  logic                      ff_sticky;
  fp_exp_t                   ff_exp;
  fp_denorm_e                ff_denorm;

  always_comb begin : ff_denormalize
    logic    [2*RndWidth-1:0] field;
    fp_exp_t                  rs;
    rs        = fp_exp_t'(1) - m2_exp_q;
    ff_man    = {m2_man_q, 11'h0};
    ff_sticky = 1'b0;
    ff_exp    = m2_exp_q;
    ff_denorm = DenormNone;
    field     = '0;
    if (m2_exp_q < fp_exp_t'(1)) begin
      field     = {m2_man_q, 11'h0, 64'h0} >> ((rs > fp_exp_t'(127)) ? 7'd127 : 7'(rs));
      ff_man    = field[2*RndWidth-1-:RndWidth];
      ff_sticky = |field[RndWidth-1:0];
      ff_exp    = fp_exp_t'(1);
      ff_denorm = (rs == fp_exp_t'(1)) ? DenormOne : DenormMore;
    end
  end

  // FCVT to an integer: integer part, guard, sticky and range compare of the unrounded value.
  logic [IntWidth-1:0] fi_int;
  logic                fi_guard;
  logic                fi_sticky;
  logic                fi_big;  // magnitude at least 2^64, or infinity
  logic                fi_gt;  // integer part above the limit
  logic                fi_eq;  // integer part equal to the limit

  always_comb begin : fi_shift
    logic [CvtWidth-1:0] field;
    logic [IntWidth-1:0] limit;
    field     = '0;
    fi_int    = '0;
    fi_guard  = 1'b0;
    fi_sticky = 1'b0;
    fi_big    = m2_inf_q || (m2_exp_q > fp_exp_t'(63));
    if (m2_exp_q >= fp_exp_t'(0)) begin
      field     = {{IntWidth{1'b0}}, m2_man_q} << m2_exp_q[5:0];
      fi_int    = field[CvtWidth-2-:IntWidth];
      fi_guard  = field[ManWidth-2];
      fi_sticky = |field[ManWidth-3:0];
    end else if (m2_exp_q == -fp_exp_t'(1)) begin
      fi_guard  = 1'b1;
      fi_sticky = |m2_man_q[ManWidth-2:0];
    end else begin
      fi_sticky = |m2_man_q;
    end
    unique case (m2_int_fmt_q)
      IntFmtW:  limit = m2_sign_q ? 64'h8000_0000 : 64'h7fff_ffff;
      IntFmtWu: limit = m2_sign_q ? 64'h0 : 64'hffff_ffff;
      IntFmtL:  limit = m2_sign_q ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
      default:  limit = m2_sign_q ? 64'h0 : 64'hffff_ffff_ffff_ffff;
    endcase
    fi_gt = (fi_int > limit);
    fi_eq = (fi_int == limit);
  end

  // ---------------------------------------------------------------------------------------------
  // M2 -> M3 register
  // ---------------------------------------------------------------------------------------------
  logic                       m3_valid_q;
  fp_tag_t                    m3_tag_q;
  fp_op_e                     m3_op_q;
  fp_fmt_e                    m3_fmt_q;
  fp_int_fmt_e                m3_int_fmt_q;
  rm_e                        m3_rm_q;
  final_t                     m3_final_q;
  logic                       m3_sign_q;
  logic                       m3_nan_q;
  // Rounding input (FCVT to FP).
  logic        [RndWidth-1:0] m3_man_q;
  logic                       m3_sticky_q;
  fp_exp_t                    m3_exp_q;
  fp_denorm_e                 m3_denorm_q;
  // FCVT to an integer.
  logic        [IntWidth-1:0] m3_int_q;
  logic                       m3_guard_q;
  logic                       m3_big_q;
  logic                       m3_gt_q;
  logic                       m3_eq_q;

  logic                       m3_valid_d;
  fp_tag_t                    m3_tag_d;

  always_comb begin : m3_next
    m3_valid_d       = m2_valid_q && !flush_i && !br_killed(m2_tag_q.br_mask, br_update_i);
    m3_tag_d         = m2_tag_q;
    m3_tag_d.br_mask = br_mask_update(m2_tag_q.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : m3_ctrl_reg
    if (!rst_ni) m3_valid_q <= 1'b0;
    else m3_valid_q <= m3_valid_d;
  end

  always_ff @(posedge clk_i) begin : m3_data_reg
    if (m3_valid_d) begin
      m3_tag_q     <= m3_tag_d;
      m3_op_q      <= m2_op_q;
      m3_fmt_q     <= m2_fmt_q;
      m3_int_fmt_q <= m2_int_fmt_q;
      m3_rm_q      <= m2_rm_q;
      m3_final_q   <= m2_final_q;
      m3_sign_q    <= m2_sign_q;
      m3_nan_q     <= m2_nan_q;
      m3_man_q     <= (m2_op_q == FpCvtIF) ? int_norm : ff_man;
      m3_exp_q     <= (m2_op_q == FpCvtIF) ? int_exp : ff_exp;
      m3_denorm_q  <= (m2_op_q == FpCvtIF) ? DenormNone : ff_denorm;
      m3_int_q     <= fi_int;
      m3_guard_q   <= fi_guard;
      m3_sticky_q  <= (m2_op_q == FpCvtIF) ? 1'b0 : ((m2_op_q == FpCvtFI) ? fi_sticky : ff_sticky);
      m3_big_q     <= fi_big;
      m3_gt_q      <= fi_gt;
      m3_eq_q      <= fi_eq;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // M3
  // ---------------------------------------------------------------------------------------------
  flen_t   rnd_data;
  fflags_t rnd_flags;

  elm_fpu_round u_round (
      .fmt_i   (m3_fmt_q),
      .rm_i    (m3_rm_q),
      .sign_i  (m3_sign_q),
      .exp_i   (m3_exp_q),
      .man_i   (m3_man_q),
      .sticky_i(m3_sticky_q),
      .denorm_i(m3_denorm_q),
      .data_o  (rnd_data),
      .fflags_o(rnd_flags)
  );

  // FCVT to an integer: round, negate and saturate.
  xlen_t fi_data;
  fflags_t fi_flags;

  xlen_t fi_sum0;  // x
  xlen_t fi_sum1;  // x + 1
  logic unused_fi_cout0;
  logic unused_fi_cout1;

  elm_fpu_add #(
      .Width(XLen)
  ) u_fi_add (
      .a_i    (m3_sign_q ? ~m3_int_q : m3_int_q),
      .b_i    ('0),
      .sum0_o (fi_sum0),
      .sum1_o (fi_sum1),
      .cout0_o(unused_fi_cout0),
      .cout1_o(unused_fi_cout1)
  );

  logic unused_fi_cout;
  assign unused_fi_cout = unused_fi_cout0 ^ unused_fi_cout1;

  always_comb begin : fi_round
    logic  inc;
    logic  ovf;
    xlen_t val;
    xlen_t pos_max;
    xlen_t neg_min;
    inc = round_up(m3_rm_q, m3_sign_q, m3_int_q[0], m3_guard_q, m3_sticky_q);
    ovf = m3_big_q || m3_gt_q || (m3_eq_q && inc);
    // Negative: -(x + inc) = ~x + !inc; one compound add of the possibly inverted integer.
    val = (m3_sign_q ? !inc : inc) ? fi_sum1 : fi_sum0;
    unique case (m3_int_fmt_q)
      IntFmtW: begin
        pos_max = 64'h0000_0000_7fff_ffff;
        neg_min = 64'hffff_ffff_8000_0000;
      end
      IntFmtWu: begin
        pos_max = 64'hffff_ffff_ffff_ffff;
        neg_min = 64'h0;
      end
      IntFmtL: begin
        pos_max = 64'h7fff_ffff_ffff_ffff;
        neg_min = 64'h8000_0000_0000_0000;
      end
      default: begin
        pos_max = 64'hffff_ffff_ffff_ffff;
        neg_min = 64'h0;
      end
    endcase
    fi_flags = '0;
    if (m3_nan_q) begin
      fi_data          = pos_max;
      fi_flags[FlagNv] = 1'b1;
    end else if (ovf) begin
      fi_data          = m3_sign_q ? neg_min : pos_max;
      fi_flags[FlagNv] = 1'b1;
    end else begin
      fi_data          = m3_int_fmt_q[1] ? val : {{32{val[31]}}, val[31:0]};
      fi_flags[FlagNx] = m3_guard_q || m3_sticky_q;
    end
  end

  always_comb begin : result
    res_o          = '0;
    res_o.valid    = m3_valid_q && !flush_i && !br_killed(m3_tag_q.br_mask, br_update_i);
    res_o.fp       = m3_tag_q.fp;
    res_o.rd_valid = m3_tag_q.rd_valid;
    res_o.pdst     = m3_tag_q.pdst;
    res_o.rob_idx  = m3_tag_q.rob_idx;
    res_o.illegal  = m3_tag_q.illegal;
    if (m3_tag_q.illegal) begin
      res_o.data   = '0;
      res_o.fflags = '0;
    end else if (m3_final_q.valid) begin
      res_o.data   = m3_final_q.data;
      res_o.fflags = m3_final_q.fflags;
    end else if (m3_op_q == FpCvtFI) begin
      res_o.data   = fi_data;
      res_o.fflags = fi_flags;
    end else begin
      res_o.data   = rnd_data;
      res_o.fflags = rnd_flags;
    end
    res_mask_o = br_mask_update(m3_tag_q.br_mask, br_update_i);
  end

  always_comb begin : wakeup
    wake_o = '0;
    wake_o.valid = m2_valid_q && m2_tag_q.rd_valid && !flush_i &&
        !br_killed(m2_tag_q.br_mask, br_update_i);
    wake_o.fp = m2_tag_q.fp;
    wake_o.pdst = m2_tag_q.pdst;
    m2_busy_o = m2_valid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> op_pipe(op_i) == PipeMisc)
  else $error("elm_fpu_misc: operation of another pipe");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(res_o.valid))
  else $error("elm_fpu_misc: result valid unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_fpu_misc
