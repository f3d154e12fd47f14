// elm_div: radix-4 integer divider (DIV, DIVU, REM, REMU and the W forms), one at a time.
//
// Function: restoring division of magnitudes, two quotient bits per cycle: the partial
//   remainder shifted by two with the next two dividend bits is compared with d, 2d and 3d by
//   three parallel subtractions; the largest non-negative difference is kept.
//   Capture (EX cycle): operands extended (W: from bit 31), magnitudes. Setup: 3d; W forms
//   start with the dividend shifted up by 32. Iterate: 32 cycles (16 for W). Fix: signs,
//   W sign extension, divide by zero (quotient all ones, remainder the dividend); overflow
//   (most negative / -1) follows from the magnitudes. Done: the result waits for wb_grant_i.
// Latency: 35 cycles from the EX cycle to the first possible write (19 for W forms).
// Handshakes: start_i only while busy_o is low; done_o holds until wb_grant_i.
//   A divide killed by a mispredict or flush returns the divider to idle.
module elm_div
  import elm_pkg::*;
(
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic       clk_i,        // clock
    input  logic       rst_ni,       // asynchronous reset, active low
    // ---- Start (EX cycle) -----------------------------------------------------------------
    input  logic       start_i,      // a divide enters
    input  div_op_e    op_i,         // operation
    input  logic       word_i,       // W form
    input  xlen_t      a_i,          // dividend (rs1)
    input  xlen_t      b_i,          // divisor (rs2)
    input  logic       rd_i,         // writes an integer register
    input  preg_t      pdst_i,       // destination
    input  rob_idx_t   rob_idx_i,    // reorder buffer entry
    input  br_mask_t   br_mask_i,    // branch mask (already updated for this cycle)
    output logic       busy_o,       // holds a divide (cannot start another)
    // ---- Kill -----------------------------------------------------------------------------
    input  br_update_t br_update_i,  // branch resolution
    input  logic       flush_i,      // drop the divide
    // ---- Result ---------------------------------------------------------------------------
    output logic       done_o,       // result waits for the write port (registered)
    input  logic       wb_grant_i,   // result is written this cycle
    output logic       done_live_o,  // done_o and not killed this cycle
    output xlen_t      result_o,     // quotient or remainder
    output logic       rd_o,         // writes an integer register
    output preg_t      pdst_o,       // destination
    output rob_idx_t   rob_idx_o,    // reorder buffer entry
    output br_mask_t   br_mask_o     // branch mask (updated for this cycle)
);

  typedef enum logic [2:0] {
    DivIdle  = 3'd0,
    DivSetup = 3'd1,
    DivIter  = 3'd2,
    DivFix   = 3'd3,
    DivDone  = 3'd4
  } div_state_e;

  localparam int unsigned RemWidth = XLen + 2;  // 4 * remainder + two bits < 4 * d

  div_state_e state_q, state_d;
  logic [5:0] count_q, count_d;  // iterations left
  br_mask_t mask_q, mask_d;
  logic                    kill;

  // Operation and operands, loaded at start.
  logic                    rem_q;  // REM/REMU: result is the remainder
  logic                    word_q;
  logic                    neg_q_q;  // negate the quotient
  logic                    neg_r_q;  // negate the remainder
  logic                    b_zero_q;  // divide by zero
  xlen_t                   a_ext_q;  // extended dividend (remainder on divide by zero)
  xlen_t                   d_q;  // divisor magnitude
  logic                    rd_q;
  preg_t                   pdst_q;
  rob_idx_t                rob_idx_q;

  // Iteration state.
  logic     [RemWidth-1:0] d3_q;  // 3 * divisor
  xlen_t                   rem_r_q;  // partial remainder (< divisor)
  xlen_t                   quo_q;  // dividend bits still to shift in, quotient bits shifted in
  xlen_t                   res_q;

  // ---- Capture: extension and magnitudes ------------------------------------------------
  logic                    is_signed;
  xlen_t                   a_ext;
  xlen_t                   b_ext;
  logic                    a_neg;
  logic                    b_neg;
  xlen_t                   a_mag;
  xlen_t                   b_mag;

  always_comb begin : capture
    is_signed = (op_i == DivDiv) || (op_i == DivRem);
    if (word_i) begin
      a_ext = is_signed ? {{32{a_i[31]}}, a_i[31:0]} : {32'b0, a_i[31:0]};
      b_ext = is_signed ? {{32{b_i[31]}}, b_i[31:0]} : {32'b0, b_i[31:0]};
    end else begin
      a_ext = a_i;
      b_ext = b_i;
    end
    a_neg = is_signed && a_ext[XLen-1];
    b_neg = is_signed && b_ext[XLen-1];
    a_mag = a_neg ? (~a_ext + XLen'(1)) : a_ext;
    b_mag = b_neg ? (~b_ext + XLen'(1)) : b_ext;
  end

  // ---- Iteration: one radix-4 digit -----------------------------------------------------
  logic  [RemWidth-1:0] r4;
  logic  [  RemWidth:0] t1;
  logic  [  RemWidth:0] t2;
  logic  [  RemWidth:0] t3;
  logic  [         1:0] digit;
  xlen_t                rem_next;

  always_comb begin : iterate
    r4 = {rem_r_q, quo_q[XLen-1:XLen-2]};
    t1 = {1'b0, r4} - {3'b0, d_q};
    t2 = {1'b0, r4} - {2'b0, d_q, 1'b0};
    t3 = {1'b0, r4} - {1'b0, d3_q};
    if (!t3[RemWidth]) begin
      digit    = 2'd3;
      rem_next = t3[XLen-1:0];
    end else if (!t2[RemWidth]) begin
      digit    = 2'd2;
      rem_next = t2[XLen-1:0];
    end else if (!t1[RemWidth]) begin
      digit    = 2'd1;
      rem_next = t1[XLen-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = r4[XLen-1:0];
    end
  end

  // ---- Fix: signs and special cases -----------------------------------------------------
  xlen_t q_fix;
  xlen_t r_fix;
  xlen_t res_fix;

  always_comb begin : fix
    q_fix = neg_q_q ? (~quo_q + XLen'(1)) : quo_q;
    r_fix = neg_r_q ? (~rem_r_q + XLen'(1)) : rem_r_q;
    if (b_zero_q) begin
      res_fix = rem_q ? a_ext_q : '1;
    end else begin
      res_fix = rem_q ? r_fix : q_fix;
    end
    if (word_q) begin
      res_fix = {{32{res_fix[31]}}, res_fix[31:0]};
    end
  end

  // ---- Control --------------------------------------------------------------------------
  assign kill = (state_q != DivIdle) && (br_killed(mask_q, br_update_i) || flush_i);

  always_comb begin : control
    state_d = state_q;
    count_d = count_q;
    mask_d  = br_mask_update(mask_q, br_update_i);
    unique case (state_q)
      DivIdle: begin
        if (start_i && !br_killed(br_mask_i, br_update_i) && !flush_i) begin
          state_d = DivSetup;
          mask_d  = br_mask_update(br_mask_i, br_update_i);
        end
      end
      DivSetup: begin
        state_d = DivIter;
        count_d = word_q ? 6'd16 : 6'd32;
      end
      DivIter: begin
        count_d = count_q - 6'd1;
        if (count_q == 6'd1) begin
          state_d = DivFix;
        end
      end
      DivFix:  state_d = DivDone;
      DivDone: begin
        if (wb_grant_i) begin
          state_d = DivIdle;
        end
      end
      default: state_d = DivIdle;
    endcase
    if (kill) begin
      state_d = DivIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q <= DivIdle;
      count_q <= '0;
      mask_q  <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      mask_q  <= mask_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (state_q == DivIdle && start_i) begin
      rem_q     <= (op_i == DivRem) || (op_i == DivRemu);
      word_q    <= word_i;
      neg_q_q   <= a_neg ^ b_neg;
      neg_r_q   <= a_neg;
      b_zero_q  <= (b_ext == '0);
      a_ext_q   <= a_ext;
      d_q       <= b_mag;
      quo_q     <= a_mag;
      rd_q      <= rd_i;
      pdst_q    <= pdst_i;
      rob_idx_q <= rob_idx_i;
    end
    if (state_q == DivSetup) begin
      d3_q    <= {2'b0, d_q} + {1'b0, d_q, 1'b0};
      rem_r_q <= '0;
      if (word_q) begin
        quo_q <= {quo_q[31:0], 32'b0};
      end
    end
    if (state_q == DivIter) begin
      rem_r_q <= rem_next;
      quo_q   <= {quo_q[XLen-3:0], digit};
    end
    if (state_q == DivFix) begin
      res_q <= res_fix;
    end
  end

  assign busy_o      = (state_q != DivIdle);
  assign done_o      = (state_q == DivDone);
  assign done_live_o = (state_q == DivDone) && !kill;
  assign result_o    = res_q;
  assign rd_o        = rd_q;
  assign pdst_o      = pdst_q;
  assign rob_idx_o   = rob_idx_q;
  assign br_mask_o   = br_mask_update(mask_q, br_update_i);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == DivIdle))
  else $error("elm_div: divide started while busy");
  a_grant_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_grant_i |-> (state_q == DivDone))
  else $error("elm_div: write grant without a result");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_div
