// dec_tb_rvc_ref: reference expander of RV64C, written from the RISC-V unprivileged
// specification, "C" Standard Extension (the instruction listings of quadrants 0, 1 and 2 and
// the RVC expansion rules): expand() gives the 32-bit instruction a legal compressed parcel
// performs, or reports it reserved. HINTs are legal and expand to their base instruction; the
// encodings of other extensions (quadrant 0 funct3 100, Zcb) are reserved here.
class dec_tb_rvc_ref;
  // 32-bit base formats.
  static function bit [31:0] r_type(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] i_type(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                    bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] s_type(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  static function bit [31:0] b_type(bit [12:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  static function bit [31:0] j_type(bit [20:0] imm, bit [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  // Opcodes.
  localparam bit [6:0] BLoad = 7'b0000011;
  localparam bit [6:0] BLoadFp = 7'b0000111;
  localparam bit [6:0] BImm = 7'b0010011;
  localparam bit [6:0] BImm32 = 7'b0011011;
  localparam bit [6:0] BStore = 7'b0100011;
  localparam bit [6:0] BStoreFp = 7'b0100111;
  localparam bit [6:0] BReg = 7'b0110011;
  localparam bit [6:0] BLui = 7'b0110111;
  localparam bit [6:0] BReg32 = 7'b0111011;
  localparam bit [6:0] BJalr = 7'b1100111;

  // Returns 1 and the expansion for a legal parcel, 0 for a reserved one. c[1:0] != 2'b11.
  static function bit expand(bit [15:0] c, output bit [31:0] e);
    bit [ 4:0] rd = c[11:7];  // full register fields
    bit [ 4:0] rs2 = c[6:2];
    bit [ 4:0] rdp = {2'b01, c[4:2]};  // x8-x15 fields
    bit [ 4:0] rs1p = {2'b01, c[9:7]};
    bit [11:0] imm6 = {{7{c[12]}}, c[6:2]};  // CI-format signed 6-bit immediate
    bit [ 5:0] shamt = {c[12], c[6:2]};
    e = '0;
    unique case (c[1:0])
      2'b00: begin
        unique case (c[15:13])
          3'b000: begin  // C.ADDI4SPN: nzuimm[5:4|9:6|2|3]
            bit [9:0] u = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (u == 0) return 0;
            e = i_type({2'b00, u}, 5'd2, 3'b000, rdp, BImm);
          end
          3'b001:  e = i_type({4'b0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, BLoadFp);
          3'b010:  e = i_type({5'b0, c[5], c[12:10], c[6], 2'b00}, rs1p, 3'b010, rdp, BLoad);
          3'b011:  e = i_type({4'b0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, BLoad);
          3'b101:  e = s_type({4'b0, c[6:5], c[12:10], 3'b000}, rdp, rs1p, 3'b011, BStoreFp);
          3'b110:  e = s_type({5'b0, c[5], c[12:10], c[6], 2'b00}, rdp, rs1p, 3'b010, BStore);
          3'b111:  e = s_type({4'b0, c[6:5], c[12:10], 3'b000}, rdp, rs1p, 3'b011, BStore);
          default: return 0;  // funct3 100: reserved
        endcase
      end
      2'b01: begin
        unique case (c[15:13])
          3'b000: e = i_type(imm6, rd, 3'b000, rd, BImm);  // C.ADDI, C.NOP (HINTs legal)
          3'b001: begin  // C.ADDIW
            if (rd == 0) return 0;
            e = i_type(imm6, rd, 3'b000, rd, BImm32);
          end
          3'b010: e = i_type(imm6, 5'd0, 3'b000, rd, BImm);  // C.LI
          3'b011: begin
            if (rd == 5'd2) begin  // C.ADDI16SP: nzimm[9|4|6|8:7|5]
              bit [9:0] n = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              if (n == 0) return 0;
              e = i_type({{2{n[9]}}, n}, 5'd2, 3'b000, 5'd2, BImm);
            end else begin  // C.LUI: nzimm[17|16:12]
              if ({c[12], c[6:2]} == 0) return 0;
              e = {{14{c[12]}}, c[12], c[6:2], rd, BLui};
            end
          end
          3'b100: begin
            unique case (c[11:10])
              2'b00: e = i_type({6'b000000, shamt}, rs1p, 3'b101, rs1p, BImm);  // C.SRLI
              2'b01: e = i_type({6'b010000, shamt}, rs1p, 3'b101, rs1p, BImm);  // C.SRAI
              2'b10: e = i_type(imm6, rs1p, 3'b111, rs1p, BImm);  // C.ANDI
              default: begin
                bit [4:0] r2 = rdp;
                if (!c[12]) begin
                  unique case (c[6:5])
                    2'b00:   e = r_type(7'b0100000, r2, rs1p, 3'b000, rs1p, BReg);  // C.SUB
                    2'b01:   e = r_type(7'b0000000, r2, rs1p, 3'b100, rs1p, BReg);  // C.XOR
                    2'b10:   e = r_type(7'b0000000, r2, rs1p, 3'b110, rs1p, BReg);  // C.OR
                    default: e = r_type(7'b0000000, r2, rs1p, 3'b111, rs1p, BReg);  // C.AND
                  endcase
                end else begin
                  unique case (c[6:5])
                    2'b00:   e = r_type(7'b0100000, r2, rs1p, 3'b000, rs1p, BReg32);  // C.SUBW
                    2'b01:   e = r_type(7'b0000000, r2, rs1p, 3'b000, rs1p, BReg32);  // C.ADDW
                    default: return 0;  // reserved
                  endcase
                end
              end
            endcase
          end
          3'b101: begin  // C.J: imm[11|4|9:8|10|6|7|3:1|5]
            bit [11:0] j = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
            e = j_type({{9{j[11]}}, j}, 5'd0);
          end
          default: begin  // C.BEQZ, C.BNEZ: imm[8|4:3|7:6|2:1|5]
            bit [8:0] b = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
            e = b_type({{4{b[8]}}, b}, 5'd0, rs1p, c[13] ? 3'b001 : 3'b000);
          end
        endcase
      end
      default: begin  // quadrant 2
        unique case (c[15:13])
          3'b000:  e = i_type({6'b000000, shamt}, rd, 3'b001, rd, BImm);  // C.SLLI
          3'b001:  e = i_type({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, BLoadFp);
          3'b010: begin  // C.LWSP
            if (rd == 0) return 0;
            e = i_type({4'b0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rd, BLoad);
          end
          3'b011: begin  // C.LDSP
            if (rd == 0) return 0;
            e = i_type({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, BLoad);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == 0) begin  // C.JR
                if (rd == 0) return 0;
                e = i_type(12'h0, rd, 3'b000, 5'd0, BJalr);
              end else begin  // C.MV
                e = r_type(7'b0, rs2, 5'd0, 3'b000, rd, BReg);
              end
            end else begin
              if (rs2 == 0 && rd == 0) e = 32'h0010_0073;  // C.EBREAK
              else if (rs2 == 0) e = i_type(12'h0, rd, 3'b000, 5'd1, BJalr);  // C.JALR
              else e = r_type(7'b0, rs2, rd, 3'b000, rd, BReg);  // C.ADD
            end
          end
          3'b101:  e = s_type({3'b0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, BStoreFp);
          3'b110:  e = s_type({4'b0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, BStore);
          default: e = s_type({3'b0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, BStore);
        endcase
      end
    endcase
    return 1;
  endfunction
endclass
