// elm_decoder_fp: decode of the F and D computational instructions (opcodes OP-FP, MADD, MSUB,
// NMSUB, NMADD).
//
// Function: for a 32-bit instruction whose opcode is one of the above, gives the FPU operation,
//   formats, rounding mode and register types, and flags every encoding the RISC-V unprivileged
//   specification ("F" and "D" Standard Extensions) does not define: fmt H or Q, a reserved
//   static rounding mode (101, 110), unused funct5/funct3 values and non-zero rs2 fields where the
//   specification fixes them. FP loads and stores are decoded by elm_decoder.
// Latency: combinational.
module elm_decoder_fp
  import elm_pkg::*;
(
    // ---- Instruction ----------------------------------------------------------------------------
    input  insn_t       insn_i,        // 32-bit instruction with an FP computational opcode
    // ---- Decoded fields -------------------------------------------------------------------------
    output logic        illegal_o,     // encoding not defined by F/D
    output fp_op_e      fp_op_o,       // FPU operation
    output fp_fmt_e     fp_fmt_o,      // operation or destination format
    output fp_int_fmt_e fp_int_fmt_o,  // FCVT integer format
    output rm_e         rm_o,          // rounding mode as encoded (RmRne when the op has none)
    output reg_type_e   rs1_type_o,    // first source file
    output reg_type_e   rs2_type_o,    // second source file
    output reg_type_e   rs3_type_o,    // third source file (FMA)
    output reg_type_e   rd_type_o      // destination file (x0 is removed by elm_decoder)
);

  // Format field (insn[26:25]).
  localparam logic [1:0] FmtFieldS = 2'b00;
  localparam logic [1:0] FmtFieldD = 2'b01;

  // Static rounding modes that are reserved.
  localparam logic [2:0] RmReserved5 = 3'b101;
  localparam logic [2:0] RmReserved6 = 3'b110;

  // funct5 (insn[31:27]) of OP-FP.
  localparam logic [4:0] F5Add = 5'b00000;
  localparam logic [4:0] F5Sub = 5'b00001;
  localparam logic [4:0] F5Mul = 5'b00010;
  localparam logic [4:0] F5Div = 5'b00011;
  localparam logic [4:0] F5Sgnj = 5'b00100;
  localparam logic [4:0] F5MinMax = 5'b00101;
  localparam logic [4:0] F5CvtFF = 5'b01000;
  localparam logic [4:0] F5Sqrt = 5'b01011;
  localparam logic [4:0] F5Cmp = 5'b10100;
  localparam logic [4:0] F5CvtFI = 5'b11000;
  localparam logic [4:0] F5CvtIF = 5'b11010;
  localparam logic [4:0] F5MvFX = 5'b11100;
  localparam logic [4:0] F5MvXF = 5'b11110;

  opcode_e       opcode;
  logic    [4:0] funct5;
  logic    [1:0] fmt_field;
  logic    [2:0] funct3;
  logic    [4:0] rs2_field;
  logic          fmt_ok;  // S or D
  logic          rm_ok;  // rm field is not reserved
  logic          uses_rm;  // the operation rounds (rm field is a rounding mode)

  // Register numbers and the low opcode bits are decoded by elm_decoder.
  logic          unused_fields;
  assign unused_fields = ^{insn_i[19:15], insn_i[11:7], insn_i[1:0]};

  assign opcode = opcode_e'(insn_i[6:2]);
  assign funct5 = insn_i[31:27];
  assign fmt_field = insn_i[26:25];
  assign funct3 = insn_i[14:12];
  assign rs2_field = insn_i[24:20];
  assign fmt_ok = (fmt_field == FmtFieldS) || (fmt_field == FmtFieldD);
  assign rm_ok = (funct3 != RmReserved5) && (funct3 != RmReserved6);

  always_comb begin : decode_fp
    illegal_o    = 1'b0;
    fp_op_o      = FpAdd;
    fp_fmt_o     = fp_fmt_e'(fmt_field[0]);
    fp_int_fmt_o = fp_int_fmt_e'(rs2_field[1:0]);
    rs1_type_o   = RegFp;
    rs2_type_o   = RegNone;
    rs3_type_o   = RegNone;
    rd_type_o    = RegFp;
    uses_rm      = 1'b0;
    unique case (opcode)
      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        uses_rm    = 1'b1;
        rs2_type_o = RegFp;
        rs3_type_o = RegFp;
        unique case (opcode)
          OpMadd:  fp_op_o = FpMadd;
          OpMsub:  fp_op_o = FpMsub;
          OpNmsub: fp_op_o = FpNmsub;
          default: fp_op_o = FpNmadd;
        endcase
      end
      OpFp: begin
        unique case (funct5)
          F5Add, F5Sub, F5Mul, F5Div: begin
            uses_rm    = 1'b1;
            rs2_type_o = RegFp;
            unique case (funct5)
              F5Add:   fp_op_o = FpAdd;
              F5Sub:   fp_op_o = FpSub;
              F5Mul:   fp_op_o = FpMul;
              default: fp_op_o = FpDiv;
            endcase
          end
          F5Sqrt: begin
            uses_rm   = 1'b1;
            fp_op_o   = FpSqrt;
            illegal_o = (rs2_field != 5'd0);
          end
          F5Sgnj: begin
            rs2_type_o = RegFp;
            unique case (funct3)
              3'b000:  fp_op_o = FpSgnj;
              3'b001:  fp_op_o = FpSgnjn;
              3'b010:  fp_op_o = FpSgnjx;
              default: illegal_o = 1'b1;
            endcase
          end
          F5MinMax: begin
            rs2_type_o = RegFp;
            unique case (funct3)
              3'b000:  fp_op_o = FpMin;
              3'b001:  fp_op_o = FpMax;
              default: illegal_o = 1'b1;
            endcase
          end
          F5Cmp: begin
            rs2_type_o = RegFp;
            rd_type_o  = RegInt;
            unique case (funct3)
              3'b010:  fp_op_o = FpEq;
              3'b001:  fp_op_o = FpLt;
              3'b000:  fp_op_o = FpLe;
              default: illegal_o = 1'b1;
            endcase
          end
          F5CvtFF: begin
            // FCVT.S.D (fmt S, rs2 = D) or FCVT.D.S (fmt D, rs2 = S); fmt is the destination.
            uses_rm   = 1'b1;
            fp_op_o   = FpCvtFF;
            illegal_o = (rs2_field != {4'b0000, ~fmt_field[0]});
          end
          F5CvtFI: begin
            uses_rm   = 1'b1;
            fp_op_o   = FpCvtFI;
            rd_type_o = RegInt;
            illegal_o = (rs2_field[4:2] != 3'b000);
          end
          F5CvtIF: begin
            uses_rm    = 1'b1;
            fp_op_o    = FpCvtIF;
            rs1_type_o = RegInt;
            illegal_o  = (rs2_field[4:2] != 3'b000);
          end
          F5MvFX: begin
            rd_type_o = RegInt;
            illegal_o = (rs2_field != 5'd0);
            unique case (funct3)
              3'b000:  fp_op_o = FpMvFX;
              3'b001:  fp_op_o = FpClass;
              default: illegal_o = 1'b1;
            endcase
          end
          F5MvXF: begin
            fp_op_o    = FpMvXF;
            rs1_type_o = RegInt;
            illegal_o  = (rs2_field != 5'd0) || (funct3 != 3'b000);
          end
          default: illegal_o = 1'b1;
        endcase
      end
      default: illegal_o = 1'b1;  // not an FP computational opcode
    endcase
    if (!fmt_ok || (uses_rm && !rm_ok)) begin
      illegal_o = 1'b1;
    end
  end

  // The rounding mode is passed as encoded; RmDyn is resolved from frm at FP issue.
  assign rm_o = uses_rm ? rm_e'(funct3) : RmRne;

  // ---------------------------------------------------------------------------------------------
  // Assertions: output properties that hold for every instruction word
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin : chk_decode
    if (!$isunknown(insn_i)) begin
      a_known :
      assert (!$isunknown(
          illegal_o
      ) && (illegal_o || !$isunknown(
          {fp_op_o, fp_fmt_o, fp_int_fmt_o, rm_o, rs1_type_o, rs2_type_o, rs3_type_o, rd_type_o}
      )))
      else $error("elm_decoder_fp: output unknown with a known instruction");
      a_rm_defined :
      assert (illegal_o || ((rm_o != rm_e'(RmReserved5)) && (rm_o != rm_e'(RmReserved6))))
      else $error("elm_decoder_fp: legal instruction with a reserved rounding mode");
      a_fmt_defined :
      assert (illegal_o || (insn_i[26:25] == FmtFieldS) || (insn_i[26:25] == FmtFieldD))
      else $error("elm_decoder_fp: legal instruction with format H or Q");
      // Every F/D computational instruction writes a register and reads rs1.
      a_has_dest :
      assert (illegal_o || ((rd_type_o != RegNone) && (rs1_type_o != RegNone)))
      else $error("elm_decoder_fp: legal instruction without destination or first source");
      // Only the fused multiply-adds read rs3.
      a_rs3_fma :
      assert (illegal_o || ((rs3_type_o != RegNone) == (insn_i[6:4] == 3'b100)))
      else $error("elm_decoder_fp: rs3 read by a non-FMA or not read by an FMA");
    end
  end
`endif

endmodule : elm_decoder_fp
