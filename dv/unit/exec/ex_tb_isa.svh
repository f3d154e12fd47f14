// ex_tb_isa: reference of the single-cycle integer operations, written from the RISC-V
// unprivileged specification (RV64I base: integer computational instructions, control
// transfer instructions; Zicsr: CSR instructions), in terms of the micro-op fields of
// doc/units/exec.rst. Nothing here is taken from the RTL.
class ex_tb_isa;

  static function bit [63:0] sext32(bit [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  // First and second operand as the instruction defines them.
  static function bit [63:0] op1(op1_sel_e sel, bit [63:0] rs1, bit [63:0] pc);
    unique case (sel)
      Op1Rs1:  return rs1;
      Op1Pc:   return pc;
      default: return 64'd0;
    endcase
  endfunction

  static function bit [63:0] op2(op2_sel_e sel, bit [63:0] rs2, bit [31:0] imm, bit rvc);
    unique case (sel)
      Op2Rs2:  return rs2;
      Op2Imm:  return sext32(imm);
      default: return rvc ? 64'd2 : 64'd4;
    endcase
  endfunction

  // OP / OP-IMM / LUI / AUIPC results; W forms (OP-32, OP-IMM-32) operate on the low 32 bits
  // and sign-extend (shift amounts from the low 5 bits of the second operand).
  static function bit [63:0] alu(alu_op_e op, bit word, bit [63:0] a, bit [63:0] b);
    bit [31:0] w;
    if (word) begin
      unique case (op)
        AluAdd:  w = a[31:0] + b[31:0];
        AluSub:  w = a[31:0] - b[31:0];
        AluSll:  w = a[31:0] << b[4:0];
        AluSrl:  w = a[31:0] >> b[4:0];
        AluSra:  w = $signed(a[31:0]) >>> b[4:0];
        default: w = 32'hdead_dead;  // no other W form exists
      endcase
      return sext32(w);
    end
    unique case (op)
      AluAdd:  return a + b;
      AluSub:  return a - b;
      AluSll:  return a << b[5:0];
      AluSlt:  return ($signed(a) < $signed(b)) ? 64'd1 : 64'd0;
      AluSltu: return (a < b) ? 64'd1 : 64'd0;
      AluXor:  return a ^ b;
      AluSrl:  return a >> b[5:0];
      AluSra:  return $signed(a) >>> b[5:0];
      AluOr:   return a | b;
      AluAnd:  return a & b;
      AluLui:  return b;
      default: return 64'hdead_dead_dead_dead;
    endcase
  endfunction

  // Conditional branches compare rs1 with rs2; JAL and JALR always jump.
  static function bit taken(br_op_e op, bit [63:0] a, bit [63:0] b);
    unique case (op)
      BrEq:    return a == b;
      BrNe:    return a != b;
      BrLt:    return $signed(a) < $signed(b);
      BrGe:    return $signed(a) >= $signed(b);
      BrLtu:   return a < b;
      BrGeu:   return a >= b;
      default: return 1'b1;
    endcase
  endfunction

  // Branch and JAL targets are pc + immediate; JALR is rs1 + immediate with bit 0 cleared.
  static function bit [63:0] target(br_op_e op, bit [63:0] pc, bit [63:0] rs1, bit [31:0] imm);
    if (op == BrJalr) return (rs1 + sext32(imm)) & ~64'd1;
    return pc + sext32(imm);
  endfunction

  static function bit [63:0] fallthrough(bit [63:0] pc, bit rvc);
    return pc + (rvc ? 64'd2 : 64'd4);
  endfunction

  // CSRRW with rd = x0 does not read; CSRRS/CSRRC with rs1 = x0 (or uimm = 0) do not write.
  static function bit csr_reads(csr_op_e op, bit rd_x0);
    return !(op == CsrRw && rd_x0);
  endfunction

  static function bit csr_writes(csr_op_e op, bit [4:0] rs1_field);
    return (op == CsrRw) || (rs1_field != 5'd0);
  endfunction
endclass
