// elm_decoder: decode of one fetch slot into a micro-op.
//
// Function: expands a compressed instruction (elm_rvc_expand), decodes the RV64GC instruction
//   (RISC-V unprivileged and privileged specifications) into the routing, operation, immediate and
//   register fields of uop_t, and detects illegal instructions from the full encoding. F/D
//   computational instructions are decoded by elm_decoder_fp. A fetch fault in the slot takes
//   priority: the micro-op carries the fault and no operation. The physical fields of uop_t are
//   left zero for rename. Field usage is listed in doc/units/decode_rename.rst.
// Latency: combinational.
module elm_decoder
  import elm_pkg::*;
(
    // ---- Fetch slot -----------------------------------------------------------------------------
    input  fetch_slot_t slot_i,        // instruction, prediction and fetch fault
    input  logic        fp_enabled_i,  // mstatus.FS != Off; F/D instructions are illegal otherwise
    // ---- Micro-op -------------------------------------------------------------------------------
    output uop_t        uop_o          // decoded micro-op (physical fields zero)
);

  localparam areg_t RegZero = 5'd0;
  localparam areg_t RegRa = 5'd1;
  localparam areg_t RegT0 = 5'd5;  // alternate link register

  // funct7 values of OP and OP-32.
  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [6:0] F7MulDiv = 7'b0000001;
  localparam logic [6:0] F7SfenceVma = 7'b0001001;

  // Whole-word SYSTEM instructions.
  localparam insn_t InsnEcall = 32'h0000_0073;
  localparam insn_t InsnEbreak = 32'h0010_0073;
  localparam insn_t InsnSret = 32'h1020_0073;
  localparam insn_t InsnMret = 32'h3020_0073;
  localparam insn_t InsnWfi = 32'h1050_0073;

  // funct5 (insn[31:27]) of the A extension.
  localparam logic [4:0] F5AmoAdd = 5'b00000;
  localparam logic [4:0] F5AmoSwap = 5'b00001;
  localparam logic [4:0] F5Lr = 5'b00010;
  localparam logic [4:0] F5Sc = 5'b00011;
  localparam logic [4:0] F5AmoXor = 5'b00100;
  localparam logic [4:0] F5AmoOr = 5'b01000;
  localparam logic [4:0] F5AmoAnd = 5'b01100;
  localparam logic [4:0] F5AmoMin = 5'b10000;
  localparam logic [4:0] F5AmoMax = 5'b10100;
  localparam logic [4:0] F5AmoMinu = 5'b11000;
  localparam logic [4:0] F5AmoMaxu = 5'b11100;

  // ---------------------------------------------------------------------------------------------
  // Compressed expansion and instruction fields
  // ---------------------------------------------------------------------------------------------
  insn_t         rvc_insn;
  logic          rvc_illegal;
  insn_t         insn;  // 32-bit instruction decoded
  opcode_e       opcode;
  logic    [2:0] funct3;
  logic    [6:0] funct7;
  logic    [4:0] funct5;
  areg_t         rd;
  areg_t         rs1;
  areg_t         rs2;
  logic          rd_is_link;
  logic          rs1_is_link;

  elm_rvc_expand u_rvc_expand (
      .cinsn_i  (slot_i.insn[15:0]),
      .insn_o   (rvc_insn),
      .illegal_o(rvc_illegal)
  );

  // Slot valid is handled by elm_decode; the predecoded branch kind is replaced by the decoded one.
  logic unused_slot;
  assign unused_slot = ^{slot_i.valid, slot_i.cf_kind};

  assign insn = slot_i.is_rvc ? rvc_insn : slot_i.insn;
  assign opcode = opcode_e'(insn[6:2]);
  assign funct3 = insn[14:12];
  assign funct7 = insn[31:25];
  assign funct5 = insn[31:27];
  assign rd = insn[11:7];
  assign rs1 = insn[19:15];
  assign rs2 = insn[24:20];
  assign rd_is_link = (rd == RegRa) || (rd == RegT0);
  assign rs1_is_link = (rs1 == RegRa) || (rs1 == RegT0);

  // Immediates.
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign imm_i = {{20{insn[31]}}, insn[31:20]};
  assign imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  assign imm_u = {insn[31:12], 12'b0};
  assign imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};

  // ---------------------------------------------------------------------------------------------
  // FP computational instructions
  // ---------------------------------------------------------------------------------------------
  logic        fp_illegal;
  fp_op_e      fp_op;
  fp_fmt_e     fp_fmt;
  fp_int_fmt_e fp_int_fmt;
  rm_e         fp_rm;
  reg_type_e   fp_rs1_type;
  reg_type_e   fp_rs2_type;
  reg_type_e   fp_rs3_type;
  reg_type_e   fp_rd_type;

  elm_decoder_fp u_decoder_fp (
      .insn_i      (insn),
      .illegal_o   (fp_illegal),
      .fp_op_o     (fp_op),
      .fp_fmt_o    (fp_fmt),
      .fp_int_fmt_o(fp_int_fmt),
      .rm_o        (fp_rm),
      .rs1_type_o  (fp_rs1_type),
      .rs2_type_o  (fp_rs2_type),
      .rs3_type_o  (fp_rs3_type),
      .rd_type_o   (fp_rd_type)
  );

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  uop_t dec;  // decoded fields before the fault, illegal and x0 overrides
  logic illegal;

  always_comb begin : decode
    dec            = '0;
    illegal        = 1'b0;
    dec.iq         = IqNone;
    dec.fu         = FuNone;
    dec.alu_op     = AluAdd;
    dec.br_op      = BrEq;
    dec.mul_op     = MulLow;
    dec.div_op     = DivDiv;
    dec.csr_op     = CsrRw;
    dec.mem_size   = SizeByte;
    dec.amo_op     = AmoAdd;
    dec.fp_op      = FpAdd;
    dec.fp_fmt     = FmtSingle;
    dec.fp_int_fmt = IntFmtW;
    dec.rm         = RmRne;
    dec.sys_op     = SysNone;
    dec.cf_kind    = CfNone;
    dec.op1_sel    = Op1Rs1;
    dec.op2_sel    = Op2Rs2;
    dec.rs1_type   = RegNone;
    dec.rs2_type   = RegNone;
    dec.rs3_type   = RegNone;
    dec.rd_type    = RegNone;
    dec.rs1        = rs1;
    dec.rs2        = rs2;
    dec.rs3        = insn[31:27];
    dec.rd         = rd;
    dec.exc_cause  = ExcIllegalInsn;
    unique case (opcode)
      OpLui: begin
        dec.iq      = IqInt;
        dec.fu      = FuAlu;
        dec.alu_op  = AluLui;
        dec.op2_sel = Op2Imm;
        dec.imm     = imm_u;
        dec.rd_type = RegInt;
      end
      OpAuipc: begin
        dec.iq      = IqInt;
        dec.fu      = FuAlu;
        dec.op1_sel = Op1Pc;
        dec.op2_sel = Op2Imm;
        dec.imm     = imm_u;
        dec.rd_type = RegInt;
      end
      OpJal: begin
        dec.iq      = IqInt;
        dec.fu      = FuBranch;
        dec.br_op   = BrJal;
        dec.op1_sel = Op1Pc;
        dec.op2_sel = Op2Four;
        dec.imm     = imm_j;
        dec.rd_type = RegInt;
        dec.cf_kind = rd_is_link ? CfCall : CfJump;
      end
      OpJalr: begin
        dec.iq       = IqInt;
        dec.fu       = FuBranch;
        dec.br_op    = BrJalr;
        dec.op1_sel  = Op1Pc;
        dec.op2_sel  = Op2Four;
        dec.imm      = imm_i;
        dec.rs1_type = RegInt;
        dec.rd_type  = RegInt;
        if (rd_is_link && rs1_is_link && rs1 != rd) begin
          dec.cf_kind = CfCallRet;  // pop, then push
        end else if (rd_is_link) begin
          dec.cf_kind = CfCall;
        end else if (rd == RegZero && rs1_is_link) begin
          dec.cf_kind = CfReturn;
        end else begin
          dec.cf_kind = CfIndirect;
        end
        illegal = (funct3 != 3'b000);
      end
      OpBranch: begin
        dec.iq       = IqInt;
        dec.fu       = FuBranch;
        dec.imm      = imm_b;
        dec.rs1_type = RegInt;
        dec.rs2_type = RegInt;
        dec.cf_kind  = CfCond;
        unique case (funct3)
          3'b000:  dec.br_op = BrEq;
          3'b001:  dec.br_op = BrNe;
          3'b100:  dec.br_op = BrLt;
          3'b101:  dec.br_op = BrGe;
          3'b110:  dec.br_op = BrLtu;
          3'b111:  dec.br_op = BrGeu;
          default: illegal = 1'b1;
        endcase
      end
      OpLoad: begin
        dec.iq         = IqMem;
        dec.fu         = FuLoad;
        dec.op2_sel    = Op2Imm;
        dec.imm        = imm_i;
        dec.rs1_type   = RegInt;
        dec.rd_type    = RegInt;
        dec.mem_size   = mem_size_e'(funct3[1:0]);
        dec.mem_signed = !funct3[2];
        illegal        = (funct3 == 3'b111);
      end
      OpLoadFp: begin
        dec.iq       = IqMem;
        dec.fu       = FuLoad;
        dec.op2_sel  = Op2Imm;
        dec.imm      = imm_i;
        dec.rs1_type = RegInt;
        dec.rd_type  = RegFp;
        dec.mem_size = mem_size_e'(funct3[1:0]);
        illegal      = !fp_enabled_i || (funct3 != 3'b010 && funct3 != 3'b011);
      end
      OpStore: begin
        dec.iq       = IqMem;
        dec.fu       = FuStore;
        dec.op2_sel  = Op2Imm;
        dec.imm      = imm_s;
        dec.rs1_type = RegInt;
        dec.rs2_type = RegInt;
        dec.mem_size = mem_size_e'(funct3[1:0]);
        illegal      = funct3[2];
      end
      OpStoreFp: begin
        dec.iq       = IqMem;
        dec.fu       = FuStore;
        dec.op2_sel  = Op2Imm;
        dec.imm      = imm_s;
        dec.rs1_type = RegInt;
        dec.rs2_type = RegFp;
        dec.mem_size = mem_size_e'(funct3[1:0]);
        illegal      = !fp_enabled_i || (funct3 != 3'b010 && funct3 != 3'b011);
      end
      OpMiscMem: begin
        // FENCE ignores fm/pred/succ/rs1/rd and FENCE.I ignores imm/rs1/rd, as the specification
        // requires of implementations for forward compatibility.
        unique case (funct3)
          3'b000: begin
            dec.iq       = IqMem;
            dec.fu       = FuFence;
            dec.is_fence = 1'b1;
          end
          3'b001:  dec.sys_op = SysFenceI;
          default: illegal = 1'b1;
        endcase
      end
      OpImm, OpImm32: begin
        dec.iq       = IqInt;
        dec.fu       = FuAlu;
        dec.op2_sel  = Op2Imm;
        dec.imm      = imm_i;
        dec.rs1_type = RegInt;
        dec.rd_type  = RegInt;
        dec.is_word  = (opcode == OpImm32);
        unique case (funct3)
          3'b000: dec.alu_op = AluAdd;
          3'b010: dec.alu_op = AluSlt;
          3'b011: dec.alu_op = AluSltu;
          3'b100: dec.alu_op = AluXor;
          3'b110: dec.alu_op = AluOr;
          3'b111: dec.alu_op = AluAnd;
          3'b001: begin
            dec.alu_op = AluSll;
            dec.imm    = {26'b0, insn[25:20]};
          end
          default: begin  // 101
            dec.alu_op = insn[30] ? AluSra : AluSrl;
            dec.imm    = {26'b0, insn[25:20]};
          end
        endcase
        if (opcode == OpImm32) begin
          // Only ADDIW and the word shifts exist; word shifts have a 5-bit shift amount.
          unique case (funct3)
            3'b000:  illegal = 1'b0;
            3'b001:  illegal = (funct7 != F7Base);
            3'b101:  illegal = (funct7 != F7Base) && (funct7 != F7Alt);
            default: illegal = 1'b1;
          endcase
        end else begin
          unique case (funct3)
            3'b001:  illegal = (insn[31:26] != 6'b000000);
            3'b101:  illegal = (insn[31:26] != 6'b000000) && (insn[31:26] != 6'b010000);
            default: illegal = 1'b0;
          endcase
        end
      end
      OpReg, OpReg32: begin
        dec.iq       = IqInt;
        dec.fu       = FuAlu;
        dec.rs1_type = RegInt;
        dec.rs2_type = RegInt;
        dec.rd_type  = RegInt;
        dec.is_word  = (opcode == OpReg32);
        dec.mul_op   = mul_op_e'(funct3[1:0]);
        dec.div_op   = div_op_e'(funct3[1:0]);
        unique case (funct7)
          F7Base: begin
            unique case (funct3)
              3'b000:  dec.alu_op = AluAdd;
              3'b001:  dec.alu_op = AluSll;
              3'b010:  dec.alu_op = AluSlt;
              3'b011:  dec.alu_op = AluSltu;
              3'b100:  dec.alu_op = AluXor;
              3'b101:  dec.alu_op = AluSrl;
              3'b110:  dec.alu_op = AluOr;
              default: dec.alu_op = AluAnd;
            endcase
            illegal = (opcode == OpReg32) && (funct3 != 3'b000) && (funct3 != 3'b001) &&
                      (funct3 != 3'b101);
          end
          F7Alt: begin
            dec.alu_op = (funct3 == 3'b000) ? AluSub : AluSra;
            illegal    = (funct3 != 3'b000) && (funct3 != 3'b101);
          end
          F7MulDiv: begin
            dec.fu  = funct3[2] ? FuDiv : FuMul;
            // OP-32 has only MULW (funct3 000) among the multiplies.
            illegal = (opcode == OpReg32) && !funct3[2] && (funct3 != 3'b000);
          end
          default: illegal = 1'b1;
        endcase
      end
      OpAmo: begin
        dec.iq         = IqMem;
        dec.fu         = FuAmo;
        dec.at_head    = 1'b1;
        dec.rs1_type   = RegInt;
        dec.rs2_type   = RegInt;
        dec.rd_type    = RegInt;
        dec.mem_size   = mem_size_e'(funct3[1:0]);
        dec.mem_signed = 1'b1;
        dec.aq         = insn[26];
        dec.rl         = insn[25];
        illegal        = (funct3 != 3'b010) && (funct3 != 3'b011);
        unique case (funct5)
          F5AmoAdd:  dec.amo_op = AmoAdd;
          F5AmoSwap: dec.amo_op = AmoSwap;
          F5Lr: begin
            dec.amo_op   = AmoLr;
            dec.rs2_type = RegNone;
            illegal      = illegal || (rs2 != RegZero);
          end
          F5Sc:      dec.amo_op = AmoSc;
          F5AmoXor:  dec.amo_op = AmoXor;
          F5AmoOr:   dec.amo_op = AmoOr;
          F5AmoAnd:  dec.amo_op = AmoAnd;
          F5AmoMin:  dec.amo_op = AmoMin;
          F5AmoMax:  dec.amo_op = AmoMax;
          F5AmoMinu: dec.amo_op = AmoMinu;
          F5AmoMaxu: dec.amo_op = AmoMaxu;
          default:   illegal = 1'b1;
        endcase
      end
      OpSystem: begin
        unique case (funct3)
          3'b000: begin
            if (insn == InsnEcall) begin
              dec.sys_op = SysEcall;
            end else if (insn == InsnEbreak) begin
              dec.sys_op = SysEbreak;
            end else if (insn == InsnMret) begin
              dec.sys_op = SysMret;
            end else if (insn == InsnSret) begin
              dec.sys_op = SysSret;
            end else if (insn == InsnWfi) begin
              dec.sys_op = SysWfi;
            end else if (funct7 == F7SfenceVma && rd == RegZero) begin
              // Executed at the ROB head by ALU 0 on the CSR path, which hands the virtual
              // address (rs1) and ASID (rs2) values to commit; commit performs the fence.
              dec.sys_op   = SysSfence;
              dec.iq       = IqInt;
              dec.fu       = FuCsr;
              dec.at_head  = 1'b1;
              dec.rs1_type = RegInt;
              dec.rs2_type = RegInt;
            end else begin
              illegal = 1'b1;
            end
          end
          3'b100: illegal = 1'b1;
          default: begin  // CSRRW, CSRRS, CSRRC and their immediate forms
            dec.iq       = IqInt;
            dec.fu       = FuCsr;
            dec.at_head  = 1'b1;
            dec.csr_op   = csr_op_e'(funct3[1:0]);
            dec.csr_imm  = funct3[2];
            dec.imm      = {20'b0, insn[31:20]};
            dec.rs1_type = funct3[2] ? RegNone : RegInt;
            dec.rd_type  = RegInt;
          end
        endcase
      end
      OpFp, OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        dec.iq         = IqFp;
        dec.fu         = FuFpu;
        dec.fp_op      = fp_op;
        dec.fp_fmt     = fp_fmt;
        dec.fp_int_fmt = fp_int_fmt;
        dec.rm         = fp_rm;
        dec.rs1_type   = fp_rs1_type;
        dec.rs2_type   = fp_rs2_type;
        dec.rs3_type   = fp_rs3_type;
        dec.rd_type    = fp_rd_type;
        illegal        = fp_illegal || !fp_enabled_i;
      end
      default: illegal = 1'b1;  // reserved, custom or longer-than-32-bit opcode
    endcase
    // The two low bits are 11 for every 32-bit instruction; a compressed one was expanded.
    if (slot_i.is_rvc ? rvc_illegal : (insn[1:0] != 2'b11)) begin
      illegal = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output: fetch fault first, then illegal instruction, then the decoded operation
  // ---------------------------------------------------------------------------------------------
  logic kill_op;  // the micro-op performs no operation and raises an exception

  assign kill_op = slot_i.fault || illegal;

  always_comb begin : assemble
    uop_o             = dec;
    uop_o.pc          = slot_i.pc;
    uop_o.insn        = slot_i.insn;
    uop_o.is_rvc      = slot_i.is_rvc;
    uop_o.pred_taken  = slot_i.pred_taken;
    uop_o.pred_target = slot_i.pred_target;
    uop_o.bp_meta     = slot_i.bp_meta;
    // A write to x0 is not renamed.
    if (dec.rd_type == RegInt && rd == RegZero) begin
      uop_o.rd_type = RegNone;
    end
    if (kill_op) begin
      uop_o.iq        = IqNone;
      uop_o.fu        = FuNone;
      uop_o.at_head   = 1'b0;
      uop_o.sys_op    = SysNone;
      uop_o.is_fence  = 1'b0;
      uop_o.cf_kind   = CfNone;
      uop_o.rs1_type  = RegNone;
      uop_o.rs2_type  = RegNone;
      uop_o.rs3_type  = RegNone;
      uop_o.rd_type   = RegNone;
      uop_o.exc_valid = 1'b1;
      uop_o.exc_cause = slot_i.fault ? slot_i.fault_cause : ExcIllegalInsn;
      uop_o.exc_hi    = slot_i.fault && slot_i.fault_hi;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for every slot
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Queue of each functional unit (doc/units/decode_rename.rst, "Field usage").
  function automatic iq_e fu_queue(fu_e fu);
    unique case (fu)
      FuAlu, FuBranch, FuMul, FuDiv, FuCsr: return IqInt;
      FuLoad, FuStore, FuAmo, FuFence:      return IqMem;
      FuFpu:                                return IqFp;
      default:                              return IqNone;
    endcase
  endfunction

  always_comb begin : chk_uop
    if (!$isunknown({slot_i.insn, slot_i.is_rvc, slot_i.fault, fp_enabled_i})) begin
      a_known :
      assert (!$isunknown(
          {
            uop_o.iq,
            uop_o.fu,
            uop_o.exc_valid,
            uop_o.rd_type,
            uop_o.rs1_type,
            uop_o.rs2_type,
            uop_o.rs3_type
          }
      ))
      else $error("elm_decoder: routing unknown with a known slot");
      a_fu_queue :
      assert (uop_o.iq == fu_queue(uop_o.fu))
      else $error("elm_decoder: functional unit and issue queue disagree");
      a_x0_not_renamed :
      assert ((uop_o.rd_type != RegInt) || (uop_o.rd != RegZero))
      else $error("elm_decoder: x0 as an integer destination");
      // An exception carries no operation and no register operand.
      a_exc_no_operands :
      assert (!uop_o.exc_valid || ((uop_o.iq == IqNone) && (uop_o.rd_type == RegNone) &&
                                   (uop_o.rs1_type == RegNone) && (uop_o.rs2_type == RegNone) &&
                                   (uop_o.rs3_type == RegNone)))
      else $error("elm_decoder: exception with an operation or register operands");
      a_fault_cause :
      assert (!slot_i.fault || (uop_o.exc_valid && (uop_o.exc_cause == slot_i.fault_cause)))
      else $error("elm_decoder: fetch fault lost or with another cause");
      a_illegal_cause :
      assert (slot_i.fault || !uop_o.exc_valid || (uop_o.exc_cause == ExcIllegalInsn))
      else $error("elm_decoder: exception without fetch fault is not illegal instruction");
      // With mstatus.FS = Off nothing reads or writes an FP register.
      a_fp_disabled :
      assert (fp_enabled_i || ((uop_o.iq != IqFp) && (uop_o.rd_type != RegFp) &&
                               (uop_o.rs1_type != RegFp) && (uop_o.rs2_type != RegFp) &&
                               (uop_o.rs3_type != RegFp)))
      else $error("elm_decoder: FP operation or register with FP disabled");
      a_rvc_illegal :
      assert (!slot_i.is_rvc || !rvc_illegal || uop_o.exc_valid)
      else $error("elm_decoder: reserved compressed encoding decoded as legal");
    end
  end
`endif

endmodule : elm_decoder
