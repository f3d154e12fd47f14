// tb_elm_decode: unit bench of the RVC expander (elm_rvc_expand) and the decoder (elm_decoder)
// against the reference expander and decoder of dec_tb_pkg.
//
// Function: (1) every 16-bit parcel with bits [1:0] != 2'b11 (the 49,152 compressed encodings;
//   the 16,384 parcels with [1:0] = 2'b11 start 32-bit instructions and are outside the
//   expander's input range) through elm_rvc_expand: reserved or legal as the reference says,
//   and the reference's 32-bit expansion for a legal one; the same parcel through elm_decoder,
//   with the FPU enabled and disabled, against the reference decode of that expansion (an
//   illegal-instruction exception for a reserved one). (2) +words=N random 32-bit instruction
//   words (a quarter uniform, the rest with a random major opcode of RV64GC or a random opcode
//   and funct3 drawn from the opcode map), FPU enabled in nine of ten, through elm_decoder
//   against the reference decode. Any slot carries a fetch fault with probability 1/50, which
//   must pass with its cause and exc_hi and no operation. Prediction fields pass unchanged.
// Plusargs: +seed=N, +words=N (default 300000), +max_errors=N (default 10).
// Pass: the last line is PASS; FAIL after the first max_errors mismatches or at the end.
module tb_elm_decode;
  import elm_pkg::*;
  import dec_tb_pkg::*;

  logic        [15:0] cinsn;
  insn_t              rvc_insn;
  logic               rvc_illegal;
  fetch_slot_t        slot;
  logic               fp_enabled;
  uop_t               uop;

  elm_rvc_expand u_rvc (
      .cinsn_i  (cinsn),
      .insn_o   (rvc_insn),
      .illegal_o(rvc_illegal)
  );

  elm_decoder u_dec (
      .slot_i      (slot),
      .fp_enabled_i(fp_enabled),
      .uop_o       (uop)
  );

  int unsigned errors = 0;
  int unsigned max_errors = 10;
  int unsigned n_rvc_legal = 0;
  int unsigned n_rvc_reserved = 0;
  int unsigned n_words = 0;
  int unsigned n_legal = 0;
  int unsigned n_illegal = 0;
  int unsigned n_faults = 0;
  int unsigned n_fu[fu_e];

  // Major opcodes of RV64GC and SYSTEM words, to bias the random words.
  localparam bit [6:0] Opcodes[21] = '{
      7'h03,
      7'h07,
      7'h0f,
      7'h13,
      7'h17,
      7'h1b,
      7'h23,
      7'h27,
      7'h2f,
      7'h33,
      7'h37,
      7'h3b,
      7'h43,
      7'h47,
      7'h4b,
      7'h4f,
      7'h53,
      7'h63,
      7'h67,
      7'h6f,
      7'h73
  };

  function automatic void fail(string what, string detail);
    errors++;
    if (errors <= max_errors) begin
      $display("DECODE MISMATCH (%s): %s", what, detail);
    end
  endfunction

  // First field of the micro-op that differs from the expectation, or "".
  function automatic string diff(uop_t u, dec_tb_exp_t e, fetch_slot_t s);
    if (u.pc != s.pc || u.insn != s.insn || u.is_rvc != s.is_rvc) return "pc, insn or is_rvc";
    if (u.pred_taken != s.pred_taken || u.pred_target != s.pred_target || u.bp_meta != s.bp_meta)
      return "prediction fields";
    if (u.iq != e.iq) return $sformatf("iq %s, expected %s", u.iq.name(), e.iq.name());
    if (u.fu != e.fu) return $sformatf("fu %s, expected %s", u.fu.name(), e.fu.name());
    if (u.rs1_type != e.rs1_type) return $sformatf("rs1_type %s", u.rs1_type.name());
    if (u.rs2_type != e.rs2_type) return $sformatf("rs2_type %s", u.rs2_type.name());
    if (u.rs3_type != e.rs3_type) return $sformatf("rs3_type %s", u.rs3_type.name());
    if (u.rd_type != e.rd_type) return $sformatf("rd_type %s", u.rd_type.name());
    if (e.illegal) return "";
    if ((e.rs1_type != RegNone || e.rs1_num_care) && u.rs1 != e.rs1) return "rs1";
    if (e.rs2_type != RegNone && u.rs2 != e.rs2) return "rs2";
    if (e.rs3_type != RegNone && u.rs3 != e.rs3) return "rs3";
    if (e.rd_type != RegNone && u.rd != e.rd) return "rd";
    if (e.c_at_head && u.at_head != e.at_head) return "at_head";
    if (e.c_alu && u.alu_op != e.alu_op) return $sformatf("alu_op %s", u.alu_op.name());
    if (e.c_br && u.br_op != e.br_op) return $sformatf("br_op %s", u.br_op.name());
    if (e.c_mul && u.mul_op != e.mul_op) return "mul_op";
    if (e.c_div && u.div_op != e.div_op) return "div_op";
    if (e.c_word && u.is_word != e.is_word) return "is_word";
    if (e.c_csr && (u.csr_op != e.csr_op || u.csr_imm != e.csr_imm)) return "csr_op, csr_imm";
    if (e.c_mem && u.mem_size != e.mem_size) return "mem_size";
    if (e.c_sign && u.mem_signed != e.mem_signed) return "mem_signed";
    if (e.c_amo && (u.amo_op != e.amo_op || u.aq != e.aq || u.rl != e.rl)) return "amo_op, aq, rl";
    if (e.c_fp && (u.fp_op != e.fp_op || u.fp_fmt != e.fp_fmt))
      return $sformatf("fp_op %s fmt %s", u.fp_op.name(), u.fp_fmt.name());
    if (e.c_ifmt && u.fp_int_fmt != e.fp_int_fmt) return "fp_int_fmt";
    if (e.c_rm && u.rm != e.rm) return "rm";
    if (u.sys_op != e.sys_op) return $sformatf("sys_op %s", u.sys_op.name());
    if (u.is_fence != e.is_fence) return "is_fence";
    if (e.cf_open ? !(u.cf_kind inside {CfJump, CfIndirect}) : (u.cf_kind != e.cf_kind))
      return $sformatf("cf_kind %s, expected %s", u.cf_kind.name(), e.cf_kind.name());
    if (e.c_ops && (u.op1_sel != e.op1 || u.op2_sel != e.op2)) return "op1_sel, op2_sel";
    if (e.c_imm && u.imm != e.imm) return $sformatf("imm %h, expected %h", u.imm, e.imm);
    return "";
  endfunction

  // Check the decoder's micro-op for the slot on its input.
  function automatic void check_uop(dec_tb_exp_t e, string what);
    string d = "";
    if (slot.fault) begin
      n_faults++;
      if (!uop.exc_valid || uop.exc_cause != slot.fault_cause || uop.exc_hi != slot.fault_hi)
        d = "fetch fault not passed with its cause and exc_hi";
      else if (uop.iq != IqNone || uop.fu != FuNone) d = "fetch fault with an operation";
      else if (uop.rs1_type != RegNone || uop.rs2_type != RegNone || uop.rs3_type != RegNone ||
               uop.rd_type != RegNone)
        d = "fetch fault with register operands";
    end else begin
      bit is_illegal = uop.exc_valid && uop.exc_cause == ExcIllegalInsn;
      if (e.rm_exact && !is_illegal && uop.iq == IqNone) d = "exact conversion: no operation";
      if (e.rm_exact && is_illegal) begin
        n_illegal++;
        return;  // a reserved rm on an exact conversion: either outcome
      end
      if (e.illegal) begin
        n_illegal++;
        if (!is_illegal) d = "legal, expected an illegal-instruction exception";
        else d = diff(uop, e, slot);
      end else begin
        n_legal++;
        n_fu[e.fu] = n_fu.exists(e.fu) ? n_fu[e.fu] + 1 : 1;
        if (is_illegal) d = "illegal-instruction exception on a legal instruction";
        else if (uop.exc_valid && !e.exc_open) d = "exception on a legal instruction";
        else d = diff(uop, e, slot);
      end
    end
    if (d != "") begin
      fail(what, $sformatf(
           "insn %h rvc %0d fp %0d fault %0d: %s", slot.insn, slot.is_rvc, fp_enabled, slot.fault, d
           ));
    end
  endfunction

  function automatic fetch_slot_t random_slot(insn_t insn, bit rvc);
    fetch_slot_t s;
    s = '0;
    s.valid = 1'b1;
    s.pc = {$urandom, $urandom} & ~64'h1;
    s.insn = insn;
    s.is_rvc = rvc;
    s.cf_kind = cf_kind_e'($urandom_range(0, 5));
    s.pred_taken = 1'($urandom);
    s.pred_target = {$urandom, $urandom} & ~64'h1;
    s.bp_meta = {$urandom, $urandom, $urandom};
    s.fault = ($urandom_range(0, 49) == 0);
    s.fault_cause = ($urandom_range(0, 1) == 0) ? ExcInsnAccessFault : ExcInsnPageFault;
    s.fault_hi = s.fault && !rvc && 1'($urandom);
    return s;
  endfunction

  function automatic insn_t random_word();
    insn_t w;
    w = {$urandom};
    unique case ($urandom_range(
        0, 3
    ))
      0: ;  // uniform
      1, 2: w[6:0] = Opcodes[$urandom_range(0, 20)];
      default: begin  // opcode and a small funct7 / funct5 / fmt (the fields decode checks)
        w[6:0]   = Opcodes[$urandom_range(0, 20)];
        w[31:25] = {$urandom_range(0, 1) == 0 ? 5'(0) : 5'($urandom), 2'($urandom)};
        if ($urandom_range(0, 3) == 0) w[31:25] = 7'b0000001;
        if ($urandom_range(0, 1) == 0) w[24:20] = 5'($urandom_range(0, 3));
      end
    endcase
    w[1:0] = 2'b11;
    return w;
  endfunction

  int unsigned seed = 1;
  int unsigned words = 300000;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("words=%d", words));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($urandom(seed));
    // (1) Every compressed parcel.
    for (int unsigned c = 0; c < 65536; c++) begin
      bit [31:0] e32;
      bit legal;
      if (c[1:0] == 2'b11) continue;
      legal = dec_tb_rvc_ref::expand(16'(c), e32);
      cinsn = 16'(c);
      #1;
      if (legal) n_rvc_legal++;
      else n_rvc_reserved++;
      if (rvc_illegal == legal) begin
        fail("RVC expansion", $sformatf(
             "parcel %h: %s", c[15:0], legal ? "flagged reserved" : "not flagged reserved"));
      end else if (legal && rvc_insn != e32) begin
        fail("RVC expansion", $sformatf("parcel %h: %h, expected %h", c[15:0], rvc_insn, e32));
      end
      for (int f = 0; f < 2; f++) begin
        slot = random_slot({16'h0, 16'(c)}, 1'b1);
        fp_enabled = (f == 0);
        #1;
        check_uop(legal ? dec_tb_ref::decode(e32, fp_enabled) : dec_tb_ref::illegal(),
                  "compressed");
      end
      if (errors >= max_errors) break;
    end
    // (2) Random 32-bit words.
    for (int unsigned n = 0; n < words && errors < max_errors; n++) begin
      insn_t w;
      w = random_word();
      slot = random_slot(w, 1'b0);
      fp_enabled = ($urandom_range(0, 9) != 0);
      #1;
      n_words++;
      check_uop(dec_tb_ref::decode(w, fp_enabled), "32-bit");
    end
    $display("compressed parcels: %0d legal, %0d reserved", n_rvc_legal, n_rvc_reserved);
    $display("decoded slots: %0d legal, %0d illegal, %0d fetch faults (%0d random words)", n_legal,
             n_illegal, n_faults, n_words);
    foreach (n_fu[k]) $display("  %s: %0d", k.name(), n_fu[k]);
    if (n_rvc_legal == 0 || n_rvc_reserved == 0 || n_legal == 0 || n_illegal == 0 ||
        n_faults == 0) begin
      $display("tb: a class of slots was never checked");
      errors++;
    end
    if (errors == 0) $display("PASS");
    else begin
      $display("%0d mismatches", errors);
      $display("FAIL");
    end
    $finish;
  end
endmodule : tb_elm_decode
