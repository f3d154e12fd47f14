// elm_fpu_fma: four-stage fused multiply-add pipe (FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB,
// FMUL), binary32 and binary64, one operation per cycle.
//
// Function: F1 unpacks a, b, c (FADD/FSUB: b = 1.0; FMUL: no addend), resolves the special
//   operands and computes the exponents and the addend shift. F2 reduces the 53 x 53 partial
//   products to two rows and aligns the addend into a 163-bit window (addend shifted right
//   from the top, product in bits 105:0), one 3:2 level adds it. F3 adds (S + C and S + C + 1,
//   so the magnitude of a negative difference is ~(S + C)), counts leading zeros and limits the
//   normalization shift by the exponent range. F4 shifts, rounds once and packs.
// Latency: valid_i in cycle t gives res_o in t + 4, wake_early_o in t + 1 and wake_o in t + 2.
// Handshakes: none (one operation per cycle is always accepted). Every stage applies
//   br_update_i and flush_i; res_o and wake_o are also gated by the kill of their cycle.
module elm_fpu_fma
  import elm_pkg::*;
  import elm_fpu_pkg::*;
(
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic        clk_i,         // clock
    input  logic        rst_ni,        // asynchronous reset, active low
    // ---- Operation (F1) -------------------------------------------------------------------------
    input  logic        valid_i,       // an FMA-pipe operation enters (not killed, mask updated)
    input  fp_op_e      op_i,          // operation
    input  fp_fmt_e     fmt_i,         // format
    input  rm_e         rm_i,          // rounding mode
    input  flen_t       a_i,           // operand a (rs1)
    input  flen_t       b_i,           // operand b (rs2)
    input  flen_t       c_i,           // operand c (rs3)
    input  fp_tag_t     tag_i,         // destination, ROB entry, branch mask, illegal
    // ---- Kill -----------------------------------------------------------------------------------
    input  br_update_t  br_update_i,   // branch resolution
    input  logic        flush_i,       // drop every operation
    // ---- Wakeup and result ----------------------------------------------------------------------
    output wakeup_t     wake_early_o,  // result on res_o three cycles later (FMA bypass)
    output wakeup_t     wake_o,        // result on res_o two cycles later
    output fpu_result_t res_o          // result (registered)
);

  localparam int unsigned ProdWidth = 2 * ManWidth;  // 106-bit product
  localparam int unsigned WinWidth = 3 * ManWidth + 4;  // 163-bit window
  localparam int unsigned SumWidth = WinWidth + 1;  // 164 bits: window and sign
  localparam int unsigned AlignWidth = WinWidth + ManWidth;  // 216-bit addend shift field
  localparam int unsigned ShWidth = 8;  // addend shift amount (0..216)
  localparam int unsigned LzWidth = $clog2(WinWidth + 1);  // 8 bits
  localparam int unsigned ProdTop = 58;  // window bit 162 is 58 positions above product bit 104

  typedef logic [ShWidth-1:0] sh_t;

  // Special result decided in F1 (NaN, infinity, zero product) and carried to F4.
  typedef struct packed {
    logic    valid;   // the result is data, not the rounded sum
    flen_t   data;
    fflags_t fflags;
  } special_t;

  // ---------------------------------------------------------------------------------------------
  // F1: unpack, specials, exponents
  // ---------------------------------------------------------------------------------------------
  fp_unpacked_t ua;
  fp_unpacked_t ub_reg;
  fp_unpacked_t uc_reg;
  fp_unpacked_t ub;
  fp_unpacked_t uc;

  elm_fpu_unpack u_unpack_a (
      .data_i(a_i),
      .fmt_i (fmt_i),
      .op_o  (ua)
  );

  elm_fpu_unpack u_unpack_b (
      .data_i(b_i),
      .fmt_i (fmt_i),
      .op_o  (ub_reg)
  );

  elm_fpu_unpack u_unpack_c (
      .data_i(c_i),
      .fmt_i (fmt_i),
      .op_o  (uc_reg)
  );

  logic neg_prod;  // FNMSUB, FNMADD: negate the product
  logic neg_add;  // FMSUB, FNMADD, FSUB: negate the addend
  logic no_add;  // FMUL: no addend

  // Operand routing: FADD/FSUB compute a * 1.0 +- b, so the addend is rs2 there.
  always_comb begin : route_operands
    neg_prod = 1'b0;
    neg_add  = 1'b0;
    no_add   = 1'b0;
    ub       = ub_reg;
    uc       = uc_reg;
    unique case (op_i)
      FpMadd:  ;
      FpMsub:  neg_add = 1'b1;
      FpNmsub: neg_prod = 1'b1;
      FpNmadd: begin
        neg_prod = 1'b1;
        neg_add  = 1'b1;
      end
      FpAdd, FpSub: begin
        neg_add = (op_i == FpSub);
        ub      = '0;
        ub.exp  = '0;
        ub.man  = {1'b1, 52'h0};
        uc      = ub_reg;
      end
      FpMul: begin
        no_add = 1'b1;
        uc     = '0;
      end
      default: ;
    endcase
  end

  logic     sign_p;  // sign of the product
  logic     sign_c;  // sign of the addend as added
  logic     c_zero;  // the addend is zero or absent
  logic     eff_sub;  // effective subtraction
  fp_exp_t  exp_pw;  // exponent of window bit 162 for the product: ea + eb + 58
  special_t special;
  fp_man_t  c_man;

  always_comb begin : exponents
    sign_p  = ua.sign ^ ub.sign ^ neg_prod;
    c_zero  = no_add || uc.is_zero;
    sign_c  = no_add ? sign_p : (uc.sign ^ neg_add);
    eff_sub = !c_zero && (sign_p != sign_c);
    c_man   = c_zero ? '0 : uc.man;
    exp_pw  = ua.exp + ub.exp + fp_exp_t'(ProdTop);
  end

  // Special operands, in the priority order of the RISC-V specialization of IEEE 754.
  always_comb begin : specials
    logic snan_any;
    logic inf_zero;
    logic c_nan;
    logic c_inf;
    logic p_inf;
    logic p_zero;
    snan_any = ua.is_snan || ub.is_snan || (!no_add && uc.is_snan);
    inf_zero = (ua.is_inf && ub.is_zero) || (ua.is_zero && ub.is_inf);
    c_nan    = !no_add && uc.is_nan;
    c_inf    = !no_add && uc.is_inf;
    p_inf    = ua.is_inf || ub.is_inf;
    p_zero   = ua.is_zero || ub.is_zero;
    special  = '0;
    if (ua.is_nan || ub.is_nan) begin
      special.valid          = 1'b1;
      special.data           = canonical_nan(fmt_i);
      special.fflags[FlagNv] = snan_any;
    end else if (inf_zero) begin
      special.valid          = 1'b1;
      special.data           = canonical_nan(fmt_i);
      special.fflags[FlagNv] = 1'b1;
    end else if (c_nan) begin
      special.valid          = 1'b1;
      special.data           = canonical_nan(fmt_i);
      special.fflags[FlagNv] = snan_any;
    end else if (p_inf && c_inf && (sign_p != sign_c)) begin
      special.valid          = 1'b1;
      special.data           = canonical_nan(fmt_i);
      special.fflags[FlagNv] = 1'b1;
    end else if (p_inf) begin
      special.valid = 1'b1;
      special.data  = signed_inf(fmt_i, sign_p);
    end else if (c_inf) begin
      special.valid = 1'b1;
      special.data  = signed_inf(fmt_i, sign_c);
    end else if (p_zero && !c_zero) begin
      // The product is exactly zero: the result is the addend itself (exact).
      special.valid = 1'b1;
      special.data  = (fmt_i == FmtDouble) ? {sign_c, uc.value[62:0]} :
                                             {32'hffff_ffff, sign_c, uc.value[30:0]};
    end else if (p_zero) begin
      // Zero plus zero: the common sign, else +0 (-0 when rounding down).
      special.valid = 1'b1;
      special.data  = signed_zero(fmt_i, (sign_p == sign_c) ? sign_p : (rm_i == RmRdn));
    end
  end

  // Unpacked fields the FMA does not read (values, subnormal flags; b's NaN-box value).
  logic unused_unpack;
  assign unused_unpack = ^{ua.value, ua.is_sub, ub.value, ub.is_sub, uc.is_sub};

  // ---------------------------------------------------------------------------------------------
  // F1 -> F2 register
  // ---------------------------------------------------------------------------------------------
  logic     f2_valid_q;
  fp_tag_t  f2_tag_q;
  fp_fmt_e  f2_fmt_q;
  rm_e      f2_rm_q;
  special_t f2_special_q;
  fp_man_t  f2_a_man_q;
  fp_man_t  f2_b_man_q;
  fp_man_t  f2_c_man_q;
  logic     f2_c_zero_q;
  logic     f2_sub_q;
  logic     f2_sign_p_q;
  fp_exp_t  f2_exp_pw_q;
  fp_exp_t  f2_exp_c_q;

  logic     f2_valid_d;
  fp_tag_t  f2_tag_d;

  always_comb begin : f2_next
    f2_valid_d       = valid_i && !flush_i && !br_killed(tag_i.br_mask, br_update_i);
    f2_tag_d         = tag_i;
    f2_tag_d.br_mask = br_mask_update(tag_i.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : f2_ctrl_reg
    if (!rst_ni) f2_valid_q <= 1'b0;
    else f2_valid_q <= f2_valid_d;
  end

  always_ff @(posedge clk_i) begin : f2_data_reg
    if (f2_valid_d) begin
      f2_tag_q     <= f2_tag_d;
      f2_fmt_q     <= fmt_i;
      f2_rm_q      <= rm_i;
      f2_special_q <= special;
      f2_a_man_q   <= ua.man;
      f2_b_man_q   <= ub.man;
      f2_c_man_q   <= c_man;
      f2_c_zero_q  <= c_zero;
      f2_sub_q     <= eff_sub;
      f2_sign_p_q  <= sign_p;
      f2_exp_pw_q  <= exp_pw;
      f2_exp_c_q   <= uc.exp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F2: partial products, carry-save tree, addend alignment
  // ---------------------------------------------------------------------------------------------
  logic [ ManWidth-1:0][ProdWidth-1:0] pp;
  logic [ProdWidth-1:0]                prod_sum;
  logic [ProdWidth-1:0]                prod_carry;

  always_comb begin : partial_products
    for (int unsigned j = 0; j < ManWidth; j++) begin
      pp[j] = ({{ManWidth{1'b0}}, f2_a_man_q} & {ProdWidth{f2_b_man_q[j]}}) << j;
    end
  end

  elm_fpu_csa_tree #(
      .NumRows(ManWidth),
      .Width  (ProdWidth)
  ) u_prod_tree (
      .rows_i (pp),
      .sum_o  (prod_sum),
      .carry_o(prod_carry)
  );

  logic    [AlignWidth-1:0] align_field;
  logic    [  WinWidth-1:0] addend_win;
  logic                     sticky_c;  // addend bits below the window
  logic    [  SumWidth-1:0] addend_row;

  fp_exp_t                  exp_win;  // exponent of window bit 162: max(ea + eb + 58, ec)
  sh_t                      sh;  // addend right shift, clamped to the field width

  // One subtraction gives both the window exponent and the shift.
  always_comb begin : shift_select
    fp_exp_t sh_full;
    sh_full = f2_exp_pw_q - f2_exp_c_q;
    if (f2_c_zero_q) begin
      exp_win = f2_exp_pw_q;
      sh      = sh_t'(AlignWidth);
    end else if (sh_full < 0) begin
      exp_win = f2_exp_c_q;
      sh      = '0;
    end else begin
      exp_win = f2_exp_pw_q;
      sh      = (sh_full > fp_exp_t'(AlignWidth)) ? sh_t'(AlignWidth) : sh_t'(sh_full);
    end
  end

  always_comb begin : align_addend
    align_field = {f2_c_man_q, {WinWidth{1'b0}}} >> sh;
    addend_win  = align_field[AlignWidth-1-:WinWidth];
    if (sh >= sh_t'(AlignWidth)) sticky_c = |f2_c_man_q;
    else sticky_c = |align_field[ManWidth-1:0];
    addend_row = f2_sub_q ? ~{1'b0, addend_win} : {1'b0, addend_win};
  end

  // ---------------------------------------------------------------------------------------------
  // F2 -> F3 register
  // ---------------------------------------------------------------------------------------------
  logic                     f3_valid_q;
  fp_tag_t                  f3_tag_q;
  fp_fmt_e                  f3_fmt_q;
  rm_e                      f3_rm_q;
  special_t                 f3_special_q;
  logic     [ProdWidth-1:0] f3_prod_sum_q;
  logic     [ProdWidth-1:0] f3_prod_carry_q;
  logic     [ SumWidth-1:0] f3_addend_q;
  logic                     f3_sub_q;
  logic                     f3_cin_q;  // add one (subtraction with no addend bit below the window)
  logic                     f3_sticky_q;
  logic                     f3_sign_p_q;
  fp_exp_t                  f3_exp_win_q;

  logic                     f3_valid_d;
  fp_tag_t                  f3_tag_d;

  always_comb begin : f3_next
    f3_valid_d       = f2_valid_q && !flush_i && !br_killed(f2_tag_q.br_mask, br_update_i);
    f3_tag_d         = f2_tag_q;
    f3_tag_d.br_mask = br_mask_update(f2_tag_q.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : f3_ctrl_reg
    if (!rst_ni) f3_valid_q <= 1'b0;
    else f3_valid_q <= f3_valid_d;
  end

  always_ff @(posedge clk_i) begin : f3_data_reg
    if (f3_valid_d) begin
      f3_tag_q        <= f3_tag_d;
      f3_fmt_q        <= f2_fmt_q;
      f3_rm_q         <= f2_rm_q;
      f3_special_q    <= f2_special_q;
      f3_prod_sum_q   <= prod_sum;
      f3_prod_carry_q <= prod_carry;
      f3_addend_q     <= addend_row;
      f3_sub_q        <= f2_sub_q;
      f3_cin_q        <= f2_sub_q && !sticky_c;
      f3_sticky_q     <= sticky_c;
      f3_sign_p_q     <= f2_sign_p_q;
      f3_exp_win_q    <= exp_win;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F3: carry-propagate add, magnitude, leading zeros, shift amount
  // ---------------------------------------------------------------------------------------------
  logic [SumWidth-1:0] sum_row;
  logic [SumWidth-1:0] carry_row;
  logic                add_cout0;
  logic                add_cout1;
  logic [SumWidth-1:0] sum0;  // S + C
  logic [SumWidth-1:0] sum1;  // S + C + 1
  logic [WinWidth-1:0] mag;  // magnitude of the exact sum
  logic                neg;  // the difference is negative: the addend was larger
  logic [ LzWidth-1:0] lz;
  logic                mag_zero;

  // One 3:2 level adds the addend row to the product rows.
  always_comb begin : add_addend_row
    logic [SumWidth-1:0] x;
    logic [SumWidth-1:0] y;
    logic [SumWidth-1:0] z;
    logic [SumWidth-2:0] maj;  // the carry out of bit 163 is dropped (arithmetic modulo 2^164)
    x = {{(SumWidth - ProdWidth) {1'b0}}, f3_prod_sum_q};
    y = {{(SumWidth - ProdWidth) {1'b0}}, f3_prod_carry_q};
    z = f3_addend_q;
    maj       = (x[SumWidth-2:0] & y[SumWidth-2:0]) | (x[SumWidth-2:0] & z[SumWidth-2:0]) |
                (y[SumWidth-2:0] & z[SumWidth-2:0]);
    sum_row = x ^ y ^ z;
    carry_row = {maj, 1'b0};
  end

  elm_fpu_add #(
      .Width(SumWidth)
  ) u_add (
      .a_i    (sum_row),
      .b_i    (carry_row),
      .sum0_o (sum0),
      .sum1_o (sum1),
      .cout0_o(add_cout0),
      .cout1_o(add_cout1)
  );

  // Carries out of bit 163 are outside the modulo-2^164 arithmetic of the window.
  logic unused_cout;
  assign unused_cout = add_cout0 ^ add_cout1;

  always_comb begin : carry_propagate
    neg = f3_cin_q && sum1[SumWidth-1];
    if (!f3_cin_q) mag = sum0[WinWidth-1:0];
    else if (neg) mag = ~sum0[WinWidth-1:0];
    else mag = sum1[WinWidth-1:0];
  end

  // Bit 163 of S + C is the sign of a difference; an effective addition never sets it
  // (assertion below), so only the S + C + 1 copy is read for the sign.
  logic unused_sum0_msb;
  assign unused_sum0_msb = sum0[SumWidth-1];

  elm_fpu_lzc #(
      .Width(WinWidth)
  ) u_lzc (
      .in_i  (mag),
      .cnt_o (lz),
      .zero_o(mag_zero)
  );

  fp_exp_t limit;  // largest left shift that keeps the exponent at or above the minimum
  fp_exp_t exp_top;  // biased exponent of window bit 162
  logic    sign_r;  // sign of the result
  logic    zero_sign;  // sign of an exact zero result

  // In parallel with the addition: the exponent terms of the normalization in F4.
  always_comb begin : exponent_terms
    limit     = f3_exp_win_q - ((f3_fmt_q == FmtDouble) ? EminD : EminS);
    exp_top   = f3_exp_win_q + ((f3_fmt_q == FmtDouble) ? BiasD : BiasS);
    sign_r    = f3_sign_p_q ^ neg;
    zero_sign = f3_sub_q ? (f3_rm_q == RmRdn) : f3_sign_p_q;
  end

  // ---------------------------------------------------------------------------------------------
  // F3 -> F4 register
  // ---------------------------------------------------------------------------------------------
  logic                    f4_valid_q;
  fp_tag_t                 f4_tag_q;
  fp_fmt_e                 f4_fmt_q;
  rm_e                     f4_rm_q;
  special_t                f4_special_q;
  logic     [WinWidth-1:0] f4_mag_q;
  logic                    f4_zero_q;
  logic     [ LzWidth-1:0] f4_lz_q;
  fp_exp_t                 f4_limit_q;
  fp_exp_t                 f4_exp_top_q;
  logic                    f4_sign_q;
  logic                    f4_zero_sign_q;
  logic                    f4_sticky_q;

  logic                    f4_valid_d;
  fp_tag_t                 f4_tag_d;

  always_comb begin : f4_next
    f4_valid_d       = f3_valid_q && !flush_i && !br_killed(f3_tag_q.br_mask, br_update_i);
    f4_tag_d         = f3_tag_q;
    f4_tag_d.br_mask = br_mask_update(f3_tag_q.br_mask, br_update_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : f4_ctrl_reg
    if (!rst_ni) f4_valid_q <= 1'b0;
    else f4_valid_q <= f4_valid_d;
  end

  always_ff @(posedge clk_i) begin : f4_data_reg
    if (f4_valid_d) begin
      f4_tag_q       <= f4_tag_d;
      f4_fmt_q       <= f3_fmt_q;
      f4_rm_q        <= f3_rm_q;
      f4_special_q   <= f3_special_q;
      f4_mag_q       <= mag;
      f4_zero_q      <= mag_zero;
      f4_lz_q        <= lz;
      f4_limit_q     <= limit;
      f4_exp_top_q   <= exp_top;
      f4_sign_q      <= sign_r;
      f4_zero_sign_q <= zero_sign;
      f4_sticky_q    <= f3_sticky_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F4: normalize, round, pack
  // ---------------------------------------------------------------------------------------------
  logic       [  WinWidth-1:0] norm;
  logic                        sticky_r;  // bits lost by a right shift
  logic       [2*WinWidth-1:0] rfield;
  flen_t                       rnd_data;
  fflags_t                     rnd_flags;

  logic                        rshift;  // the window lies below the smallest exponent: shift right
  logic       [           7:0] shamt;  // normalization shift (left, or right when rshift)
  fp_exp_t                     exp_q;  // biased exponent of the normalized window bit 162
  fp_denorm_e                  denorm;

  always_comb begin : shift_amount
    rshift = 1'b0;
    denorm = DenormNone;
    exp_q  = fp_exp_t'(1);
    if (f4_limit_q < 0) begin
      // The leading bit lies below the smallest exponent by -limit + lz positions.
      rshift = 1'b1;
      denorm = ((f4_limit_q == -fp_exp_t'(1)) && (f4_lz_q == '0)) ? DenormOne : DenormMore;
      shamt  = (-f4_limit_q > fp_exp_t'(255)) ? 8'd255 : 8'(-f4_limit_q);
    end else if (fp_exp_t'(f4_lz_q) <= f4_limit_q) begin
      shamt = 8'(f4_lz_q);
      exp_q = f4_exp_top_q - fp_exp_t'(f4_lz_q);
    end else begin
      shamt  = 8'(f4_limit_q);
      denorm = (fp_exp_t'(f4_lz_q) - f4_limit_q == fp_exp_t'(1)) ? DenormOne : DenormMore;
    end
  end

  always_comb begin : normalize
    rfield = {f4_mag_q, {WinWidth{1'b0}}} >> shamt;
    if (rshift) begin
      norm     = rfield[2*WinWidth-1-:WinWidth];
      sticky_r = |rfield[WinWidth-1:0];
    end else begin
      norm     = f4_mag_q << shamt;
      sticky_r = 1'b0;
    end
  end

  elm_fpu_round u_round (
      .fmt_i   (f4_fmt_q),
      .rm_i    (f4_rm_q),
      .sign_i  (f4_sign_q),
      .exp_i   (exp_q),
      .man_i   (norm[WinWidth-1-:RndWidth]),
      .sticky_i((|norm[WinWidth-RndWidth-1:0]) || sticky_r || f4_sticky_q),
      .denorm_i(denorm),
      .data_o  (rnd_data),
      .fflags_o(rnd_flags)
  );

  fpu_result_t res_d;
  logic        res_valid_d;
  logic        res_valid_q;
  fpu_result_t res_q;  // valid bit unused: res_valid_q is the reset copy
  br_mask_t    res_mask_q;

  always_comb begin : result
    res_valid_d    = f4_valid_q && !flush_i && !br_killed(f4_tag_q.br_mask, br_update_i);
    res_d          = '0;
    res_d.valid    = res_valid_d;
    res_d.fp       = f4_tag_q.fp;
    res_d.rd_valid = f4_tag_q.rd_valid;
    res_d.pdst     = f4_tag_q.pdst;
    res_d.rob_idx  = f4_tag_q.rob_idx;
    res_d.illegal  = f4_tag_q.illegal;
    if (f4_tag_q.illegal) begin
      res_d.data   = '0;
      res_d.fflags = '0;
    end else if (f4_special_q.valid) begin
      res_d.data   = f4_special_q.data;
      res_d.fflags = f4_special_q.fflags;
    end else if (f4_zero_q) begin
      res_d.data   = signed_zero(f4_fmt_q, f4_zero_sign_q);
      res_d.fflags = '0;
    end else begin
      res_d.data   = rnd_data;
      res_d.fflags = rnd_flags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : res_ctrl_reg
    if (!rst_ni) res_valid_q <= 1'b0;
    else res_valid_q <= res_d.valid;
  end

  always_ff @(posedge clk_i) begin : res_data_reg
    if (res_d.valid) begin
      res_q      <= res_d;
      res_mask_q <= br_mask_update(f4_tag_q.br_mask, br_update_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs: gated by the kill of the current cycle
  // ---------------------------------------------------------------------------------------------
  always_comb begin : outputs
    res_o = res_q;
    res_o.valid = res_valid_q && !flush_i && !br_killed(res_mask_q, br_update_i);
    wake_o = '0;
    wake_o.valid = f3_valid_q && f3_tag_q.rd_valid && !flush_i &&
        !br_killed(f3_tag_q.br_mask, br_update_i);
    wake_o.fp = 1'b1;
    wake_o.pdst = f3_tag_q.pdst;
    wake_early_o = '0;
    wake_early_o.valid = f2_valid_q && f2_tag_q.rd_valid && !flush_i &&
        !br_killed(f2_tag_q.br_mask, br_update_i);
    wake_early_o.fp = 1'b1;
    wake_early_o.pdst = f2_tag_q.pdst;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  // An effective addition never carries out of the 163-bit window.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f3_valid_q && !f3_special_q.valid && !f3_sub_q |-> !sum0[SumWidth-1])
  else $error("elm_fpu_fma: effective addition overflowed the window");
  // A wakeup is followed by the result two cycles later unless a kill intervenes.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wake_o.valid ##1 (!flush_i && !br_update_i.valid) |=> res_valid_q)
  else $error("elm_fpu_fma: wakeup without a result two cycles later");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(res_o.valid))
  else $error("elm_fpu_fma: result valid unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_fpu_fma
