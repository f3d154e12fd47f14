// dec_tb_ref: reference decoder of RV64GC instructions (32-bit forms), written from the RISC-V
// unprivileged specification (RV64I, M, A, F, D, Zicsr, Zifencei: the opcode map and the
// instruction listings) and the privileged specification (ECALL, EBREAK, MRET, SRET, WFI,
// SFENCE.VMA), with the micro-op field usage of doc/units/decode_rename.rst ("Decoding rules",
// "Field usage"). decode() gives the expected micro-op as a dec_tb_exp_t: each field group has a
// care bit; a group the specification leaves open is not compared.
class dec_tb_ref;
  // Major opcodes (insn[6:0]).
  localparam bit [6:0] OLoad = 7'b0000011;
  localparam bit [6:0] OLoadFp = 7'b0000111;
  localparam bit [6:0] OMiscMem = 7'b0001111;
  localparam bit [6:0] OImm = 7'b0010011;
  localparam bit [6:0] OAuipc = 7'b0010111;
  localparam bit [6:0] OImm32 = 7'b0011011;
  localparam bit [6:0] OStore = 7'b0100011;
  localparam bit [6:0] OStoreFp = 7'b0100111;
  localparam bit [6:0] OAmo = 7'b0101111;
  localparam bit [6:0] OReg = 7'b0110011;
  localparam bit [6:0] OLui = 7'b0110111;
  localparam bit [6:0] OReg32 = 7'b0111011;
  localparam bit [6:0] OMadd = 7'b1000011;
  localparam bit [6:0] OMsub = 7'b1000111;
  localparam bit [6:0] ONmsub = 7'b1001011;
  localparam bit [6:0] ONmadd = 7'b1001111;
  localparam bit [6:0] OFp = 7'b1010011;
  localparam bit [6:0] OBranch = 7'b1100011;
  localparam bit [6:0] OJalr = 7'b1100111;
  localparam bit [6:0] OJal = 7'b1101111;
  localparam bit [6:0] OSystem = 7'b1110011;

  static function bit [31:0] imm_i(bit [31:0] i);
    return {{20{i[31]}}, i[31:20]};
  endfunction
  static function bit [31:0] imm_s(bit [31:0] i);
    return {{20{i[31]}}, i[31:25], i[11:7]};
  endfunction
  static function bit [31:0] imm_b(bit [31:0] i);
    return {{19{i[31]}}, i[31], i[7], i[30:25], i[11:8], 1'b0};
  endfunction
  static function bit [31:0] imm_u(bit [31:0] i);
    return {i[31:12], 12'h0};
  endfunction
  static function bit [31:0] imm_j(bit [31:0] i);
    return {{11{i[31]}}, i[31], i[19:12], i[20], i[30:21], 1'b0};
  endfunction

  // Nothing compared, no operation, no registers.
  static function dec_tb_exp_t blank();
    dec_tb_exp_t e;
    e.illegal = 0;
    e.exc_open = 0;
    e.rm_exact = 0;
    e.iq = IqNone;
    e.fu = FuNone;
    e.c_at_head = 0;
    e.at_head = 0;
    e.c_alu = 0;
    e.alu_op = AluAdd;
    e.c_br = 0;
    e.br_op = BrEq;
    e.c_mul = 0;
    e.mul_op = MulLow;
    e.c_div = 0;
    e.div_op = DivDiv;
    e.c_word = 0;
    e.is_word = 0;
    e.c_csr = 0;
    e.csr_op = CsrRw;
    e.csr_imm = 0;
    e.c_mem = 0;
    e.mem_size = SizeByte;
    e.c_sign = 0;
    e.mem_signed = 0;
    e.c_amo = 0;
    e.amo_op = AmoAdd;
    e.aq = 0;
    e.rl = 0;
    e.c_fp = 0;
    e.fp_op = FpAdd;
    e.fp_fmt = FmtSingle;
    e.c_ifmt = 0;
    e.fp_int_fmt = IntFmtW;
    e.c_rm = 0;
    e.rm = RmRne;
    e.sys_op = SysNone;
    e.is_fence = 0;
    e.cf_kind = CfNone;
    e.cf_open = 0;
    e.c_ops = 0;
    e.op1 = Op1Rs1;
    e.op2 = Op2Rs2;
    e.c_imm = 0;
    e.imm = '0;
    e.rs1_type = RegNone;
    e.rs1 = '0;
    e.rs1_num_care = 0;
    e.rs2_type = RegNone;
    e.rs2 = '0;
    e.rs3_type = RegNone;
    e.rs3 = '0;
    e.rd_type = RegNone;
    e.rd = '0;
    return e;
  endfunction

  static function bit is_link(bit [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // Integer destination: none for x0.
  static function void int_rd(ref dec_tb_exp_t e, input bit [4:0] rd);
    e.rd_type = (rd == 0) ? RegNone : RegInt;
    e.rd = rd;
  endfunction

  static function void set_rs(ref dec_tb_exp_t e, input int n, input reg_type_e t,
                              input bit [4:0] r);
    unique case (n)
      1: begin
        e.rs1_type = t;
        e.rs1 = r;
      end
      2: begin
        e.rs2_type = t;
        e.rs2 = r;
      end
      default: begin
        e.rs3_type = t;
        e.rs3 = r;
      end
    endcase
  endfunction

  static function void alu(ref dec_tb_exp_t e, input alu_op_e op, input bit word);
    e.iq = IqInt;
    e.fu = FuAlu;
    e.c_alu = 1'b1;
    e.alu_op = op;
    e.c_word = 1'b1;
    e.is_word = word;
  endfunction

  static function dec_tb_exp_t illegal();
    dec_tb_exp_t e = blank();
    e.illegal = 1'b1;
    e.iq = IqNone;
    e.fu = FuNone;
    return e;
  endfunction

  // Rounding mode field of an instruction that rounds: legal unless 101 or 110.
  static function bit rm_ok(bit [2:0] rm);
    return rm != 3'b101 && rm != 3'b110;
  endfunction

  // Floating-point computational instructions (OP-FP and the four FMA opcodes).
  static function dec_tb_exp_t decode_fp(bit [31:0] i);
    dec_tb_exp_t e = blank();
    bit [4:0] f5 = i[31:27];
    bit [1:0] fmt = i[26:25];
    bit [2:0] rm = i[14:12];
    bit [4:0] r2 = i[24:20];
    bit rounds = 1'b0;
    e.iq = IqFp;
    e.fu = FuFpu;
    e.c_fp = 1'b1;
    e.fp_fmt = fmt[0] ? FmtDouble : FmtSingle;
    e.rd_type = RegFp;
    e.rd = i[11:7];
    if (fmt[1]) return illegal();  // H and Q formats
    if (i[6:0] != OFp) begin
      unique case (i[6:0])
        OMadd:   e.fp_op = FpMadd;
        OMsub:   e.fp_op = FpMsub;
        ONmsub:  e.fp_op = FpNmsub;
        default: e.fp_op = FpNmadd;
      endcase
      set_rs(e, 1, RegFp, i[19:15]);
      set_rs(e, 2, RegFp, r2);
      set_rs(e, 3, RegFp, i[31:27]);
      rounds = 1'b1;
    end else begin
      unique case (f5)
        5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
          e.fp_op = (f5 == 5'b00000) ? FpAdd : (f5 == 5'b00001) ? FpSub :
              (f5 == 5'b00010) ? FpMul : FpDiv;
          set_rs(e, 1, RegFp, i[19:15]);
          set_rs(e, 2, RegFp, r2);
          rounds = 1'b1;
        end
        5'b01011: begin
          if (r2 != 0) return illegal();
          e.fp_op = FpSqrt;
          set_rs(e, 1, RegFp, i[19:15]);
          rounds = 1'b1;
        end
        5'b00100: begin
          if (rm > 3'b010) return illegal();
          e.fp_op = (rm == 3'b000) ? FpSgnj : (rm == 3'b001) ? FpSgnjn : FpSgnjx;
          set_rs(e, 1, RegFp, i[19:15]);
          set_rs(e, 2, RegFp, r2);
        end
        5'b00101: begin
          if (rm > 3'b001) return illegal();
          e.fp_op = rm[0] ? FpMax : FpMin;
          set_rs(e, 1, RegFp, i[19:15]);
          set_rs(e, 2, RegFp, r2);
        end
        5'b01000: begin  // FCVT.S.D (fmt S, rs2 = D) and FCVT.D.S (fmt D, rs2 = S)
          if (r2 != (fmt[0] ? 5'd0 : 5'd1)) return illegal();
          e.fp_op = FpCvtFF;
          set_rs(e, 1, RegFp, i[19:15]);
          rounds = !fmt[0];
          e.rm_exact = fmt[0];
        end
        5'b10100: begin
          if (rm > 3'b010) return illegal();
          e.fp_op = (rm == 3'b010) ? FpEq : (rm == 3'b001) ? FpLt : FpLe;
          set_rs(e, 1, RegFp, i[19:15]);
          set_rs(e, 2, RegFp, r2);
          int_rd(e, i[11:7]);
        end
        5'b11100: begin
          if (r2 != 0 || rm > 3'b001) return illegal();
          e.fp_op = rm[0] ? FpClass : FpMvFX;
          set_rs(e, 1, RegFp, i[19:15]);
          int_rd(e, i[11:7]);
        end
        5'b11000: begin  // FCVT.{W,WU,L,LU}.fmt
          if (r2 > 5'd3) return illegal();
          e.fp_op = FpCvtFI;
          e.c_ifmt = 1'b1;
          e.fp_int_fmt = fp_int_fmt_e'(r2[1:0]);
          set_rs(e, 1, RegFp, i[19:15]);
          int_rd(e, i[11:7]);
          rounds = 1'b1;
        end
        5'b11010: begin  // FCVT.fmt.{W,WU,L,LU}
          if (r2 > 5'd3) return illegal();
          e.fp_op = FpCvtIF;
          e.c_ifmt = 1'b1;
          e.fp_int_fmt = fp_int_fmt_e'(r2[1:0]);
          set_rs(e, 1, RegInt, i[19:15]);
          // FCVT.D.W and FCVT.D.WU are exact: whether they check rm is left open.
          rounds = !(fmt[0] && !r2[1]);
          e.rm_exact = !rounds;
        end
        5'b11110: begin
          if (r2 != 0 || rm != 3'b000) return illegal();
          e.fp_op = FpMvXF;
          set_rs(e, 1, RegInt, i[19:15]);
        end
        default: return illegal();
      endcase
    end
    if (rounds) begin
      if (!rm_ok(rm)) return illegal();
      e.c_rm = 1'b1;
      e.rm   = rm_e'(rm);
    end
    return e;
  endfunction

  // The expected micro-op of a 32-bit instruction (i[1:0] == 2'b11).
  static function dec_tb_exp_t decode(bit [31:0] i, bit fp_enabled);
    dec_tb_exp_t e = blank();
    bit [2:0] f3 = i[14:12];
    bit [6:0] f7 = i[31:25];
    bit [4:0] rd = i[11:7];
    bit [4:0] rs1 = i[19:15];
    bit [4:0] rs2 = i[24:20];
    e.iq = IqNone;
    e.fu = FuNone;
    e.sys_op = SysNone;
    e.cf_kind = CfNone;
    e.c_at_head = 1'b1;
    unique case (i[6:0])
      OLui: begin
        alu(e, AluLui, 1'b0);
        e.c_word = 1'b0;
        e.c_imm = 1'b1;
        e.imm = imm_u(i);
        int_rd(e, rd);
      end
      OAuipc: begin
        alu(e, AluAdd, 1'b0);
        e.c_word = 1'b0;
        e.c_ops = 1'b1;
        e.op1 = Op1Pc;
        e.op2 = Op2Imm;
        e.c_imm = 1'b1;
        e.imm = imm_u(i);
        int_rd(e, rd);
      end
      OImm, OImm32: begin
        bit w = (i[6:0] == OImm32);
        alu_op_e op;
        e.c_imm = 1'b1;
        e.imm   = imm_i(i);
        unique case (f3)
          3'b000: op = AluAdd;
          3'b010: op = AluSlt;
          3'b011: op = AluSltu;
          3'b100: op = AluXor;
          3'b110: op = AluOr;
          3'b111: op = AluAnd;
          3'b001: begin
            if (w ? (f7 != 0) : (i[31:26] != 0)) return illegal();
            op = AluSll;
            e.imm = w ? {27'h0, i[24:20]} : {26'h0, i[25:20]};
          end
          default: begin
            if (w ? (f7 != 7'b0000000 && f7 != 7'b0100000) :
                (i[31:26] != 6'b000000 && i[31:26] != 6'b010000)) begin
              return illegal();
            end
            op = i[30] ? AluSra : AluSrl;
            e.imm = w ? {27'h0, i[24:20]} : {26'h0, i[25:20]};
          end
        endcase
        if (w && !(f3 inside {3'b000, 3'b001, 3'b101})) return illegal();
        alu(e, op, w);
        e.c_ops = 1'b1;
        e.op1   = Op1Rs1;
        e.op2   = Op2Imm;
        set_rs(e, 1, RegInt, rs1);
        int_rd(e, rd);
      end
      OReg, OReg32: begin
        bit w = (i[6:0] == OReg32);
        if (f7 == 7'b0000001) begin
          if (w && f3 inside {3'b001, 3'b010, 3'b011}) return illegal();
          e.iq = IqInt;
          e.c_word = 1'b1;
          e.is_word = w;
          if (!f3[2]) begin
            e.fu = FuMul;
            e.c_mul = 1'b1;
            e.mul_op = mul_op_e'(f3[1:0]);
          end else begin
            e.fu = FuDiv;
            e.c_div = 1'b1;
            e.div_op = div_op_e'(f3[1:0]);
          end
        end else begin
          alu_op_e op;
          if (f7 == 7'b0000000) begin
            unique case (f3)
              3'b000:  op = AluAdd;
              3'b001:  op = AluSll;
              3'b010:  op = AluSlt;
              3'b011:  op = AluSltu;
              3'b100:  op = AluXor;
              3'b101:  op = AluSrl;
              3'b110:  op = AluOr;
              default: op = AluAnd;
            endcase
            if (w && !(f3 inside {3'b000, 3'b001, 3'b101})) return illegal();
          end else if (f7 == 7'b0100000 && f3 == 3'b000) begin
            op = AluSub;
          end else if (f7 == 7'b0100000 && f3 == 3'b101) begin
            op = AluSra;
          end else begin
            return illegal();
          end
          alu(e, op, w);
          e.c_ops = 1'b1;
          e.op1   = Op1Rs1;
          e.op2   = Op2Rs2;
        end
        set_rs(e, 1, RegInt, rs1);
        set_rs(e, 2, RegInt, rs2);
        int_rd(e, rd);
      end
      OJal: begin
        e.iq = IqInt;
        e.fu = FuBranch;
        e.c_br = 1'b1;
        e.br_op = BrJal;
        e.c_ops = 1'b1;
        e.op1 = Op1Pc;
        e.op2 = Op2Four;
        e.c_imm = 1'b1;
        e.imm = imm_j(i);
        int_rd(e, rd);
        // A JAL that links to a register other than x1 or x5 is left open by the unit
        // document (a direct jump, or the other kinds).
        e.cf_kind = is_link(rd) ? CfCall : CfJump;
        e.cf_open = !is_link(rd) && rd != 0;
      end
      OJalr: begin
        if (f3 != 0) return illegal();
        e.iq = IqInt;
        e.fu = FuBranch;
        e.c_br = 1'b1;
        e.br_op = BrJalr;
        e.c_ops = 1'b1;
        e.op1 = Op1Pc;
        e.op2 = Op2Four;
        e.c_imm = 1'b1;
        e.imm = imm_i(i);
        set_rs(e, 1, RegInt, rs1);
        int_rd(e, rd);
        // Return-address stack hints of JALR (unprivileged ISA, JALR): rd and rs1 both link
        // registers and different is pop-then-push; rd a link register otherwise is a push.
        if (is_link(rd) && is_link(rs1) && rd != rs1) e.cf_kind = CfCallRet;
        else e.cf_kind = is_link(rd) ? CfCall : (rd == 0 && is_link(rs1)) ? CfReturn : CfIndirect;
      end
      OBranch: begin
        if (f3 inside {3'b010, 3'b011}) return illegal();
        e.iq   = IqInt;
        e.fu   = FuBranch;
        e.c_br = 1'b1;
        unique case (f3)
          3'b000:  e.br_op = BrEq;
          3'b001:  e.br_op = BrNe;
          3'b100:  e.br_op = BrLt;
          3'b101:  e.br_op = BrGe;
          3'b110:  e.br_op = BrLtu;
          default: e.br_op = BrGeu;
        endcase
        e.c_imm = 1'b1;
        e.imm   = imm_b(i);
        set_rs(e, 1, RegInt, rs1);
        set_rs(e, 2, RegInt, rs2);
        e.cf_kind = CfCond;
      end
      OLoad, OLoadFp: begin
        bit fp = (i[6:0] == OLoadFp);
        if (fp ? !(f3 inside {3'b010, 3'b011}) || !fp_enabled : (f3 == 3'b111)) return illegal();
        e.iq = IqMem;
        e.fu = FuLoad;
        e.c_mem = 1'b1;
        e.mem_size = mem_size_e'(f3[1:0]);
        e.c_sign = !fp;
        e.mem_signed = !f3[2];
        e.c_imm = 1'b1;
        e.imm = imm_i(i);
        set_rs(e, 1, RegInt, rs1);
        if (fp) begin
          e.rd_type = RegFp;
          e.rd = rd;
        end else begin
          int_rd(e, rd);
        end
      end
      OStore, OStoreFp: begin
        bit fp = (i[6:0] == OStoreFp);
        if (fp ? !(f3 inside {3'b010, 3'b011}) || !fp_enabled : f3[2]) return illegal();
        e.iq = IqMem;
        e.fu = FuStore;
        e.c_mem = 1'b1;
        e.mem_size = mem_size_e'(f3[1:0]);
        e.c_imm = 1'b1;
        e.imm = imm_s(i);
        set_rs(e, 1, RegInt, rs1);
        set_rs(e, 2, fp ? RegFp : RegInt, rs2);
      end
      OAmo: begin
        bit [4:0] f5 = i[31:27];
        if (!(f3 inside {3'b010, 3'b011})) return illegal();
        unique case (f5)
          5'b00010: e.amo_op = AmoLr;
          5'b00011: e.amo_op = AmoSc;
          5'b00001: e.amo_op = AmoSwap;
          5'b00000: e.amo_op = AmoAdd;
          5'b00100: e.amo_op = AmoXor;
          5'b01100: e.amo_op = AmoAnd;
          5'b01000: e.amo_op = AmoOr;
          5'b10000: e.amo_op = AmoMin;
          5'b10100: e.amo_op = AmoMax;
          5'b11000: e.amo_op = AmoMinu;
          5'b11100: e.amo_op = AmoMaxu;
          default:  return illegal();
        endcase
        if (f5 == 5'b00010 && rs2 != 0) return illegal();
        e.iq = IqMem;
        e.fu = FuAmo;
        e.at_head = 1'b1;
        e.c_amo = 1'b1;
        e.aq = i[26];
        e.rl = i[25];
        e.c_mem = 1'b1;
        e.mem_size = f3[0] ? SizeDouble : SizeWord;
        set_rs(e, 1, RegInt, rs1);
        if (f5 != 5'b00010) set_rs(e, 2, RegInt, rs2);
        int_rd(e, rd);
      end
      OMiscMem: begin
        if (f3 == 3'b000) begin
          e.iq = IqMem;
          e.fu = FuFence;
          e.is_fence = 1'b1;
          e.c_at_head = 1'b0;
        end else if (f3 == 3'b001) begin
          e.sys_op = SysFenceI;
          e.c_at_head = 1'b0;
        end else begin
          return illegal();
        end
      end
      OSystem: begin
        if (f3 == 3'b000) begin
          e.c_at_head = 1'b0;
          unique case (i)
            32'h0000_0073: e.sys_op = SysEcall;
            32'h0010_0073: e.sys_op = SysEbreak;
            32'h3020_0073: e.sys_op = SysMret;
            32'h1020_0073: e.sys_op = SysSret;
            32'h1050_0073: e.sys_op = SysWfi;
            default: begin
              if (f7 != 7'b0001001 || rd != 0) return illegal();
              // SFENCE.VMA reads rs1 and rs2 at the ROB head on ALU 0's CSR path
              // (doc/units/mmu.rst, SFENCE.VMA), so it goes to the integer queue.
              e.sys_op    = SysSfence;
              e.iq        = IqInt;
              e.fu        = FuCsr;
              e.at_head   = 1'b1;
              e.c_at_head = 1'b1;
              set_rs(e, 1, RegInt, rs1);
              set_rs(e, 2, RegInt, rs2);
            end
          endcase
          e.exc_open = (e.sys_op == SysEcall || e.sys_op == SysEbreak);
        end else if (f3 == 3'b100) begin
          return illegal();
        end else begin
          e.iq = IqInt;
          e.fu = FuCsr;
          e.at_head = 1'b1;
          e.c_csr = 1'b1;
          e.csr_op = csr_op_e'(f3[1:0]);
          e.csr_imm = f3[2];
          e.c_imm = 1'b1;
          e.imm = {20'h0, i[31:20]};
          e.rs1 = rs1;
          e.rs1_type = f3[2] ? RegNone : RegInt;
          e.rs1_num_care = 1'b1;
          int_rd(e, rd);
        end
      end
      OMadd, OMsub, ONmsub, ONmadd, OFp: begin
        if (!fp_enabled) return illegal();
        e = decode_fp(i);
        e.c_at_head = 1'b1;
      end
      default: return illegal();
    endcase
    return e;
  endfunction
endclass
