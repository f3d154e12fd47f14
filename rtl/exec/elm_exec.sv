// elm_exec: integer execution: ALUs, branch unit and CSR access on ALU 0, multiplier and
// divider on the last ALU.
//
// Function: alu_issue_i (registered by elm_issue, final operands) is executed in EX. Single-
//   cycle results (ALU, branch link, CSR read data) are driven on int_wr_o in EX, so the
//   register-read stage bypasses them the same cycle. The multiplier and the divider have a
//   write port of their own (muldiv_wr_o): a multiply writes two cycles after EX and wakes in
//   EX; the divider takes a slot in a cycle with no multiply in EX, wakes then and writes two
//   cycles later. Their completions wait in elm_exec_cpl_buf for an ALU completion slot that
//   no single-cycle micro-op uses. Branch resolution, redirect and predictor training are
//   registered: br_update_o is valid the cycle after the branch's EX. A micro-op issued with
//   uop.exc_valid (a source failed the register file's parity check) completes in EX with
//   that exception: it makes no CSR access or SFENCE, and a multiply or divide is not started.
// Latency: single-cycle 1, multiply 3, divide 37 (21 for W) or more.
// Handshakes: csr_req_o is answered by csr_rsp_i in the same cycle. div_busy_o: select no
//   divide; div_wb_req_o: select no multiply (the divider waits for a slot); muldiv_stall_o:
//   select no multiply and no divide (completion buffer). int_cpl_o is registered.
module elm_exec
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                           clk_i,            // clock
    input  logic                           rst_ni,           // asynchronous reset, active low
    // ---- Issue ----------------------------------------------------------------------------
    input  issue_t      [Cfg.num_alus-1:0] alu_issue_i,      // micro-op entering EX per ALU
    output logic                           div_busy_o,       // no divide may be selected
    output logic                           div_wb_req_o,     // divider waits for its write slot
    output logic                           muldiv_stall_o,   // completion buffer nearly full
    // ---- Results --------------------------------------------------------------------------
    output prf_write_t  [Cfg.num_alus-1:0] int_wr_o,         // single-cycle writes (bypass)
    output prf_write_t                     muldiv_wr_o,      // multiplier/divider write
    output wakeup_t                        muldiv_wakeup_o,  // multiplier/divider wakeup
    output complete_t   [Cfg.num_alus-1:0] int_cpl_o,        // completions to the ROB
    // ---- Branch resolution ----------------------------------------------------------------
    output br_update_t                     br_update_o,      // resolution broadcast
    output redirect_t                      br_redirect_o,    // front-end redirect
    output bp_update_t                     bp_update_o,      // predictor training
    // ---- CSR file -------------------------------------------------------------------------
    output csr_req_t                       csr_req_o,        // CSR access (EX of ALU 0)
    input  csr_rsp_t                       csr_rsp_i,        // same-cycle answer
    output sfence_ops_t                    sfence_ops_o,     // SFENCE.VMA operands (EX of ALU 0)
    // ---- Flush ----------------------------------------------------------------------------
    input  logic                           flush_i           // drop every micro-op
);

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned LastAlu = NumAlus - 1;

  br_update_t br_update_q, br_update_d;
  redirect_t br_redirect_q, br_redirect_d;
  bp_update_t bp_update_q, bp_update_d;

  // ---------------------------------------------------------------------------------------
  // EX stage: kill and single-cycle results
  // ---------------------------------------------------------------------------------------
  logic  [NumAlus-1:0] ex_live;  // valid and not killed
  logic  [NumAlus-1:0] ex_single;  // single-cycle micro-op completes in EX
  logic  [NumAlus-1:0] ex_rf_err;  // a source failed its parity check in RF (safety)
  xlen_t [NumAlus-1:0] alu_res;
  xlen_t [NumAlus-1:0] ex_res;

  for (genvar gp = 0; gp < NumAlus; gp++) begin : gen_alu
    elm_alu u_alu (
        .alu_op_i (alu_issue_i[gp].uop.alu_op),
        .is_word_i(alu_issue_i[gp].uop.is_word),
        .op1_sel_i(alu_issue_i[gp].uop.op1_sel),
        .op2_sel_i(alu_issue_i[gp].uop.op2_sel),
        .imm_i    (alu_issue_i[gp].uop.imm),
        .pc_i     (alu_issue_i[gp].uop.pc),
        .is_rvc_i (alu_issue_i[gp].uop.is_rvc),
        .rs1_i    (alu_issue_i[gp].rs1_data),
        .rs2_i    (alu_issue_i[gp].rs2_data),
        .result_o (alu_res[gp])
    );

    assign ex_live[gp] = alu_issue_i[gp].valid && !flush_i && !br_killed(
        alu_issue_i[gp].uop.br_mask, br_update_q
    );
    // Register-file parity (safety): elm_issue marks the micro-op; it completes here.
    assign ex_rf_err[gp] = alu_issue_i[gp].uop.exc_valid;
    assign ex_single[gp] = alu_issue_i[gp].valid && (((alu_issue_i[gp].uop.fu != FuMul) &&
                           (alu_issue_i[gp].uop.fu != FuDiv)) || ex_rf_err[gp]);
  end

  // ---- Branch unit and CSR access (ALU 0) -----------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // copy of the whole micro-op; ALU 0 reads a few fields
  uop_t  ex0_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  br_taken;
  xlen_t br_target;
  xlen_t br_next;
  xlen_t br_link;
  logic  br_mispredict;
  logic  br_valid;
  logic  csr_valid;

  assign ex0_uop = alu_issue_i[0].uop;

  elm_branch_unit u_branch (
      .br_op_i      (ex0_uop.br_op),
      .pc_i         (ex0_uop.pc),
      .is_rvc_i     (ex0_uop.is_rvc),
      .imm_i        (ex0_uop.imm),
      .rs1_i        (alu_issue_i[0].rs1_data),
      .rs2_i        (alu_issue_i[0].rs2_data),
      .pred_taken_i (ex0_uop.pred_taken),
      .pred_target_i(ex0_uop.pred_target),
      .taken_o      (br_taken),
      .target_o     (br_target),
      .next_pc_o    (br_next),
      .link_o       (br_link),
      .mispredict_o (br_mispredict)
  );

  assign br_valid  = ex_live[0] && (ex0_uop.fu == FuBranch);
  assign csr_valid = ex_live[0] && (ex0_uop.fu == FuCsr);

  // SFENCE.VMA uses the CSR path for its operands only: no CSR access (valid = 0).
  logic sfence_op;
  assign sfence_op = (ex0_uop.sys_op == SysSfence);

  always_comb begin : csr_request
    csr_req_o       = '0;
    csr_req_o.valid = csr_valid && !sfence_op && !ex_rf_err[0];
    csr_req_o.op    = ex0_uop.csr_op;
    csr_req_o.addr  = ex0_uop.insn[31:20];
    csr_req_o.wdata = ex0_uop.csr_imm ? XLen'(ex0_uop.rs1) : alu_issue_i[0].rs1_data;
    csr_req_o.read  = (ex0_uop.csr_op != CsrRw) || (ex0_uop.rd_type != RegNone);
    csr_req_o.write = (ex0_uop.csr_op == CsrRw) || (ex0_uop.rs1 != '0);
  end

  always_comb begin : sfence_operands
    sfence_ops_o       = '0;
    sfence_ops_o.valid = csr_valid && sfence_op && !ex_rf_err[0];
    sfence_ops_o.vaddr = alu_issue_i[0].rs1_data;
    sfence_ops_o.asid  = alu_issue_i[0].rs2_data[15:0];
  end

  always_comb begin : ex_results
    for (int unsigned p = 0; p < NumAlus; p++) begin
      ex_res[p] = alu_res[p];
    end
    if (ex0_uop.fu == FuBranch) begin
      ex_res[0] = br_link;
    end else if (ex0_uop.fu == FuCsr) begin
      ex_res[0] = csr_rsp_i.rdata;
    end
  end

  // Branch outputs, registered.
  always_comb begin : branch_next
    br_update_d               = '0;
    br_update_d.valid         = br_valid;
    br_update_d.mispredict    = br_valid && br_mispredict;
    br_update_d.br_tag        = ex0_uop.br_tag;
    br_update_d.rob_idx       = ex0_uop.rob_idx;
    br_update_d.lq_idx        = ex0_uop.lq_idx;
    br_update_d.sq_idx        = ex0_uop.sq_idx;

    br_redirect_d             = '0;
    br_redirect_d.valid       = br_valid && br_mispredict;
    br_redirect_d.target      = br_next;
    br_redirect_d.from_branch = 1'b1;
    br_redirect_d.bp_meta     = ex0_uop.bp_meta;
    br_redirect_d.taken       = br_taken;
    br_redirect_d.cf_kind     = ex0_uop.cf_kind;
    br_redirect_d.link        = br_link;

    bp_update_d               = '0;
    bp_update_d.valid         = br_valid;
    bp_update_d.pc            = ex0_uop.pc;
    bp_update_d.cf_kind       = ex0_uop.cf_kind;
    bp_update_d.taken         = br_taken;
    bp_update_d.target        = br_target;
    bp_update_d.ghist         = ex0_uop.bp_meta.ghist;
    bp_update_d.mispredict    = br_mispredict;
    bp_update_d.rvc           = ex0_uop.is_rvc;
    bp_update_d.br_mask       = br_mask_update(ex0_uop.br_mask, br_update_q);
  end

  // ---------------------------------------------------------------------------------------
  // Multiplier and divider (last ALU)
  // ---------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // copy of the whole micro-op; mul/div read a few fields
  uop_t     exl_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     mul_start;
  logic     mul_valid;
  xlen_t    mul_data;
  logic     mul_rd;
  preg_t    mul_pdst;
  rob_idx_t mul_rob_idx;
  br_mask_t mul_br_mask;
  logic     mul_busy_m3;
  logic     div_start;
  logic     div_busy;
  logic     div_done;
  logic     div_done_live;
  logic     div_grant;
  xlen_t    div_data;
  logic     div_rd;
  preg_t    div_pdst;
  rob_idx_t div_rob_idx;
  br_mask_t div_br_mask;

  assign exl_uop   = alu_issue_i[LastAlu].uop;
  assign mul_start = ex_live[LastAlu] && (exl_uop.fu == FuMul) && !ex_rf_err[LastAlu];
  assign div_start = ex_live[LastAlu] && (exl_uop.fu == FuDiv) && !ex_rf_err[LastAlu];

  elm_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (mul_start),
      .in_op_i      (exl_uop.mul_op),
      .in_word_i    (exl_uop.is_word),
      .in_a_i       (alu_issue_i[LastAlu].rs1_data),
      .in_b_i       (alu_issue_i[LastAlu].rs2_data),
      .in_rd_i      (exl_uop.rd_type == RegInt),
      .in_pdst_i    (exl_uop.pdst),
      .in_rob_idx_i (exl_uop.rob_idx),
      .in_br_mask_i (exl_uop.br_mask),
      .br_update_i  (br_update_q),
      .flush_i      (flush_i),
      .out_valid_o  (mul_valid),
      .out_data_o   (mul_data),
      .out_rd_o     (mul_rd),
      .out_pdst_o   (mul_pdst),
      .out_rob_idx_o(mul_rob_idx),
      .out_br_mask_o(mul_br_mask),
      .busy_m3_o    (mul_busy_m3)
  );

  // The divider takes the slot of cycle g + 2 in a cycle g with no multiply in EX (M1): no
  // multiply wakes in g or writes in g + 2. It wakes its destination in g.
  logic [1:0] div_slot_q;  // [0]: slot taken one cycle ago, [1]: two cycles ago (write now)
  logic [1:0] div_slot_d;
  logic       div_slot;  // slot taken this cycle
  logic       div_write;  // the held result is written this cycle

  assign div_slot = div_done_live && (div_slot_q == '0) &&
                     !(alu_issue_i[LastAlu].valid && exl_uop.fu == FuMul);
  assign div_write = div_slot_q[1] && div_done_live;
  assign div_grant = div_write;

  // The multiplier's M3 flag is not needed: its write port is its own.
  logic unused_mul_m3;
  assign unused_mul_m3 = mul_busy_m3;

  always_comb begin : div_slot_next
    div_slot_d[0] = div_slot && !flush_i;
    div_slot_d[1] = div_slot_q[0] && !flush_i;
  end

  elm_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .op_i       (exl_uop.div_op),
      .word_i     (exl_uop.is_word),
      .a_i        (alu_issue_i[LastAlu].rs1_data),
      .b_i        (alu_issue_i[LastAlu].rs2_data),
      .rd_i       (exl_uop.rd_type == RegInt),
      .pdst_i     (exl_uop.pdst),
      .rob_idx_i  (exl_uop.rob_idx),
      .br_mask_i  (exl_uop.br_mask),
      .busy_o     (div_busy),
      .br_update_i(br_update_q),
      .flush_i    (flush_i),
      .done_o     (div_done),
      .wb_grant_i (div_grant),
      .done_live_o(div_done_live),
      .result_o   (div_data),
      .rd_o       (div_rd),
      .pdst_o     (div_pdst),
      .rob_idx_o  (div_rob_idx),
      .br_mask_o  (div_br_mask)
  );

  assign div_busy_o   = div_busy || (alu_issue_i[LastAlu].valid && exl_uop.fu == FuDiv);
  assign div_wb_req_o = div_done && (div_slot_q == '0);

  // ---------------------------------------------------------------------------------------
  // Write ports, wakeups and completions
  // ---------------------------------------------------------------------------------------
  complete_t [NumAlus-1:0] cpl_d;
  complete_t [NumAlus-1:0] cpl_q;
  br_mask_t  [NumAlus-1:0] cpl_mask_d;
  br_mask_t  [NumAlus-1:0] cpl_mask_q;
  logic      [NumAlus-1:0] cpl_valid_q;
  logic                    buf_push;
  rob_idx_t                buf_push_rob;
  xlen_t                   buf_push_data;
  br_mask_t                buf_push_mask;
  logic                    buf_valid;
  rob_idx_t                buf_rob;
  xlen_t                   buf_data;
  br_mask_t                buf_mask;
  logic                    buf_take;
  logic      [NumAlus-1:0] buf_slot;  // ALU completion slot that takes the buffer head

  // Single-cycle micro-ops: write and complete in EX on their ALU.
  always_comb begin : single_write_back
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_wr_o[p]       = '0;
      cpl_d[p]          = '0;
      cpl_mask_d[p]     = br_mask_update(alu_issue_i[p].uop.br_mask, br_update_q);
      int_wr_o[p].valid = ex_live[p] && ex_single[p] && (alu_issue_i[p].uop.rd_type == RegInt);
      int_wr_o[p].pdst  = alu_issue_i[p].uop.pdst;
      int_wr_o[p].data  = ex_res[p];
      cpl_d[p].valid    = ex_live[p] && ex_single[p];
      cpl_d[p].rob_idx  = alu_issue_i[p].uop.rob_idx;
      cpl_d[p].wdata    = ex_res[p];
      if (p == 0 && ex0_uop.fu == FuCsr && !sfence_op && csr_rsp_i.illegal) begin
        cpl_d[p].exc_valid = 1'b1;
        cpl_d[p].exc_cause = ExcIllegalInsn;
        cpl_d[p].tval      = XLen'(ex0_uop.insn);
      end
      // Register-file parity (safety): the hardware-error exception, mtval 0.
      if (ex_rf_err[p]) begin
        cpl_d[p].exc_valid = 1'b1;
        cpl_d[p].exc_cause = alu_issue_i[p].uop.exc_cause;
        cpl_d[p].tval      = '0;
      end
      if (buf_slot[p]) begin
        cpl_d[p]         = '0;
        cpl_d[p].valid   = 1'b1;
        cpl_d[p].rob_idx = buf_rob;
        cpl_d[p].wdata   = buf_data;
        cpl_mask_d[p]    = buf_mask;
      end
    end
  end

  // The buffer head takes the last ALU's completion slot when it is free, else ALU 0's.
  always_comb begin : buffer_slot
    buf_slot = '0;
    if (buf_valid) begin
      if (!(ex_live[LastAlu] && ex_single[LastAlu])) begin
        buf_slot[LastAlu] = 1'b1;
      end else if (!(ex_live[0] && ex_single[0])) begin
        buf_slot[0] = 1'b1;
      end
    end
  end

  assign buf_take = |buf_slot;

  // Multiplier/divider port: the multiply wakes in M1 and writes in M3; the divider wakes in
  // its slot cycle and writes two cycles later.
  always_comb begin : muldiv_write_back
    muldiv_wr_o           = '0;
    muldiv_wakeup_o       = '0;
    muldiv_wakeup_o.valid = mul_start && (exl_uop.rd_type == RegInt);
    muldiv_wakeup_o.pdst  = exl_uop.pdst;
    if (div_slot && div_rd) begin
      muldiv_wakeup_o.valid = 1'b1;
      muldiv_wakeup_o.pdst  = div_pdst;
    end
    buf_push      = 1'b0;
    buf_push_rob  = mul_rob_idx;
    buf_push_data = mul_data;
    buf_push_mask = mul_br_mask;
    if (mul_valid) begin
      muldiv_wr_o.valid = mul_rd;
      muldiv_wr_o.pdst  = mul_pdst;
      muldiv_wr_o.data  = mul_data;
      buf_push          = 1'b1;
    end else if (div_write) begin
      muldiv_wr_o.valid = div_rd;
      muldiv_wr_o.pdst  = div_pdst;
      muldiv_wr_o.data  = div_data;
      buf_push          = 1'b1;
      buf_push_rob      = div_rob_idx;
      buf_push_data     = div_data;
      buf_push_mask     = div_br_mask;
    end
  end

  elm_exec_cpl_buf #(
      .Depth    (8),
      .StallFill(3)
  ) u_cpl_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (buf_push),
      .push_rob_i (buf_push_rob),
      .push_data_i(buf_push_data),
      .push_mask_i(buf_push_mask),
      .stall_o    (muldiv_stall_o),
      .out_valid_o(buf_valid),
      .out_rob_o  (buf_rob),
      .out_data_o (buf_data),
      .out_mask_o (buf_mask),
      .out_take_i (buf_take),
      .br_update_i(br_update_q),
      .flush_i    (flush_i)
  );

  // Completions leave one cycle later; a mispredict or flush in that cycle still kills them.
  always_comb begin : completion_out
    for (int unsigned p = 0; p < NumAlus; p++) begin
      int_cpl_o[p]       = cpl_q[p];
      int_cpl_o[p].valid = cpl_valid_q[p] && !flush_i && !br_killed(cpl_mask_q[p], br_update_q);
    end
  end

  assign br_update_o   = br_update_q;
  assign br_redirect_o = br_redirect_q;
  assign bp_update_o   = bp_update_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      br_update_q   <= '0;
      br_redirect_q <= '0;
      bp_update_q   <= '0;
      cpl_valid_q   <= '0;
      cpl_mask_q    <= '0;
      div_slot_q    <= '0;
    end else begin
      div_slot_q    <= div_slot_d;
      br_update_q   <= br_update_d;
      br_redirect_q <= br_redirect_d;
      bp_update_q   <= bp_update_d;
      cpl_mask_q    <= cpl_mask_d;
      for (int unsigned p = 0; p < NumAlus; p++) begin
        cpl_valid_q[p] <= cpl_d[p].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin : cpl_payload_regs
    for (int unsigned p = 0; p < NumAlus; p++) begin
      if (cpl_d[p].valid) begin
        cpl_q[p] <= cpl_d[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumAlus < 1 || NumAlus > elm_cfg_pkg::MaxAlus) begin : gen_chk_alus
    $fatal(1, "elm_exec: Cfg.num_alus must be in 1..MaxAlus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  // One writer per cycle on the multiplier/divider port, one wakeup per cycle on its bus.
  a_mul_div_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_valid && div_write))
  else $error("elm_exec: multiplier and divider write in one cycle");
  a_mul_div_wake_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mul_start && div_slot))
  else $error("elm_exec: multiplier and divider wake in one cycle");
  a_div_wake_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (div_slot && div_rd && !flush_i) ##2 (div_done_live && !flush_i) |-> div_write)
  else $error("elm_exec: divider woke its destination but did not write two cycles later");
  a_div_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy)
  else $error("elm_exec: divide issued while the divider is busy");
  for (genvar gp = 1; gp < NumAlus; gp++) begin : gen_chk_port0
    a_branch_alu0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alu_issue_i[gp].valid |-> (alu_issue_i[gp].uop.fu != FuBranch &&
                                 alu_issue_i[gp].uop.fu != FuCsr))
    else $error("elm_exec: branch or CSR micro-op on an ALU other than 0");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_exec
