// elm_branch_unit: resolution of one conditional branch, JAL or JALR.
//
// Function: taken by the br_op condition on rs1/rs2 (always for JAL/JALR); target PC + imm,
//   or rs1 + imm with bit 0 cleared for JALR; next PC = taken ? target : PC + 4 (PC + 2 for a
//   compressed instruction); mispredict when the predicted next PC (pred_taken ? pred_target
//   : fall-through) differs. link is the fall-through address written to rd.
// Latency: combinational (EX stage of ALU 0).
module elm_branch_unit
  import elm_pkg::*;
(
    // ---- Branch ---------------------------------------------------------------------------
    input  br_op_e        br_op_i,        // condition or jump kind
    input  xlen_t         pc_i,           // branch address
    input  logic          is_rvc_i,       // compressed instruction
    input  logic   [31:0] imm_i,          // offset
    input  xlen_t         rs1_i,          // first operand (JALR base)
    input  xlen_t         rs2_i,          // second operand
    // ---- Prediction -----------------------------------------------------------------------
    input  logic          pred_taken_i,   // front end predicted taken
    input  xlen_t         pred_target_i,  // predicted target
    // ---- Resolution -----------------------------------------------------------------------
    output logic          taken_o,        // resolved direction
    output xlen_t         target_o,       // computed target (also when not taken)
    output xlen_t         next_pc_o,      // correct next fetch address
    output xlen_t         link_o,         // fall-through address
    output logic          mispredict_o    // prediction was wrong
);

  logic  eq;
  logic  lt_s;
  logic  lt_u;
  logic  cond;
  xlen_t base;
  xlen_t sum;
  xlen_t pred_next;

  assign eq   = (rs1_i == rs2_i);
  assign lt_s = ($signed(rs1_i) < $signed(rs2_i));
  assign lt_u = (rs1_i < rs2_i);

  always_comb begin : condition
    unique case (br_op_i)
      BrEq:    cond = eq;
      BrNe:    cond = !eq;
      BrLt:    cond = lt_s;
      BrGe:    cond = !lt_s;
      BrLtu:   cond = lt_u;
      BrGeu:   cond = !lt_u;
      default: cond = 1'b1;  // JAL, JALR
    endcase
  end

  assign base         = (br_op_i == BrJalr) ? rs1_i : pc_i;
  assign sum          = base + sext_imm(imm_i);
  assign target_o     = (br_op_i == BrJalr) ? {sum[XLen-1:1], 1'b0} : sum;
  assign link_o       = pc_i + (is_rvc_i ? XLen'(2) : XLen'(4));
  assign taken_o      = cond;
  assign next_pc_o    = cond ? target_o : link_o;
  assign pred_next    = pred_taken_i ? pred_target_i : link_o;
  assign mispredict_o = (next_pc_o != pred_next);

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for any operands (the unit has no valid input)
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [XLen:0] chk_diff;  // rs1 - rs2 with the borrow in the top bit

  assign chk_diff = {1'b0, rs1_i} - {1'b0, rs2_i};

  always_comb begin : chk_resolution
    if (!$isunknown(
            {br_op_i, pc_i, is_rvc_i, imm_i, rs1_i, rs2_i, pred_taken_i, pred_target_i}
        )) begin
      a_known :
      assert (!$isunknown({taken_o, target_o, next_pc_o, link_o, mispredict_o}))
      else $error("elm_branch_unit: outputs unknown with known inputs");
      a_jump_taken :
      assert (!((br_op_i == BrJal) || (br_op_i == BrJalr)) || taken_o)
      else $error("elm_branch_unit: JAL/JALR not taken");
      a_jalr_even :
      assert ((br_op_i != BrJalr) || !target_o[0])
      else $error("elm_branch_unit: JALR target bit 0 set");
      a_link :
      assert (link_o == (pc_i + (is_rvc_i ? XLen'(2) : XLen'(4))))
      else $error("elm_branch_unit: link is not the fall-through address");
      a_next_pc :
      assert (next_pc_o == (taken_o ? target_o : link_o))
      else $error("elm_branch_unit: next PC is neither target nor fall-through");
      // Conditions from the subtraction's borrow, independent of the compare operators.
      a_cond_eq :
      assert (!((br_op_i == BrEq) || (br_op_i == BrNe)) ||
              (taken_o == ((chk_diff[XLen-1:0] == '0) == (br_op_i == BrEq))))
      else $error("elm_branch_unit: BEQ/BNE direction wrong");
      a_cond_ltu :
      assert (!((br_op_i == BrLtu) || (br_op_i == BrGeu)) ||
              (taken_o == (chk_diff[XLen] == (br_op_i == BrLtu))))
      else $error("elm_branch_unit: BLTU/BGEU direction wrong");
      a_cond_lt :
      assert (!((br_op_i == BrLt) || (br_op_i == BrGe)) ||
              (taken_o == (((rs1_i[XLen-1] != rs2_i[XLen-1]) ? rs1_i[XLen-1] : chk_diff[XLen-1])
                           == (br_op_i == BrLt))))
      else $error("elm_branch_unit: BLT/BGE direction wrong");
      a_mispredict :
      assert (mispredict_o == (pred_taken_i ? (next_pc_o != pred_target_i) : taken_o &&
                               (target_o != link_o)))
      else $error("elm_branch_unit: mispredict flag wrong");
    end
  end
`endif

endmodule : elm_branch_unit
