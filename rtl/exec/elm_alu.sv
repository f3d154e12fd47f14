// elm_alu: integer ALU of one execution port.
//
// Function: operand 1 by op1_sel (rs1, PC, zero), operand 2 by op2_sel (rs2, sign-extended
//   immediate, 4 or 2 for a compressed instruction); add, sub, shifts, set-less-than, logic;
//   W forms operate on the low 32 bits and sign-extend the result; AluLui returns operand 2.
// Latency: combinational (EX stage).
module elm_alu
  import elm_pkg::*;
(
    // ---- Operation ------------------------------------------------------------------------
    input  alu_op_e         alu_op_i,   // operation
    input  logic            is_word_i,  // RV64 W form
    input  op1_sel_e        op1_sel_i,  // first operand select
    input  op2_sel_e        op2_sel_i,  // second operand select
    input  logic     [31:0] imm_i,      // immediate
    input  xlen_t           pc_i,       // instruction address
    input  logic            is_rvc_i,   // compressed instruction
    // ---- Operands and result --------------------------------------------------------------
    input  xlen_t           rs1_i,      // first source register value
    input  xlen_t           rs2_i,      // second source register value
    output xlen_t           result_o    // result
);

  xlen_t          op_a;
  xlen_t          op_b;
  logic  [XLen:0] sum;  // one adder for add, sub and compares
  logic           sub;
  logic           lt_s;
  logic           lt_u;
  xlen_t          sll;
  xlen_t          srl;
  xlen_t          sra;
  logic  [  31:0] sllw;
  logic  [  31:0] srlw;
  logic  [  31:0] sraw;
  xlen_t          res;

  always_comb begin : operands
    unique case (op1_sel_i)
      Op1Pc:   op_a = pc_i;
      Op1Zero: op_a = '0;
      default: op_a = rs1_i;
    endcase
    unique case (op2_sel_i)
      Op2Imm:  op_b = sext_imm(imm_i);
      Op2Four: op_b = is_rvc_i ? XLen'(2) : XLen'(4);
      default: op_b = rs2_i;
    endcase
  end

  // Subtract for SUB, SLT, SLTU: a + ~b + 1, with the carry out giving the unsigned compare.
  assign sub  = (alu_op_i == AluSub) || (alu_op_i == AluSlt) || (alu_op_i == AluSltu);
  assign sum  = {1'b0, op_a} + {1'b0, sub ? ~op_b : op_b} + (XLen + 1)'(sub);
  assign lt_u = !sum[XLen];
  assign lt_s = (op_a[XLen-1] != op_b[XLen-1]) ? op_a[XLen-1] : sum[XLen-1];

  assign sll  = op_a << op_b[5:0];
  assign srl  = op_a >> op_b[5:0];
  assign sra  = xlen_t'($signed(op_a) >>> op_b[5:0]);
  assign sllw = op_a[31:0] << op_b[4:0];
  assign srlw = op_a[31:0] >> op_b[4:0];
  assign sraw = 32'($signed(op_a[31:0]) >>> op_b[4:0]);

  always_comb begin : result_select
    unique case (alu_op_i)
      AluAdd, AluSub: res = sum[XLen-1:0];
      AluSll:         res = is_word_i ? {32'b0, sllw} : sll;
      AluSlt:         res = XLen'(lt_s);
      AluSltu:        res = XLen'(lt_u);
      AluXor:         res = op_a ^ op_b;
      AluSrl:         res = is_word_i ? {32'b0, srlw} : srl;
      AluSra:         res = is_word_i ? {32'b0, sraw} : sra;
      AluOr:          res = op_a | op_b;
      AluAnd:         res = op_a & op_b;
      AluLui:         res = op_b;
      default:        res = sum[XLen-1:0];
    endcase
    result_o = (is_word_i && alu_op_i != AluLui) ? {{32{res[31]}}, res[31:0]} : res;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for any operands (the unit has no valid input)
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin : chk_result
    if (!$isunknown(
            {alu_op_i, is_word_i, op1_sel_i, op2_sel_i, imm_i, pc_i, is_rvc_i, rs1_i, rs2_i}
        )) begin
      a_result_known :
      assert (!$isunknown(result_o))
      else $error("elm_alu: result unknown with known inputs");
      // W forms sign-extend bit 31.
      a_word_sext :
      assert (!is_word_i || (alu_op_i == AluLui) || (result_o[XLen-1:32] == {32{result_o[31]}}))
      else $error("elm_alu: W-form result not sign-extended");
      // Compares against the language's signed and unsigned compare, not the adder.
      a_slt :
      assert (is_word_i || (alu_op_i != AluSlt) || (result_o == XLen'($signed(
          op_a
      ) < $signed(
          op_b
      ))))
      else $error("elm_alu: SLT result differs from the signed compare");
      a_sltu :
      assert (is_word_i || (alu_op_i != AluSltu) || (result_o == XLen'(op_a < op_b)))
      else $error("elm_alu: SLTU result differs from the unsigned compare");
      // A difference added back to the subtrahend gives the minuend.
      a_sub_inverse :
      assert (is_word_i || (alu_op_i != AluSub) || ((result_o + op_b) == op_a))
      else $error("elm_alu: SUB result plus operand 2 is not operand 1");
      a_add :
      assert (is_word_i || (alu_op_i != AluAdd) || ((result_o - op_b) == op_a))
      else $error("elm_alu: ADD result minus operand 2 is not operand 1");
    end
  end
`endif

endmodule : elm_alu
