// elm_fpu_divsqrt: divide and square root (FDIV, FSQRT), binary32 and binary64, one at a time.
//
// Function: radix-2 restoring digit recurrence, one result bit per cycle. Divide: the
//   significand of a (doubled when smaller than b's) is divided by b's; each step compares the
//   partial remainder with the divisor and subtracts. Square root: the significand (doubled for
//   an odd exponent) is consumed two bits per step; each step compares the partial remainder
//   with 4q + 1. p + 1 result bits (25 or 54) and sticky = remainder not zero are then
//   denormalized for a tiny quotient, rounded by elm_fpu_round and held for port 1.
//   Special operands (NaN, infinity, zero, divide by zero) skip the recurrence.
// Latency: start_i in t: iterations t + 1 .. t + N (N = 25 single, 54 double), denormalize
//   t + N + 1, round t + N + 2, done_o from t + N + 3 (specials: from t + 2) until ack_i.
// Handshakes: start_i only while idle_o; done_o holds the result until ack_i (the cycle the
//   result is copied to the port-1 register). A kill by br_update_i or flush_i in any state
//   returns the unit to idle in the next cycle; done_o is gated by the kill of its cycle.
module elm_fpu_divsqrt
  import elm_pkg::*;
  import elm_fpu_pkg::*;
