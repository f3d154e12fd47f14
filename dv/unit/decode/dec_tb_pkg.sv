// dec_tb_pkg: reference models of the decode unit bench: the expected micro-op type, the RV64C
// expander (dec_tb_rvc_ref) and the RV64GC decoder (dec_tb_ref), both written from the RISC-V
// specifications and doc/units/decode_rename.rst, never from the design.
package dec_tb_pkg;
  import elm_pkg::*;

  // Expected micro-op. A c_* bit set means the field group is compared.
  typedef struct {
    bit          illegal;       // illegal-instruction exception
    bit          exc_open;      // ECALL, EBREAK: exc_valid not compared (never illegal)
    bit          rm_exact;      // exact conversion: legality with a reserved rm left open
    iq_e         iq;
    fu_e         fu;
    bit          c_at_head;
    bit          at_head;
    bit          c_alu;
    alu_op_e     alu_op;
    bit          c_br;
    br_op_e      br_op;
    bit          c_mul;
    mul_op_e     mul_op;
    bit          c_div;
    div_op_e     div_op;
    bit          c_word;
    bit          is_word;
    bit          c_csr;
    csr_op_e     csr_op;
    bit          csr_imm;
    bit          c_mem;
    mem_size_e   mem_size;
    bit          c_sign;
    bit          mem_signed;
    bit          c_amo;
    amo_op_e     amo_op;
    bit          aq;
    bit          rl;
    bit          c_fp;
    fp_op_e      fp_op;
    fp_fmt_e     fp_fmt;
    bit          c_ifmt;
    fp_int_fmt_e fp_int_fmt;
    bit          c_rm;
    rm_e         rm;
    sys_op_e     sys_op;
    bit          is_fence;
    cf_kind_e    cf_kind;
    bit          cf_open;       // a JAL linking to another register: CfJump or CfIndirect
    bit          c_ops;
    op1_sel_e    op1;
    op2_sel_e    op2;
    bit          c_imm;
    logic [31:0] imm;
    reg_type_e   rs1_type;
    areg_t       rs1;
    bit          rs1_num_care;  // rs1 number compared without a register (CSR uimm)
    reg_type_e   rs2_type;
    areg_t       rs2;
    reg_type_e   rs3_type;
    areg_t       rs3;
    reg_type_e   rd_type;
    areg_t       rd;
  } dec_tb_exp_t;

  `include "dec_tb_rvc_ref.svh"
  `include "dec_tb_ref.svh"
endpackage : dec_tb_pkg
