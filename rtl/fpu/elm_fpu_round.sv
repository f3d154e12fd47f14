// elm_fpu_round: round a significand to binary32 or binary64 and pack it.
//
// Function: the caller presents the significand in man_i[63:0] with its leading bit at 63 and
//   exp_i the biased exponent of bit 63, or, for a subnormal or zero result, already shifted
//   right to the smallest exponent with exp_i = 1 and denorm_i telling by how much. Binary64
//   keeps man_i[63:11], binary32 man_i[63:40]; the next bit is the guard bit, the bits below it
//   and sticky_i are the sticky bit. The increment is added to the packed {exponent, fraction},
//   so a carry out of the fraction raises the exponent (and turns a subnormal into the
//   smallest normal). Overflow gives infinity or the largest finite number per rm_i; tininess
//   is detected after rounding (unbounded exponent, same rounding mode).
// Latency: combinational (about 1.5 ns: 53-bit increment, overflow check, result select).
// Handshakes: none.
module elm_fpu_round
  import elm_pkg::*;
  import elm_fpu_pkg::*;
(
    // ---- Value ----------------------------------------------------------------------------------
    input fp_fmt_e fmt_i,  // result format
    input rm_e rm_i,  // rounding mode (one of the five defined)
    input logic sign_i,  // sign of the result
    input fp_exp_t exp_i,  // biased exponent of man_i[63] (1 when denormalized)
    input logic [RndWidth-1:0] man_i,  // significand, leading bit at 63 unless denormalized
    input logic sticky_i,  // nonzero bits below man_i[0]
    input fp_denorm_e denorm_i,  // right shift applied to reach the smallest exponent
    // ---- Result ---------------------------------------------------------------------------------
    output flen_t data_o,  // packed result (binary32 NaN-boxed)
    output fflags_t fflags_o  // OF, UF, NX (NV and DZ are zero)
);

  logic        lsb;  // last kept bit
  logic        guard;  // first dropped bit
  logic        sticky;  // OR of the bits below the guard bit
  logic        inc;  // round up
  logic        unb_ones;  // unbounded-exponent kept bits (leading bit at 62) all ones
  logic        unb_inc;  // unbounded-exponent rounding rounds up
  logic        ovf_pre;  // exponent above the largest finite before rounding
  logic        ovf_post;  // the increment carried into the all-ones exponent
  logic        ovf;
  logic        tiny;  // tiny after rounding
  logic        inexact;
  logic        to_inf;  // overflow rounds to infinity (otherwise the largest finite)
  logic [62:0] packed_d;  // rounded {exponent, fraction}, binary64
  logic [30:0] packed_s;  // rounded {exponent, fraction}, binary32
  logic [10:0] exp_field_d;
  logic [ 7:0] exp_field_s;

  always_comb begin : round_bits
    if (fmt_i == FmtDouble) begin
      lsb      = man_i[11];
      guard    = man_i[10];
      sticky   = (|man_i[9:0]) || sticky_i;
      unb_ones = &man_i[62:10];
      unb_inc  = round_up(rm_i, sign_i, man_i[10], man_i[9], (|man_i[8:0]) || sticky_i);
    end else begin
      lsb      = man_i[40];
      guard    = man_i[39];
      sticky   = (|man_i[38:0]) || sticky_i;
      unb_ones = &man_i[62:39];
      unb_inc  = round_up(rm_i, sign_i, man_i[39], man_i[38], (|man_i[37:0]) || sticky_i);
    end
    inc     = round_up(rm_i, sign_i, lsb, guard, sticky);
    inexact = guard || sticky;
  end

  // Packed {exponent, fraction} before rounding: the integer bit selects the exponent (a
  // denormalized value has exp_i = 1 and a zero exponent field). The increment is a compound
  // add (x and x + 1 from one prefix tree) selected by inc, which is known last.
  logic [62:0] pre_d;
  logic [30:0] pre_s;
  logic [62:0] pre_d_inc;
  logic [30:0] pre_s_inc;

  always_comb begin : pack
    exp_field_d = man_i[63] ? exp_i[10:0] : exp_i[10:0] - 11'd1;
    exp_field_s = man_i[63] ? exp_i[7:0] : exp_i[7:0] - 8'd1;
    pre_d       = {exp_field_d, man_i[62:11]};
    pre_s       = {exp_field_s, man_i[62:40]};
  end

  // Outputs of the incrementers that are not needed: x + 0 and the carries (a carry out of
  // the exponent field cannot happen: the largest finite value plus one ulp is infinity).
  logic [62:0] unused_sum_d;
  logic [30:0] unused_sum_s;
  logic [ 3:0] unused_cout;
  logic        unused_inc;

  elm_fpu_add #(
      .Width(63)
  ) u_inc_d (
      .a_i    (pre_d),
      .b_i    ('0),
      .sum0_o (unused_sum_d),
      .sum1_o (pre_d_inc),
      .cout0_o(unused_cout[0]),
      .cout1_o(unused_cout[1])
  );

  elm_fpu_add #(
      .Width(31)
  ) u_inc_s (
      .a_i    (pre_s),
      .b_i    ('0),
      .sum0_o (unused_sum_s),
      .sum1_o (pre_s_inc),
      .cout0_o(unused_cout[2]),
      .cout1_o(unused_cout[3])
  );

  assign unused_inc = ^{unused_sum_d, unused_sum_s, unused_cout};

  assign packed_d   = inc ? pre_d_inc : pre_d;
  assign packed_s   = inc ? pre_s_inc : pre_s;

  always_comb begin : flags
    if (fmt_i == FmtDouble) begin
      ovf_pre  = (exp_i > EmaxBiasedD);
      ovf_post = (packed_d[62:52] == '1);
    end else begin
      ovf_pre  = (exp_i > EmaxBiasedS);
      ovf_post = (packed_s[30:23] == '1);
    end
    ovf = ovf_pre || ovf_post;
    tiny = (denorm_i == DenormMore) || ((denorm_i == DenormOne) && !(unb_ones && unb_inc));
    to_inf = (rm_i == RmRne) || (rm_i == RmRmm) || ((rm_i == RmRup) && !sign_i) ||
             ((rm_i == RmRdn) && sign_i);
    fflags_o = '0;
    fflags_o[FlagOf] = ovf;
    fflags_o[FlagUf] = !ovf && tiny && inexact;
    fflags_o[FlagNx] = ovf || inexact;
  end

  always_comb begin : result
    if (fmt_i == FmtDouble) begin
      if (ovf) data_o = to_inf ? {sign_i, 11'h7ff, 52'h0} : {sign_i, 11'h7fe, {52{1'b1}}};
      else data_o = {sign_i, packed_d};
    end else begin
      if (ovf) begin
        data_o = to_inf ? {32'hffff_ffff, sign_i, 8'hff, 23'h0} :
                          {32'hffff_ffff, sign_i, 8'hfe, {23{1'b1}}};
      end else begin
        data_o = {32'hffff_ffff, sign_i, packed_s};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for every input
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic chk_dropped;  // bits below the kept significand are nonzero

  assign chk_dropped = ((fmt_i == FmtDouble) ? (|man_i[10:0]) : (|man_i[39:0])) || sticky_i;

  always_comb begin : chk_rounded
    if (!$isunknown({fmt_i, rm_i, sign_i, exp_i, man_i, sticky_i, denorm_i})) begin
      a_known :
      assert (!$isunknown({data_o, fflags_o}))
      else $error("elm_fpu_round: output unknown with known inputs");
      a_no_nv_dz :
      assert ((fflags_o[FlagNv] == 1'b0) && (fflags_o[FlagDz] == 1'b0))
      else $error("elm_fpu_round: NV or DZ raised by rounding");
      a_of_uf_inexact :
      assert (!(fflags_o[FlagOf] || fflags_o[FlagUf]) || fflags_o[FlagNx])
      else $error("elm_fpu_round: overflow or underflow without inexact");
      a_nx_dropped :
      assert (fflags_o[FlagOf] || (fflags_o[FlagNx] == chk_dropped))
      else $error("elm_fpu_round: inexact differs from the dropped bits");
      a_single_boxed :
      assert ((fmt_i == FmtDouble) || (data_o[63:32] == 32'hffff_ffff))
      else $error("elm_fpu_round: binary32 result not NaN-boxed");
      a_sign :
      assert (((fmt_i == FmtDouble) ? data_o[63] : data_o[31]) == sign_i)
      else $error("elm_fpu_round: result sign differs");
      // Rounding never makes a NaN.
      a_not_nan :
      assert ((fmt_i == FmtDouble) ? !((data_o[62:52] == '1) && (data_o[51:0] != '0)) :
              !((data_o[30:23] == '1) && (data_o[22:0] != '0)))
      else $error("elm_fpu_round: rounding produced a NaN");
      // Toward zero never increments the truncated value.
      a_rtz_truncates :
      assert ((rm_i != RmRtz) || fflags_o[FlagOf] ||
              ((fmt_i == FmtDouble) ? (data_o[62:0] == pre_d) : (data_o[30:0] == pre_s)))
      else $error("elm_fpu_round: round toward zero incremented");
      // On overflow the result is infinity or the largest finite number.
      a_overflow_value :
      assert (!fflags_o[FlagOf] || ((fmt_i == FmtDouble) ? (data_o[62:53] == '1) :
                                    (data_o[30:24] == '1)))
      else $error("elm_fpu_round: overflow result is neither infinity nor the largest finite");
    end
  end
`endif

endmodule : elm_fpu_round