(
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic        clk_i,        // clock
    input  logic        rst_ni,       // asynchronous reset, active low
    // ---- Start ----------------------------------------------------------------------------------
    input  logic        start_i,      // FDIV or FSQRT enters (not killed, unit idle)
    input  fp_op_e      op_i,         // FpDiv or FpSqrt
    input  fp_fmt_e     fmt_i,        // format
    input  rm_e         rm_i,         // rounding mode
    input  flen_t       a_i,          // dividend or radicand (rs1)
    input  flen_t       b_i,          // divisor (rs2)
    input  fp_tag_t     tag_i,        // destination, ROB entry, branch mask, illegal
    output logic        idle_o,       // no operation in the unit
    // ---- Kill -----------------------------------------------------------------------------------
    input  br_update_t  br_update_i,  // branch resolution
    input  logic        flush_i,      // drop the operation
    // ---- Result ---------------------------------------------------------------------------------
    output logic        done_o,       // result held and not killed in this cycle
    output fpu_result_t res_o,        // held result (valid = done_o)
    output br_mask_t    res_mask_o,   // branch mask of the held result, updated for this cycle
    input  logic        ack_i         // the result is taken in this cycle
);

  localparam int unsigned QuoWidth = ManWidth + 1;  // 54 result bits (binary32: low 25 used)
  localparam int unsigned RemWidth = ManWidth + 3;  // 56-bit partial remainder
  localparam int unsigned RadWidth = ManWidth + 1;  // 54-bit radicand shift register
  localparam int unsigned CntWidth = 6;

  typedef enum logic [2:0] {
    DsIdle   = 3'd0,
    DsIter   = 3'd1,
    DsDenorm = 3'd2,
    DsRound  = 3'd3,
    DsHold   = 3'd4
  } ds_state_e;

  ds_state_e state_q, state_d;
  fp_tag_t tag_q, tag_d;
  logic                        kill;

  // Operation and operands, loaded at start.
  logic                        is_sqrt_q;
  fp_fmt_e                     fmt_q;
  rm_e                         rm_q;
  logic                        sign_q;
  fp_exp_t                     exp_q;  // unbiased exponent of the result's leading bit
  logic                        special_q;  // the result is special_data_q
  flen_t                       special_data_q;
  fflags_t                     special_flags_q;
  // Recurrence state.
  logic         [CntWidth-1:0] count_q;  // steps left
  logic         [RemWidth-1:0] rem_q;  // partial remainder
  logic         [QuoWidth-1:0] quo_q;  // result bits so far
  fp_man_t                     div_q;  // divisor significand
  logic         [RadWidth-1:0] rad_q;  // radicand bits still to consume
  // Denormalized significand and result.
  logic         [RndWidth-1:0] man_q;
  logic                        sticky_q;
  fp_exp_t                     rexp_q;  // biased exponent presented to rounding
  fp_denorm_e                  denorm_q;
  flen_t                       data_q;
  fflags_t                     flags_q;

  // ---------------------------------------------------------------------------------------------
  // Start: unpack, specials, initial recurrence state
  // ---------------------------------------------------------------------------------------------
  fp_unpacked_t                ua;
  fp_unpacked_t                ub;

  elm_fpu_unpack u_unpack_a (
      .data_i(a_i),
      .fmt_i (fmt_i),
      .op_o  (ua)
  );

  elm_fpu_unpack u_unpack_b (
      .data_i(b_i),
      .fmt_i (fmt_i),
      .op_o  (ub)
  );

  // Unpacked fields the unit does not read.
  logic unused_unpack;
  assign unused_unpack = ^{ua.is_sub, ub.is_sub, ub.value};

  logic                   st_special;
  flen_t                  st_special_data;
  fflags_t                st_special_flags;
  logic                   st_sign;
  fp_exp_t                st_exp;
  logic    [RemWidth-1:0] st_rem;
  logic    [RadWidth-1:0] st_rad;

  always_comb begin : start_specials
    logic sign_q_div;
    sign_q_div       = ua.sign ^ ub.sign;
    st_special       = 1'b1;
    st_special_data  = canonical_nan(fmt_i);
    st_special_flags = '0;
    if (op_i == FpSqrt) begin
      st_sign = 1'b0;
      if (ua.is_nan) st_special_flags[FlagNv] = ua.is_snan;
      else if (ua.is_zero) st_special_data = ua.value;
      else if (ua.sign) st_special_flags[FlagNv] = 1'b1;
      else if (ua.is_inf) st_special_data = signed_inf(fmt_i, 1'b0);
      else st_special = 1'b0;
    end else begin
      st_sign = sign_q_div;
      if (ua.is_nan || ub.is_nan) st_special_flags[FlagNv] = ua.is_snan || ub.is_snan;
      else if ((ua.is_inf && ub.is_inf) || (ua.is_zero && ub.is_zero)) begin
        st_special_flags[FlagNv] = 1'b1;
      end else if (ua.is_inf) st_special_data = signed_inf(fmt_i, sign_q_div);
      else if (ub.is_inf) st_special_data = signed_zero(fmt_i, sign_q_div);
      else if (ub.is_zero) begin
        st_special_data          = signed_inf(fmt_i, sign_q_div);
        st_special_flags[FlagDz] = 1'b1;
      end else if (ua.is_zero) st_special_data = signed_zero(fmt_i, sign_q_div);
      else st_special = 1'b0;
    end
  end

  // Significand compare a < b by one prefix subtraction (no borrow: a >= b).
  logic    man_ge;
  fp_man_t unused_cmp_sum0;
  fp_man_t unused_cmp_sum1;
  logic    unused_cmp_cout0;

  elm_fpu_add #(
      .Width(ManWidth)
  ) u_cmp (
      .a_i    (ua.man),
      .b_i    (~ub.man),
      .sum0_o (unused_cmp_sum0),
      .sum1_o (unused_cmp_sum1),
      .cout0_o(unused_cmp_cout0),
      .cout1_o(man_ge)
  );

  logic unused_cmp;
  assign unused_cmp = ^{unused_cmp_sum0, unused_cmp_sum1, unused_cmp_cout0};

  always_comb begin : start_operands
    st_rem = '0;
    st_rad = '0;
    if (op_i == FpSqrt) begin
      // Even exponent: radicand in [1, 2); odd: doubled into [2, 4) with the exponent lowered.
      st_exp = (ua.exp - fp_exp_t'(ua.exp[0])) >>> 1;
      st_rad = ua.exp[0] ? {ua.man, 1'b0} : {1'b0, ua.man};
    end else if (!man_ge) begin
      st_exp = ua.exp - ub.exp - fp_exp_t'(1);
      st_rem = RemWidth'({ua.man, 1'b0});
    end else begin
      st_exp = ua.exp - ub.exp;
      st_rem = RemWidth'(ua.man);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Recurrence step
  // ---------------------------------------------------------------------------------------------
  logic [RemWidth-1:0] step_rem;
  logic [QuoWidth-1:0] step_quo;

  logic [RemWidth-1:0] trial;  // partial remainder before the subtraction
  logic [RemWidth-1:0] sub;  // divisor, or 4q + 1
  logic [RemWidth-1:0] diff;  // trial - sub
  logic                ge;  // trial >= sub: the result bit is one
  logic [RemWidth-1:0] unused_step_sum0;
  logic                unused_step_cout0;

  always_comb begin : step_operands
    if (is_sqrt_q) begin
      trial = {rem_q[RemWidth-3:0], rad_q[RadWidth-1-:2]};
      sub   = {quo_q, 2'b01};
    end else begin
      trial = rem_q;
      sub   = RemWidth'(div_q);
    end
  end

  // trial + ~sub + 1: the carry out is the compare.
  elm_fpu_add #(
      .Width(RemWidth)
  ) u_step (
      .a_i    (trial),
      .b_i    (~sub),
      .sum0_o (unused_step_sum0),
      .sum1_o (diff),
      .cout0_o(unused_step_cout0),
      .cout1_o(ge)
  );

  logic unused_step;
  assign unused_step = ^{unused_step_sum0, unused_step_cout0};

  always_comb begin : recurrence
    step_quo = {quo_q[QuoWidth-2:0], ge};
    if (is_sqrt_q) step_rem = ge ? diff[RemWidth-1:0] : trial;
    else step_rem = ge ? {diff[RemWidth-2:0], 1'b0} : {trial[RemWidth-2:0], 1'b0};
  end

  // ---------------------------------------------------------------------------------------------
  // Denormalize: exponent of the result and right shift of a tiny quotient
  // ---------------------------------------------------------------------------------------------
  logic       [RndWidth-1:0] dn_man;
  logic                      dn_sticky;
  fp_exp_t                   dn_exp;
  fp_denorm_e                dn_denorm;

  always_comb begin : denormalize
    logic    [  RndWidth-1:0] man;
    logic    [2*RndWidth-1:0] field;
    fp_exp_t                  rs;
    man       = (fmt_q == FmtDouble) ? {quo_q, 10'h0} : {quo_q[24:0], 39'h0};
    dn_exp    = exp_q + ((fmt_q == FmtDouble) ? BiasD : BiasS);
    rs        = fp_exp_t'(1) - dn_exp;
    dn_man    = man;
    dn_sticky = (rem_q != '0);
    dn_denorm = DenormNone;
    field     = '0;
    if (dn_exp < fp_exp_t'(1)) begin
      field     = {man, 64'h0} >> ((rs > fp_exp_t'(127)) ? 7'd127 : 7'(rs));
      dn_man    = field[2*RndWidth-1-:RndWidth];
      dn_sticky = (rem_q != '0) || (|field[RndWidth-1:0]);
      dn_exp    = fp_exp_t'(1);
      dn_denorm = (rs == fp_exp_t'(1)) ? DenormOne : DenormMore;
    end
  end

  flen_t   rnd_data;
  fflags_t rnd_flags;

  elm_fpu_round u_round (
      .fmt_i   (fmt_q),
      .rm_i    (rm_q),
      .sign_i  (sign_q),
      .exp_i   (rexp_q),
      .man_i   (man_q),
      .sticky_i(sticky_q),
      .denorm_i(denorm_q),
      .data_o  (rnd_data),
      .fflags_o(rnd_flags)
  );

  // ---------------------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------------------
  assign kill = (state_q != DsIdle) && (flush_i || br_killed(tag_q.br_mask, br_update_i));

  always_comb begin : next_state
    state_d       = state_q;
    tag_d         = tag_q;
    tag_d.br_mask = br_mask_update(tag_q.br_mask, br_update_i);
    unique case (state_q)
      DsIdle: begin
        if (start_i) begin
          tag_d   = tag_i;
          state_d = (st_special || tag_i.illegal) ? DsRound : DsIter;
        end
      end
      DsIter:   if (count_q == '0) state_d = DsDenorm;
      DsDenorm: state_d = DsRound;
      DsRound:  state_d = DsHold;
      DsHold:   if (ack_i) state_d = DsIdle;
      default:  state_d = DsIdle;
    endcase
    if (kill) state_d = DsIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_reg
    if (!rst_ni) begin
      state_q <= DsIdle;
      tag_q   <= '0;
    end else begin
      state_q <= state_d;
      tag_q   <= tag_d;
    end
  end

  // Datapath registers: loaded by state, no reset.
  always_ff @(posedge clk_i) begin : start_reg
    if (state_q == DsIdle && start_i) begin
      is_sqrt_q       <= (op_i == FpSqrt);
      fmt_q           <= fmt_i;
      rm_q            <= rm_i;
      sign_q          <= st_sign;
      exp_q           <= st_exp;
      special_q       <= st_special;
      special_data_q  <= st_special_data;
      special_flags_q <= st_special_flags;
      count_q         <= (fmt_i == FmtDouble) ? CntWidth'(QuoWidth - 1) : CntWidth'(24);
      rem_q           <= st_rem;
      quo_q           <= '0;
      div_q           <= ub.man;
      rad_q           <= st_rad;
    end else if (state_q == DsIter) begin
      count_q <= count_q - CntWidth'(1);
      rem_q   <= step_rem;
      quo_q   <= step_quo;
      rad_q   <= {rad_q[RadWidth-3:0], 2'b00};
    end
  end

  always_ff @(posedge clk_i) begin : denorm_reg
    if (state_q == DsDenorm) begin
      man_q    <= dn_man;
      sticky_q <= dn_sticky;
      rexp_q   <= dn_exp;
      denorm_q <= dn_denorm;
    end
  end

  always_ff @(posedge clk_i) begin : round_reg
    if (state_q == DsRound) begin
      data_q  <= special_q ? special_data_q : rnd_data;
      flags_q <= special_q ? special_flags_q : rnd_flags;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign idle_o = (state_q == DsIdle);

  always_comb begin : outputs
    done_o         = (state_q == DsHold) && !kill;
    res_o          = '0;
    res_o.valid    = done_o;
    res_o.fp       = 1'b1;
    res_o.rd_valid = tag_q.rd_valid;
    res_o.pdst     = tag_q.pdst;
    res_o.rob_idx  = tag_q.rob_idx;
    res_o.illegal  = tag_q.illegal;
    res_o.data     = tag_q.illegal ? '0 : data_q;
    res_o.fflags   = tag_q.illegal ? '0 : flags_q;
    res_mask_o     = tag_d.br_mask;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == DsIdle)
  else $error("elm_fpu_divsqrt: start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> done_o)
  else $error("elm_fpu_divsqrt: acknowledge without a held result");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (op_i == FpDiv) || (op_i == FpSqrt))
  else $error("elm_fpu_divsqrt: operation of another pipe");
  // The quotient or root has its leading one in place after the recurrence.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == DsDenorm && !special_q && !tag_q.illegal |->
      ((fmt_q == FmtDouble) ? quo_q[QuoWidth-1] : quo_q[24]))
  else $error("elm_fpu_divsqrt: result not normalized");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_fpu_divsqrt
