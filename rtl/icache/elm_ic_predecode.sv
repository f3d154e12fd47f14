// elm_ic_predecode: branch-kind predecode of one 16-bit parcel, as if an instruction started
// there.
//
// Function: is32 is bits[1:0] == 2'b11. cf_kind classifies RVC C.J, C.BEQZ, C.BNEZ, C.JR,
//   C.JALR and the 32-bit BRANCH, JAL and JALR opcodes; rd or rs1 equal to x1 or x5 marks a
//   link register (call when rd is a link, return for JALR x0 / C.JR through a link, pop then
//   push when rd and rs1 are different link registers). The upper
//   parcel supplies rs1[4:1] of a 32-bit JALR; callers that do not have it pass zero and fix
//   the kind up later.
// Latency: combinational.
module elm_ic_predecode
  import elm_pkg::*;
(
    // ---- Parcels -------------------------------------------------------------------------------
    input  logic     [15:0] lo_i,      // parcel the instruction would start in
    input  logic     [ 3:0] hi_i,      // bits [3:0] of the following parcel (rs1[4:1])
    // ---- Predecode -----------------------------------------------------------------------------
    output logic            is32_o,    // a 32-bit instruction starts here
    output cf_kind_e        cf_kind_o  // branch kind
);

  logic [19:0] insn;
  logic [ 4:0] rd;
  logic [ 4:0] rs1;
  logic [ 4:0] c_rs1;
  logic [ 4:0] c_rs2;
  logic        rd_link;
  logic        rs1_link;
  logic        c_rs1_link;

  assign insn       = {hi_i, lo_i};
  assign rd         = insn[11:7];
  assign rs1        = insn[19:15];
  assign c_rs1      = insn[11:7];
  assign c_rs2      = insn[6:2];
  assign rd_link    = (rd == 5'd1) || (rd == 5'd5);
  assign rs1_link   = (rs1 == 5'd1) || (rs1 == 5'd5);
  assign c_rs1_link = (c_rs1 == 5'd1) || (c_rs1 == 5'd5);
  assign is32_o     = (insn[1:0] == 2'b11);

  always_comb begin : classify
    cf_kind_o = CfNone;
    unique case (insn[1:0])
      2'b11: begin
        unique case (insn[6:0])
          7'b1100011: cf_kind_o = CfCond;
          7'b1101111: cf_kind_o = rd_link ? CfCall : CfJump;
          7'b1100111: begin
            if (rd_link && rs1_link && rd != rs1) begin
              cf_kind_o = CfCallRet;
            end else if (rd_link) begin
              cf_kind_o = CfCall;
            end else if (rd == 5'd0 && rs1_link) begin
              cf_kind_o = CfReturn;
            end else begin
              cf_kind_o = CfIndirect;
            end
          end
          default: cf_kind_o = CfNone;
        endcase
      end
      2'b01: begin
        unique case (insn[15:13])
          3'b101:  cf_kind_o = CfJump;
          3'b110:  cf_kind_o = CfCond;
          3'b111:  cf_kind_o = CfCond;
          default: cf_kind_o = CfNone;
        endcase
      end
      2'b10: begin
        if (insn[15:13] == 3'b100 && c_rs2 == 5'd0 && c_rs1 != 5'd0) begin
          if (insn[12]) begin
            cf_kind_o = (c_rs1 == 5'd5) ? CfCallRet : CfCall;  // C.JALR writes x1
          end else begin
            cf_kind_o = c_rs1_link ? CfReturn : CfIndirect;
          end
        end
      end
      default: cf_kind_o = CfNone;
    endcase
  end

endmodule
