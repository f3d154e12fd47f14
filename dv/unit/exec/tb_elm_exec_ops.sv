// Unit test of the single-cycle operations of elm_exec: every ALU operation (and its W form
// where RV64I has one) with every operand select, every branch condition, JAL and JALR (taken
// and not taken, predicted right and wrong, compressed and not), and every CSR instruction
// form (register and immediate operand, rd and rs1 zero or not, legal and illegal), on random
// operands, driven through alu_issue_i as elm_issue drives it (branches and CSR on ALU 0,
// other ALU micro-ops on every ALU). Expected values come from ex_tb_isa (the RISC-V
// specification), never from the design. Checked: int_wr_o in EX, csr_req_o in EX, int_cpl_o
// one cycle later (ROB index, result, illegal-instruction exception with tval), br_update_o,
// br_redirect_o and bp_update_o one cycle later. Every operation form must be seen.
// Plusargs: +seed=N, +cycles=N. Pass: the last line is PASS; a mismatch stops with $fatal.
module tb_elm_exec_ops #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  import elm_pkg::*;
  import ex_tb_pkg::*;

  localparam int unsigned NumAlus = Cfg.num_alus;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  issue_t     [NumAlus-1:0] alu_issue;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     div_busy;  // no multiply or divide in this test
  logic                     div_wb_req;
  logic                     muldiv_stall;
  prf_write_t               muldiv_wr;
  wakeup_t                  muldiv_wakeup;
  /* verilator lint_on UNUSEDSIGNAL */
  prf_write_t [NumAlus-1:0] int_wr;
  complete_t  [NumAlus-1:0] int_cpl;
  br_update_t               br_update;
  redirect_t                br_redirect;
  bp_update_t               bp_update;
  csr_req_t                 csr_req;
  csr_rsp_t                 csr_rsp;
  logic                     flush;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_exec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alu_issue_i    (alu_issue),
      .div_busy_o     (div_busy),
      .div_wb_req_o   (div_wb_req),
      .muldiv_stall_o (muldiv_stall),
      .int_wr_o       (int_wr),
      .muldiv_wr_o    (muldiv_wr),
      .muldiv_wakeup_o(muldiv_wakeup),
      .int_cpl_o      (int_cpl),
      .br_update_o    (br_update),
      .br_redirect_o  (br_redirect),
      .bp_update_o    (bp_update),
      .csr_req_o      (csr_req),
      .csr_rsp_i      (csr_rsp),
      .flush_i        (flush)
  );

  // ---------------------------------------------------------------------------------------------
  // Stimulus and expected values of one micro-op
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit        valid;
    issue_t    is;
    bit        rd;          // writes an integer register
    bit [63:0] res;         // expected register value
    bit        illegal;     // CSR access answered illegal
    // Branches
    bit        taken;
    bit [63:0] target;
    bit [63:0] next_pc;
    bit        mispredict;
  } exp_t;

  elm_tb_rng rng;
  int        cycle;
  int        seen  [string];
  exp_t      prev  [NumAlus];  // the micro-ops in EX one cycle ago

  // Operation-form key without spaces (enum names are printed padded).
  function automatic string squeeze(string s);
    string r = "";
    for (int i = 0; i < s.len(); i++) if (s[i] != " ") r = {r, s.substr(i, i)};
    return r;
  endfunction

  task automatic fail(string msg);
    $display("cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_elm_exec_ops: mismatch");
  endtask

  function automatic bit [63:0] operand_value();
    unique case (rng.range(
        0, 5
    ))
      0: return 64'd0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h0000_0000_8000_0000;
      4: return 64'(rng.range(0, 70));
      default: return rng.next();
    endcase
  endfunction

  function automatic issue_t base_issue();
    issue_t is = '0;
    is.valid = 1'b1;
    is.uop.iq = IqInt;
    is.uop.pc = {rng.next()} & ~64'd1;
    is.uop.is_rvc = rng.chance(30);
    is.uop.insn = 32'(rng.next());
    is.uop.rob_idx = rob_idx_t'(rng.next());
    is.uop.lq_idx = lq_idx_t'(rng.next());
    is.uop.sq_idx = sq_idx_t'(rng.next());
    is.uop.pdst = preg_t'(rng.range(1, 127));
    is.uop.rd_type = rng.chance(85) ? RegInt : RegNone;
    is.uop.rd = (is.uop.rd_type == RegInt) ? areg_t'(rng.range(1, 31)) : 5'd0;
    is.uop.imm = rng.chance(50) ? 32'(rng.next()) : 32'(rng.range(0, 70)) - 32'd8;
    is.uop.rs1 = areg_t'(rng.range(0, 31));
    is.uop.br_mask = '0;
    is.rs1_data = operand_value();
    is.rs2_data = rng.chance(20) ? is.rs1_data : operand_value();
    return is;
  endfunction

  function automatic exp_t make_alu();
    exp_t e;
    alu_op_e op = alu_op_e'(rng.range(0, 10));
    bit word = 0;
    bit [63:0] a, b;
    e.is = base_issue();
    if (op inside {AluAdd, AluSub, AluSll, AluSrl, AluSra}) word = rng.chance(35);
    if (op == AluSub) e.is.uop.op2_sel = Op2Rs2;  // no SUBI
    else e.is.uop.op2_sel = op2_sel_e'(rng.range(0, 1));
    e.is.uop.op1_sel = Op1Rs1;
    if (op == AluLui) e.is.uop.op2_sel = Op2Imm;
    if (op == AluAdd && !word && rng.chance(20)) e.is.uop.op1_sel = Op1Pc;  // AUIPC
    if (op == AluAdd && !word && rng.chance(10)) e.is.uop.op1_sel = Op1Zero;
    e.is.uop.fu = FuAlu;
    e.is.uop.alu_op = op;
    e.is.uop.is_word = word;
    a = ex_tb_isa::op1(e.is.uop.op1_sel, e.is.rs1_data, e.is.uop.pc);
    b = ex_tb_isa::op2(e.is.uop.op2_sel, e.is.rs2_data, e.is.uop.imm, e.is.uop.is_rvc);
    e.valid = 1;
    e.rd = (e.is.uop.rd_type == RegInt);
    e.res = ex_tb_isa::alu(op, word, a, b);
    seen[squeeze(
        $sformatf(
            "alu %s%s op1 %s op2 %s",
            op.name(),
            word?" W" : "",
            e.is.uop.op1_sel.name(),
            e.is.uop.op2_sel.name())
    )]++;
    return e;
  endfunction

  function automatic exp_t make_branch();
    exp_t e;
    br_op_e op = br_op_e'(rng.range(0, 7));
    bit [63:0] pred_next;
    e.is = base_issue();
    e.is.uop.fu = FuBranch;
    e.is.uop.br_op = op;
    e.is.uop.br_tag = br_tag_t'(rng.range(0, Cfg.checkpoints - 1));
    e.is.uop.cf_kind = (op == BrJal) ? CfCall : (op == BrJalr) ? CfIndirect : CfCond;
    e.is.uop.op1_sel = Op1Pc;
    e.is.uop.op2_sel = Op2Four;
    e.is.uop.imm = {rng.next()} & 32'h000f_fffe;
    if (rng.chance(50)) e.is.uop.imm = -e.is.uop.imm;
    if (op inside {BrJal, BrJalr}) begin
      if (rng.chance(30)) e.is.uop.rd_type = RegNone;
    end else begin
      e.is.uop.rd_type = RegNone;
    end
    e.is.uop.rd = (e.is.uop.rd_type == RegInt) ? e.is.uop.rd : 5'd0;
    e.is.uop.bp_meta.ghist = 12'(rng.next());
    e.is.uop.bp_meta.ras_tos = 5'(rng.next());
    e.is.uop.bp_meta.ras_alloc = 5'(rng.next());
    if (op == BrJalr && rng.chance(50)) e.is.rs1_data[0] = 1'b1;  // bit 0 is cleared
    e.taken = ex_tb_isa::taken(op, e.is.rs1_data, e.is.rs2_data);
    e.target = ex_tb_isa::target(op, e.is.uop.pc, e.is.rs1_data, e.is.uop.imm);
    e.next_pc = e.taken ? e.target : ex_tb_isa::fallthrough(e.is.uop.pc, e.is.uop.is_rvc);
    // Prediction: right or wrong in direction or target.
    e.is.uop.pred_taken = rng.chance(50);
    e.is.uop.pred_target = rng.chance(60) ? e.target : rng.next();
    pred_next = e.is.uop.pred_taken ? e.is.uop.pred_target :
        ex_tb_isa::fallthrough(e.is.uop.pc, e.is.uop.is_rvc);
    e.mispredict = (pred_next != e.next_pc);
    e.valid = 1;
    e.rd = (e.is.uop.rd_type == RegInt);
    e.res = ex_tb_isa::fallthrough(e.is.uop.pc, e.is.uop.is_rvc);  // link
    seen[squeeze(
        $sformatf(
            "branch %s %s %s%s",
            op.name(),
            e.taken?"taken" : "not-taken",
            e.mispredict?"mispredicted" : "predicted",
            e.is.uop.is_rvc?" rvc" : "")
    )]++;
    return e;
  endfunction

  function automatic exp_t make_csr();
    exp_t e;
    e.is = base_issue();
    e.is.uop.fu = FuCsr;
    e.is.uop.at_head = 1'b1;
    e.is.uop.csr_op = csr_op_e'(rng.range(1, 3));
    e.is.uop.csr_imm = rng.chance(50);
    if (rng.chance(25)) e.is.uop.rs1 = 5'd0;
    e.is.uop.insn[19:15] = e.is.uop.rs1;
    e.valid = 1;
    e.rd = (e.is.uop.rd_type == RegInt);
    e.illegal = rng.chance(15);
    seen[squeeze(
        $sformatf(
            "csr %s%s rd %0d rs1 %0d%s",
            e.is.uop.csr_op.name(),
            e.is.uop.csr_imm?"I" : "",
            e.rd,
            e.is.uop.rs1!=0,
            e.illegal?" illegal" : "")
    )]++;
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  task automatic check_ex(exp_t e[NumAlus]);
    for (int p = 0; p < NumAlus; p++) begin
      bit exp_wr = e[p].valid && e[p].rd;
      if (e[p].valid && e[p].is.uop.fu == FuCsr && e[p].illegal) continue;  // rd not needed
      if (int_wr[p].valid !== exp_wr)
        fail($sformatf("int_wr_o[%0d].valid %b, expected %b", p, int_wr[p].valid, exp_wr));
      if (exp_wr && (int_wr[p].pdst !== e[p].is.uop.pdst || int_wr[p].data !== e[p].res ||
                     int_wr[p].fp !== 1'b0))
        fail($sformatf(
             "int_wr_o[%0d] pdst %0d data %h, expected pdst %0d data %h (%s)",
             p,
             int_wr[p].pdst,
             int_wr[p].data,
             e[p].is.uop.pdst,
             e[p].res,
             e[p].is.uop.fu.name()
             ));
    end
    // CSR request in EX.
    if (e[0].valid && e[0].is.uop.fu == FuCsr) begin
      bit [63:0] wd = e[0].is.uop.csr_imm ? 64'(e[0].is.uop.rs1) : e[0].is.rs1_data;
      bit rd = ex_tb_isa::csr_reads(e[0].is.uop.csr_op, e[0].is.uop.rd_type == RegNone);
      bit wr = ex_tb_isa::csr_writes(e[0].is.uop.csr_op, e[0].is.uop.rs1);
      if (!csr_req.valid || csr_req.op !== e[0].is.uop.csr_op ||
          csr_req.addr !== e[0].is.uop.insn[31:20] || csr_req.wdata !== wd ||
          csr_req.read !== rd || csr_req.write !== wr)
        fail($sformatf(
             "csr_req_o %p, expected op %s addr %h wdata %h read %b write %b",
             csr_req,
             e[0].is.uop.csr_op.name(),
             e[0].is.uop.insn[31:20],
             wd,
             rd,
             wr
             ));
    end else if (csr_req.valid) begin
      fail("csr_req_o valid without a CSR micro-op");
    end
  endtask

  task automatic check_late(exp_t e[NumAlus]);
    for (int p = 0; p < NumAlus; p++) begin
      if (int_cpl[p].valid !== e[p].valid)
        fail($sformatf("int_cpl_o[%0d].valid %b, expected %b", p, int_cpl[p].valid, e[p].valid));
      if (!e[p].valid) continue;
      if (int_cpl[p].rob_idx !== e[p].is.uop.rob_idx)
        fail($sformatf(
             "int_cpl_o[%0d].rob_idx %0d, expected %0d", p, int_cpl[p].rob_idx, e[p].is.uop.rob_idx
             ));
      if (e[p].is.uop.fu == FuCsr && e[p].illegal) begin
        if (!int_cpl[p].exc_valid || int_cpl[p].exc_cause !== ExcIllegalInsn ||
            int_cpl[p].tval !== 64'(e[p].is.uop.insn))
          fail($sformatf(
               "illegal CSR access: completion exc %b cause %0d tval %h",
               int_cpl[p].exc_valid,
               int_cpl[p].exc_cause,
               int_cpl[p].tval
               ));
      end else begin
        if (int_cpl[p].exc_valid) fail($sformatf("int_cpl_o[%0d] with an exception", p));
        if (e[p].rd && int_cpl[p].wdata !== e[p].res)
          fail($sformatf("int_cpl_o[%0d].wdata %h, expected %h", p, int_cpl[p].wdata, e[p].res));
      end
    end
    // Branch outputs of the branch in EX one cycle ago.
    if (e[0].valid && e[0].is.uop.fu == FuBranch) begin
      uop_t u = e[0].is.uop;
      if (!br_update.valid || br_update.mispredict !== e[0].mispredict ||
          br_update.br_tag !== u.br_tag || br_update.rob_idx !== u.rob_idx ||
          br_update.lq_idx !== u.lq_idx || br_update.sq_idx !== u.sq_idx)
        fail($sformatf(
             "br_update_o %p, expected mispredict %b tag %0d", br_update, e[0].mispredict, u.br_tag
             ));
      if (br_redirect.valid !== e[0].mispredict)
        fail($sformatf("br_redirect_o.valid %b, expected %b", br_redirect.valid, e[0].mispredict));
      if (e[0].mispredict && (br_redirect.target !== e[0].next_pc || !br_redirect.from_branch ||
                              br_redirect.taken !== e[0].taken ||
                              br_redirect.cf_kind !== u.cf_kind ||
                              br_redirect.bp_meta !== u.bp_meta || br_redirect.link !== e[0].res))
        fail($sformatf(
             "br_redirect_o %p, expected target %h taken %b link %h",
             br_redirect,
             e[0].next_pc,
             e[0].taken,
             e[0].res
             ));
      if (!bp_update.valid || bp_update.pc !== u.pc || bp_update.cf_kind !== u.cf_kind ||
          bp_update.taken !== e[0].taken || bp_update.target !== e[0].target ||
          bp_update.ghist !== u.bp_meta.ghist || bp_update.mispredict !== e[0].mispredict)
        fail($sformatf(
             "bp_update_o %p, expected taken %b target %h mispredict %b",
             bp_update,
             e[0].taken,
             e[0].target,
             e[0].mispredict
             ));
    end else if (br_update.valid || br_redirect.valid || bp_update.valid) begin
      fail("branch output valid without a branch");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin
    int seed;
    int cycles;
    exp_t cur[NumAlus];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    rng = new(longint'(seed));
    flush = 1'b0;
    csr_rsp = '0;
    alu_issue = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int p = 0; p < NumAlus; p++) prev[p].valid = 0;
    for (cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int p = 0; p < NumAlus; p++) begin
        int k;
        k = rng.range(0, 99);
        cur[p].valid = 0;
        if (k < 10) continue;  // an idle ALU
        if (p == 0 && k < 35) cur[p] = make_branch();
        else if (p == 0 && k < 45) cur[p] = make_csr();
        else cur[p] = make_alu();
      end
      for (int p = 0; p < NumAlus; p++) begin
        alu_issue[p] = cur[p].valid ? cur[p].is : '0;
      end
      csr_rsp.rdata   = rng.next();
      csr_rsp.illegal = cur[0].valid && cur[0].is.uop.fu == FuCsr && cur[0].illegal;
      if (cur[0].valid && cur[0].is.uop.fu == FuCsr) cur[0].res = csr_rsp.rdata;
      #1;
      check_ex(cur);
      check_late(prev);
      prev = cur;
    end
    // Every operation form was seen (ALU ops by operand selects, branches by outcome, CSR
    // forms).
    begin
      int n_forms;
      string must[$] = '{
          "alu AluAdd W op1 Op1Rs1 op2 Op2Imm",
          "alu AluSra W op1 Op1Rs1 op2 Op2Rs2",
          "alu AluLui op1 Op1Rs1 op2 Op2Imm",
          "alu AluAdd op1 Op1Pc op2 Op2Imm",
          "alu AluSltu op1 Op1Rs1 op2 Op2Imm",
          "alu AluSub W op1 Op1Rs1 op2 Op2Rs2",
          "branch BrJalr taken mispredicted",
          "branch BrJal taken predicted rvc",
          "branch BrGeu not-taken predicted",
          "branch BrLt taken mispredicted",
          "csr CsrRcI rd 0 rs1 0",
          "csr CsrRw rd 1 rs1 1 illegal"
      };
      n_forms = seen.num();
      foreach (seen[k]) $display("checked %6d x %s", seen[k], k);
      foreach (must[i])
      if (!seen.exists(squeeze(must[i]))) fail({"operation form never checked: ", must[i]});
      for (int op = 0; op <= 10; op++)
      if (!seen.exists(
              squeeze($sformatf("alu %s op1 Op1Rs1 op2 Op2Rs2", alu_op_e'(op)))
          ) && op != 10)
        fail($sformatf("ALU operation %s never checked on registers", alu_op_e'(op)));
      for (int op = 0; op <= 5; op++) begin
        if (!seen.exists(
                squeeze($sformatf("branch %s taken predicted", br_op_e'(op)))
            ) || !seen.exists(
                squeeze($sformatf("branch %s not-taken predicted", br_op_e'(op)))
            ))
          fail($sformatf("branch %s not checked taken and not taken", br_op_e'(op)));
      end
      $display("operation forms checked: %0d", n_forms);
    end
    $display("PASS");
    $finish;
  end

endmodule
