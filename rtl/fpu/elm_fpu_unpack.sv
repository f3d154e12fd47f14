// elm_fpu_unpack: unpack one binary32 or binary64 operand into the internal format.
//
// Function: NaN-box check (a binary32 operand whose bits 63:32 are not all ones is the
//   canonical NaN), classification, and normalization of subnormal significands by a 53-bit
//   leading-zero count and left shift (the exponent then lies below the format minimum).
// Latency: combinational (about 0.9 ns: field decode, leading-zero count, shift).
// Handshakes: none.
module elm_fpu_unpack
  import elm_pkg::*;
  import elm_fpu_pkg::*;
(
    // ---- Operand --------------------------------------------------------------------------------
    input  flen_t        data_i,  // register value
    input  fp_fmt_e      fmt_i,   // operand format
    // ---- Unpacked -------------------------------------------------------------------------------
    output fp_unpacked_t op_o     // classified, normalized operand
);

  localparam int unsigned LzWidth = $clog2(ManWidth + 1);

  logic           boxed;  // binary32 operand properly NaN-boxed
  logic    [31:0] value_s;  // binary32 value after the box check
  logic           sign;
  logic           exp_zero;  // exponent field all zeros
  logic           exp_ones;  // exponent field all ones
  logic           frac_zero;  // fraction field zero
  logic           quiet_bit;  // most significant fraction bit
  fp_exp_t        exp_raw;  // unbiased exponent (subnormal: the format minimum)
  fp_man_t        man_raw;  // significand before normalization

  always_comb begin : decode_fields
    boxed   = &data_i[63:32];
    value_s = boxed ? data_i[31:0] : CanonicalNanS[31:0];
    if (fmt_i == FmtDouble) begin
      sign      = data_i[63];
      exp_zero  = (data_i[62:52] == '0);
      exp_ones  = (data_i[62:52] == '1);
      frac_zero = (data_i[51:0] == '0);
      quiet_bit = data_i[51];
      exp_raw   = exp_zero ? EminD : fp_exp_t'({3'b000, data_i[62:52]}) - BiasD;
      man_raw   = {!exp_zero, data_i[51:0]};
    end else begin
      sign      = value_s[31];
      exp_zero  = (value_s[30:23] == '0);
      exp_ones  = (value_s[30:23] == '1);
      frac_zero = (value_s[22:0] == '0);
      quiet_bit = value_s[22];
      exp_raw   = exp_zero ? EminS : fp_exp_t'({6'b000000, value_s[30:23]}) - BiasS;
      man_raw   = {!exp_zero, value_s[22:0], 29'h0};
    end
  end

  // Normalization of subnormal significands (normal ones have no leading zero).
  logic [LzWidth-1:0] lz;
  logic               man_zero;

  elm_fpu_lzc #(
      .Width(ManWidth)
  ) u_lzc (
      .in_i  (man_raw),
      .cnt_o (lz),
      .zero_o(man_zero)
  );

  always_comb begin : classify
    op_o         = '0;
    op_o.sign    = sign;
    op_o.is_zero = exp_zero && frac_zero;
    op_o.is_sub  = exp_zero && !frac_zero;
    op_o.is_inf  = exp_ones && frac_zero;
    op_o.is_nan  = exp_ones && !frac_zero;
    op_o.is_snan = exp_ones && !frac_zero && !quiet_bit;
    op_o.exp     = exp_raw - fp_exp_t'(lz);
    op_o.man     = man_zero ? '0 : (man_raw << lz);
    op_o.value   = (fmt_i == FmtDouble) ? data_i : {32'hffff_ffff, value_s};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for every operand
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin : chk_unpacked
    if (!$isunknown({data_i, fmt_i})) begin
      a_known :
      assert (!$isunknown(op_o))
      else $error("elm_fpu_unpack: output unknown with a known operand");
      a_class_onehot :
      assert ($onehot0({op_o.is_zero, op_o.is_sub, op_o.is_inf, op_o.is_nan}))
      else $error("elm_fpu_unpack: more than one class");
      a_snan_is_nan :
      assert (!op_o.is_snan || op_o.is_nan)
      else $error("elm_fpu_unpack: signalling NaN not a NaN");
      // A finite nonzero operand is normalized (subnormals included); a zero has no bits.
      a_normalized :
      assert ((op_o.is_zero || op_o.is_inf || op_o.is_nan) || op_o.man[ManWidth-1])
      else $error("elm_fpu_unpack: finite nonzero significand not normalized");
      a_zero_man :
      assert (!op_o.is_zero || (op_o.man == '0))
      else $error("elm_fpu_unpack: zero with significand bits");
      a_single_boxed :
      assert ((fmt_i == FmtDouble) || (op_o.value[63:32] == 32'hffff_ffff))
      else $error("elm_fpu_unpack: binary32 value not NaN-boxed");
      // An improperly boxed binary32 operand is the canonical quiet NaN.
      a_unboxed_nan :
      assert ((fmt_i == FmtDouble) || (&data_i[63:32]) || (op_o.is_nan && !op_o.is_snan))
      else $error("elm_fpu_unpack: improperly boxed binary32 is not a quiet NaN");
    end
  end
`endif

endmodule : elm_fpu_unpack
