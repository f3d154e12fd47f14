// elm_rvc_expand: expansion of a 16-bit RV64C instruction into its 32-bit equivalent.
//
// Function: insn_o is the 32-bit RV64GC instruction that performs the same operation as the
//   compressed parcel cinsn_i (RISC-V unprivileged specification, "C" Standard Extension).
//   Reserved encodings (including the all-zero parcel) set illegal_o; HINT encodings are legal
//   and expand to the base instruction that writes x0. Encodings of other extensions (Zcb) are
//   illegal.
// Latency: combinational.
module elm_rvc_expand
  import elm_pkg::*;
(
    // ---- Compressed instruction -----------------------------------------------------------------
    input  logic  [15:0] cinsn_i,   // compressed parcel (bits [1:0] != 2'b11)
    // ---- Expanded instruction -------------------------------------------------------------------
    output insn_t        insn_o,    // 32-bit equivalent (don't care when illegal_o)
    output logic         illegal_o  // reserved or unsupported encoding
);

  // Register fields.
  localparam areg_t RegZero = 5'd0;
  localparam areg_t RegRa = 5'd1;
  localparam areg_t RegSp = 5'd2;

  // Quadrants (bits [1:0]).
  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;

  // Function codes of the base instructions produced.
  localparam logic [2:0] F3Add = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Double = 3'b011;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3Srl = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;
  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;

  // ---------------------------------------------------------------------------------------------
  // Encoders of the 32-bit formats
  // ---------------------------------------------------------------------------------------------
  function automatic insn_t enc_r(logic [6:0] f7, areg_t f_rs2, areg_t f_rs1, logic [2:0] f3,
                                  areg_t f_rd, opcode_e op);
    return {f7, f_rs2, f_rs1, f3, f_rd, op, 2'b11};
  endfunction

  function automatic insn_t enc_i(logic [11:0] imm, areg_t f_rs1, logic [2:0] f3, areg_t f_rd,
                                  opcode_e op);
    return {imm, f_rs1, f3, f_rd, op, 2'b11};
  endfunction

  function automatic insn_t enc_s(logic [11:0] imm, areg_t f_rs2, areg_t f_rs1, logic [2:0] f3,
                                  opcode_e op);
    return {imm[11:5], f_rs2, f_rs1, f3, imm[4:0], op, 2'b11};
  endfunction

  // Bit 0 of a branch or jump offset is always zero and not encoded.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic insn_t enc_b(logic [12:0] imm, areg_t f_rs2, areg_t f_rs1, logic [2:0] f3);
    return {imm[12], imm[10:5], f_rs2, f_rs1, f3, imm[4:1], imm[11], OpBranch, 2'b11};
  endfunction

  function automatic insn_t enc_j(logic [20:0] imm, areg_t f_rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], f_rd, OpJal, 2'b11};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic insn_t enc_u(logic [19:0] imm, areg_t f_rd, opcode_e op);
    return {imm, f_rd, op, 2'b11};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fields of the compressed formats
  // ---------------------------------------------------------------------------------------------
  logic  [ 2:0] funct3;
  areg_t        rd_full;  // rd/rs1 of CR, CI, CSS formats
  areg_t        rs2_full;  // rs2 of CR, CSS formats
  areg_t        rd_prime;  // rd'/rs1' (bits [9:7]) of CL, CS, CA, CB formats
  areg_t        rs2_prime;  // rd'/rs2' (bits [4:2]) of CIW, CL, CS, CA formats
  logic  [11:0] imm6_sext;  // CI immediate {insn[12], insn[6:2]}, sign-extended
  logic  [ 5:0] shamt;  // CI shift amount
  logic  [11:0] addi4spn_imm;  // CIW zero-extended scaled immediate
  logic  [11:0] lw_imm;  // CL/CS word offset
  logic  [11:0] ld_imm;  // CL/CS doubleword offset
  logic  [11:0] lwsp_imm;  // CI word offset from sp
  logic  [11:0] ldsp_imm;  // CI doubleword offset from sp
  logic  [11:0] swsp_imm;  // CSS word offset from sp
  logic  [11:0] sdsp_imm;  // CSS doubleword offset from sp
  logic  [11:0] addi16sp_imm;  // CI sp adjustment
  logic  [19:0] lui_imm;  // CI upper immediate
  logic  [20:0] j_imm;  // CJ offset
  logic  [12:0] b_imm;  // CB offset

  assign funct3 = cinsn_i[15:13];
  assign rd_full = cinsn_i[11:7];
  assign rs2_full = cinsn_i[6:2];
  assign rd_prime = {2'b01, cinsn_i[9:7]};
  assign rs2_prime = {2'b01, cinsn_i[4:2]};
  assign imm6_sext = {{6{cinsn_i[12]}}, cinsn_i[12], cinsn_i[6:2]};
  assign shamt = {cinsn_i[12], cinsn_i[6:2]};
  assign addi4spn_imm = {2'b00, cinsn_i[10:7], cinsn_i[12:11], cinsn_i[5], cinsn_i[6], 2'b00};
  assign lw_imm = {5'b0, cinsn_i[5], cinsn_i[12:10], cinsn_i[6], 2'b00};
  assign ld_imm = {4'b0, cinsn_i[6:5], cinsn_i[12:10], 3'b000};
  assign lwsp_imm = {4'b0, cinsn_i[3:2], cinsn_i[12], cinsn_i[6:4], 2'b00};
  assign ldsp_imm = {3'b0, cinsn_i[4:2], cinsn_i[12], cinsn_i[6:5], 3'b000};
  assign swsp_imm = {4'b0, cinsn_i[8:7], cinsn_i[12:9], 2'b00};
  assign sdsp_imm = {3'b0, cinsn_i[9:7], cinsn_i[12:10], 3'b000};
  assign addi16sp_imm = {
    {3{cinsn_i[12]}}, cinsn_i[4:3], cinsn_i[5], cinsn_i[2], cinsn_i[6], 4'b0000
  };
  assign lui_imm = {{14{cinsn_i[12]}}, cinsn_i[12], cinsn_i[6:2]};
  assign j_imm = {
    {10{cinsn_i[12]}},
    cinsn_i[8],
    cinsn_i[10:9],
    cinsn_i[6],
    cinsn_i[7],
    cinsn_i[2],
    cinsn_i[11],
    cinsn_i[5:3],
    1'b0
  };
  assign b_imm = {{5{cinsn_i[12]}}, cinsn_i[6:5], cinsn_i[2], cinsn_i[11:10], cinsn_i[4:3], 1'b0};

  // ---------------------------------------------------------------------------------------------
  // Expansion
  // ---------------------------------------------------------------------------------------------
  always_comb begin : expand
    insn_o    = '0;
    illegal_o = 1'b0;
    unique case (cinsn_i[1:0])
      // ---- Quadrant 0 ----
      QuadC0: begin
        unique case (funct3)
          3'b000: begin  // C.ADDI4SPN (zero immediate, including the all-zero parcel: reserved)
            insn_o    = enc_i(addi4spn_imm, RegSp, F3Add, rs2_prime, OpImm);
            illegal_o = (addi4spn_imm == '0);
          end
          3'b001:  insn_o = enc_i(ld_imm, rd_prime, F3Double, rs2_prime, OpLoadFp);  // C.FLD
          3'b010:  insn_o = enc_i(lw_imm, rd_prime, F3Word, rs2_prime, OpLoad);  // C.LW
          3'b011:  insn_o = enc_i(ld_imm, rd_prime, F3Double, rs2_prime, OpLoad);  // C.LD
          3'b101:  insn_o = enc_s(ld_imm, rs2_prime, rd_prime, F3Double, OpStoreFp);  // C.FSD
          3'b110:  insn_o = enc_s(lw_imm, rs2_prime, rd_prime, F3Word, OpStore);  // C.SW
          3'b111:  insn_o = enc_s(ld_imm, rs2_prime, rd_prime, F3Double, OpStore);  // C.SD
          default: illegal_o = 1'b1;  // 100: reserved
        endcase
      end
      // ---- Quadrant 1 ----
      QuadC1: begin
        unique case (funct3)
          3'b000:  insn_o = enc_i(imm6_sext, rd_full, F3Add, rd_full, OpImm);  // C.ADDI, C.NOP
          3'b001: begin  // C.ADDIW (rd = x0 reserved)
            insn_o    = enc_i(imm6_sext, rd_full, F3Add, rd_full, OpImm32);
            illegal_o = (rd_full == RegZero);
          end
          3'b010:  insn_o = enc_i(imm6_sext, RegZero, F3Add, rd_full, OpImm);  // C.LI
          3'b011: begin
            if (rd_full == RegSp) begin  // C.ADDI16SP (zero immediate reserved)
              insn_o    = enc_i(addi16sp_imm, RegSp, F3Add, RegSp, OpImm);
              illegal_o = (addi16sp_imm == '0);
            end else begin  // C.LUI (zero immediate reserved)
              insn_o    = enc_u(lui_imm, rd_full, OpLui);
              illegal_o = (shamt == '0);
            end
          end
          3'b100: begin
            unique case (cinsn_i[11:10])
              2'b00: insn_o = enc_i({F7Base[6:1], shamt}, rd_prime, F3Srl, rd_prime, OpImm);
              2'b01: insn_o = enc_i({F7Alt[6:1], shamt}, rd_prime, F3Srl, rd_prime, OpImm);
              2'b10: insn_o = enc_i(imm6_sext, rd_prime, F3And, rd_prime, OpImm);  // C.ANDI
              default: begin
                unique case ({
                  cinsn_i[12], cinsn_i[6:5]
                })
                  3'b000:  insn_o = enc_r(F7Alt, rs2_prime, rd_prime, F3Add, rd_prime, OpReg);
                  3'b001:  insn_o = enc_r(F7Base, rs2_prime, rd_prime, F3Xor, rd_prime, OpReg);
                  3'b010:  insn_o = enc_r(F7Base, rs2_prime, rd_prime, F3Or, rd_prime, OpReg);
                  3'b011:  insn_o = enc_r(F7Base, rs2_prime, rd_prime, F3And, rd_prime, OpReg);
                  3'b100:  insn_o = enc_r(F7Alt, rs2_prime, rd_prime, F3Add, rd_prime, OpReg32);
                  3'b101:  insn_o = enc_r(F7Base, rs2_prime, rd_prime, F3Add, rd_prime, OpReg32);
                  default: illegal_o = 1'b1;  // reserved (Zcb in later specifications)
                endcase
              end
            endcase
          end
          3'b101:  insn_o = enc_j(j_imm, RegZero);  // C.J
          3'b110:  insn_o = enc_b(b_imm, RegZero, rd_prime, F3Beq);  // C.BEQZ
          default: insn_o = enc_b(b_imm, RegZero, rd_prime, F3Bne);  // C.BNEZ
        endcase
      end
      // ---- Quadrant 2 ----
      QuadC2: begin
        unique case (funct3)
          3'b000:  insn_o = enc_i({6'b0, shamt}, rd_full, F3Sll, rd_full, OpImm);  // C.SLLI
          3'b001:  insn_o = enc_i(ldsp_imm, RegSp, F3Double, rd_full, OpLoadFp);  // C.FLDSP
          3'b010: begin  // C.LWSP (rd = x0 reserved)
            insn_o    = enc_i(lwsp_imm, RegSp, F3Word, rd_full, OpLoad);
            illegal_o = (rd_full == RegZero);
          end
          3'b011: begin  // C.LDSP (rd = x0 reserved)
            insn_o    = enc_i(ldsp_imm, RegSp, F3Double, rd_full, OpLoad);
            illegal_o = (rd_full == RegZero);
          end
          3'b100: begin
            if (!cinsn_i[12]) begin
              if (rs2_full == RegZero) begin  // C.JR (rs1 = x0 reserved)
                insn_o    = enc_i(12'd0, rd_full, F3Add, RegZero, OpJalr);
                illegal_o = (rd_full == RegZero);
              end else begin  // C.MV
                insn_o = enc_r(F7Base, rs2_full, RegZero, F3Add, rd_full, OpReg);
              end
            end else begin
              if (rs2_full == RegZero && rd_full == RegZero) begin  // C.EBREAK
                insn_o = 32'h0010_0073;
              end else if (rs2_full == RegZero) begin  // C.JALR
                insn_o = enc_i(12'd0, rd_full, F3Add, RegRa, OpJalr);
              end else begin  // C.ADD
                insn_o = enc_r(F7Base, rs2_full, rd_full, F3Add, rd_full, OpReg);
              end
            end
          end
          3'b101:  insn_o = enc_s(sdsp_imm, rs2_full, RegSp, F3Double, OpStoreFp);  // C.FSDSP
          3'b110:  insn_o = enc_s(swsp_imm, rs2_full, RegSp, F3Word, OpStore);  // C.SWSP
          default: insn_o = enc_s(sdsp_imm, rs2_full, RegSp, F3Double, OpStore);  // C.SDSP
        endcase
      end
      default: illegal_o = 1'b1;  // 2'b11 is not a compressed instruction
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for every parcel
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Base opcodes an RV64C instruction expands to.
  function automatic logic rvc_target_opcode(opcode_e op);
    unique case (op)
      OpLoad, OpLoadFp, OpImm, OpImm32, OpStore, OpStoreFp, OpReg, OpReg32, OpLui, OpBranch,
      OpJalr, OpJal, OpSystem:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin : chk_expand
    if (!$isunknown(cinsn_i)) begin
      a_known :
      assert (!$isunknown(illegal_o) && (illegal_o || !$isunknown(insn_o)))
      else $error("elm_rvc_expand: output unknown with a known parcel");
      a_not_compressed :
      assert ((cinsn_i[1:0] != 2'b11) || illegal_o)
      else $error("elm_rvc_expand: a 32-bit parcel expanded as legal");
      a_zero_parcel :
      assert ((cinsn_i != '0) || illegal_o)
      else $error("elm_rvc_expand: the all-zero parcel expanded as legal");
      // A legal expansion is a 32-bit encoding of a base opcode the C extension maps to.
      a_insn_32bit :
      assert (illegal_o || (insn_o[1:0] == 2'b11))
      else $error("elm_rvc_expand: expansion is not a 32-bit encoding");
      a_insn_opcode :
      assert (illegal_o || rvc_target_opcode(opcode_e'(insn_o[6:2])))
      else $error("elm_rvc_expand: expansion has an opcode the C extension does not produce");
    end
  end
`endif

endmodule : elm_rvc_expand
