// elm_fpu: floating-point unit (RISC-V F and D): FMA pipe, misc pipe, divide/square root.
//
// Function: issue port 0 feeds the FMA pipe, issue port 1 the misc pipe and the divide/square-
//   root unit (elm_fpu_pkg::op_pipe); an operand whose fp_byp bit is set is taken from the
//   port-0 result register (FMA to dependent in four cycles). Marks operations
//   with a reserved rounding mode illegal, and arbitrates result port 1 between the misc pipe
//   (fixed slots, priority) and the divide/square-root unit (takes the slot two cycles after a
//   cycle with an empty misc stage M2, and wakes its destination in that cycle).
// Latency: FMA pipe 4 cycles (res_o[0]), misc pipe 3 cycles (res_o[1]); divide/square root
//   30 (single) or 59 (double) cycles or more, 4 for special operands (res_o[1]). wakeup_o[p]
//   in cycle c announces the result on res_o[p] in c + 2; fma_wakeup_o in c the FMA result in
//   c + 3, for FP-queue consumers that take it through the operand bypass.
// Handshakes: ready_o is sampled by the FP issue queue in its select cycle; the micro-op arrives
//   in issue_i two cycles later. ready_o.fma is always 1; ready_o.misc is 0 while a divide/square
//   root result is held; ready_o.divsqrt is 1 only when the unit is idle, nothing arrives for it
//   and it was 0 in the previous cycle (a micro-op selected then is not visible yet).
//   br_update_i kills by branch mask and flush_i kills all, in every stage, in the same cycle.
module elm_fpu
  import elm_pkg::*;
  import elm_fpu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic              clk_i,         // clock
    input  logic              rst_ni,        // asynchronous reset, active low
    // ---- Issue ----------------------------------------------------------------------------------
    input  issue_t      [1:0] issue_i,       // 0: FMA pipe; 1: misc pipe and divide/sqrt
    output fpu_ready_t        ready_o,       // pipes that may be selected this cycle
    // ---- Results and wakeups --------------------------------------------------------------------
    output fpu_result_t [1:0] res_o,         // 0: FMA pipe; 1: misc pipe and divide/sqrt
    output wakeup_t     [1:0] wakeup_o,      // result on res_o[p] two cycles later
    output wakeup_t           fma_wakeup_o,  // result on res_o[0] three cycles later
    // ---- Kill -----------------------------------------------------------------------------------
    input  br_update_t        br_update_i,   // branch resolution
    input  logic              flush_i        // drop every micro-op
);

  localparam int unsigned NumCheckpoints = Cfg.checkpoints;

  // ---------------------------------------------------------------------------------------------
  // Issue decode and operand bypass
  // ---------------------------------------------------------------------------------------------
  logic     [1:0]      in_valid;  // issued micro-op not killed in its first cycle
  fp_pipe_e [1:0]      in_pipe;
  fp_tag_t  [1:0]      in_tag;
  flen_t    [1:0][2:0] in_opnd;  // operands a, b, c after the bypass
  flen_t               res0_data;  // port-0 result register (the bypass source)

  always_comb begin : issue_decode
    for (int unsigned p = 0; p < 2; p++) begin
      in_valid[p] = issue_i[p].valid && !flush_i && !br_killed(issue_i[p].uop.br_mask, br_update_i);
      in_pipe[p] = op_pipe(issue_i[p].uop.fp_op);
      in_tag[p].rd_valid = (issue_i[p].uop.rd_type != RegNone);
      in_tag[p].fp = op_writes_fp(issue_i[p].uop.fp_op);
      in_tag[p].pdst = issue_i[p].uop.pdst;
      in_tag[p].rob_idx = issue_i[p].uop.rob_idx;
      in_tag[p].br_mask = br_mask_update(issue_i[p].uop.br_mask, br_update_i);
      in_tag[p].illegal = op_uses_rm(issue_i[p].uop.fp_op) && !rm_legal(issue_i[p].rm);
      in_opnd[p][0] = issue_i[p].fp_byp[0] ? res0_data : issue_i[p].rs1_data;
      in_opnd[p][1] = issue_i[p].fp_byp[1] ? res0_data : issue_i[p].rs2_data;
      in_opnd[p][2] = issue_i[p].fp_byp[2] ? res0_data : issue_i[p].rs3_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // FMA pipe: issue port 0, result port 0
  // ---------------------------------------------------------------------------------------------
  elm_fpu_fma u_fma (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (in_valid[0] && (in_pipe[0] == PipeFma)),
      .op_i        (issue_i[0].uop.fp_op),
      .fmt_i       (issue_i[0].uop.fp_fmt),
      .rm_i        (issue_i[0].rm),
      .a_i         (in_opnd[0][0]),
      .b_i         (in_opnd[0][1]),
      .c_i         (in_opnd[0][2]),
      .tag_i       (in_tag[0]),
      .br_update_i (br_update_i),
      .flush_i     (flush_i),
      .wake_early_o(fma_wakeup_o),
      .wake_o      (wakeup_o[0]),
      .res_o       (res_o[0])
  );

  assign res0_data = res_o[0].data;

  // ---------------------------------------------------------------------------------------------
  // Misc pipe
  // ---------------------------------------------------------------------------------------------
  wakeup_t     misc_wake;
  logic        misc_m2_busy;
  fpu_result_t misc_res;
  br_mask_t    misc_res_mask;

  elm_fpu_misc u_misc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (in_valid[1] && (in_pipe[1] == PipeMisc)),
      .op_i       (issue_i[1].uop.fp_op),
      .fmt_i      (issue_i[1].uop.fp_fmt),
      .int_fmt_i  (issue_i[1].uop.fp_int_fmt),
      .rm_i       (issue_i[1].rm),
      .a_i        (in_opnd[1][0]),
      .b_i        (in_opnd[1][1]),
      .tag_i      (in_tag[1]),
      .br_update_i(br_update_i),
      .flush_i    (flush_i),
      .wake_o     (misc_wake),
      .m2_busy_o  (misc_m2_busy),
      .res_o      (misc_res),
      .res_mask_o (misc_res_mask)
  );

  // ---------------------------------------------------------------------------------------------
  // Divide and square root
  // ---------------------------------------------------------------------------------------------
  logic        ds_idle;
  logic        ds_done;
  fpu_result_t ds_res;
  br_mask_t    ds_res_mask;
  logic        ds_ack;

  elm_fpu_divsqrt u_divsqrt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (in_valid[1] && (in_pipe[1] == PipeDivSqrt)),
      .op_i       (issue_i[1].uop.fp_op),
      .fmt_i      (issue_i[1].uop.fp_fmt),
      .rm_i       (issue_i[1].rm),
      .a_i        (in_opnd[1][0]),
      .b_i        (in_opnd[1][1]),
      .tag_i      (in_tag[1]),
      .idle_o     (ds_idle),
      .br_update_i(br_update_i),
      .flush_i    (flush_i),
      .done_o     (ds_done),
      .res_o      (ds_res),
      .res_mask_o (ds_res_mask),
      .ack_i      (ds_ack)
  );

  // ---------------------------------------------------------------------------------------------
  // Result port 1: misc pipe first; the divide/square-root result fills an empty slot
  // ---------------------------------------------------------------------------------------------
  // A grant in cycle c (M2 empty, so M3 is empty in c + 1) moves the held result into the port
  // register in c + 1; the wakeup goes out in c and the result is on res_o[1] in c + 2.
  logic ds_grant;  // port-1 slot of c + 2 given to the divide/square-root result
  logic ds_wb_q;  // granted in the previous cycle: copy the held result now

  assign ds_grant = ds_done && !misc_m2_busy && !ds_wb_q;
  assign ds_ack   = ds_wb_q && ds_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ds_wb_reg
    if (!rst_ni) ds_wb_q <= 1'b0;
    else ds_wb_q <= ds_grant;
  end

  fpu_result_t res1_d;
  br_mask_t    res1_mask_d;
  logic        res1_valid_q;
  fpu_result_t res1_q;  // valid bit unused: res1_valid_q is the reset copy
  br_mask_t    res1_mask_q;

  always_comb begin : port1_select
    if (misc_res.valid) begin
      res1_d      = misc_res;
      res1_mask_d = misc_res_mask;
    end else if (ds_ack) begin
      res1_d      = ds_res;
      res1_mask_d = ds_res_mask;
    end else begin
      res1_d      = '0;
      res1_mask_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : port1_ctrl_reg
    if (!rst_ni) res1_valid_q <= 1'b0;
    else res1_valid_q <= res1_d.valid;
  end

  always_ff @(posedge clk_i) begin : port1_data_reg
    if (res1_d.valid) begin
      res1_q      <= res1_d;
      res1_mask_q <= res1_mask_d;
    end
  end

  always_comb begin : port1_outputs
    res_o[1]       = res1_q;
    res_o[1].valid = res1_valid_q && !flush_i && !br_killed(res1_mask_q, br_update_i);
    wakeup_o[1]    = misc_wake;
    if (ds_grant && ds_res.rd_valid) begin
      wakeup_o[1].valid = 1'b1;
      wakeup_o[1].fp    = ds_res.fp;
      wakeup_o[1].pdst  = ds_res.pdst;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------------------------
  logic ds_ready_q;  // ready_o.divsqrt of the previous cycle
  logic ds_ready;

  assign ds_ready = ds_idle && !(issue_i[1].valid && (in_pipe[1] == PipeDivSqrt)) && !ds_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ds_ready_reg
    if (!rst_ni) ds_ready_q <= 1'b0;
    else ds_ready_q <= ds_ready;
  end

  always_comb begin : ready
    ready_o.fma     = 1'b1;
    ready_o.misc    = !ds_done;
    ready_o.divsqrt = ds_ready;
  end

  // Operand fields the FPU does not read (the micro-op carries every unit's fields).
  logic unused_issue;
  assign unused_issue = ^{issue_i, in_opnd[1][2]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumCheckpoints < 1 || NumCheckpoints > elm_cfg_pkg::MaxCheckpoints) begin : gen_chk_ckpt
    $fatal(1, "elm_fpu: Cfg.checkpoints must be between 1 and MaxCheckpoints");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  // The issue queue selected the micro-op two cycles ago, when its pipe was ready.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i[1].valid && (in_pipe[1] == PipeDivSqrt) |-> $past(
      ready_o.divsqrt, 2
  ))
  else $error("elm_fpu: divide/square root issued while the unit was not ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i[1].valid && (in_pipe[1] == PipeMisc) |-> $past(
      ready_o.misc, 2
  ))
  else $error("elm_fpu: misc operation issued while the misc pipe was not ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid[1] && (in_pipe[1] == PipeDivSqrt) |-> ds_idle)
  else $error("elm_fpu: divide/square root arrived while the unit was busy");
  // Each issue port carries only its own pipes' operations.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i[0].valid |-> (in_pipe[0] == PipeFma))
  else $error("elm_fpu: a non-FMA operation on issue port 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i[1].valid |-> (in_pipe[1] != PipeFma))
  else $error("elm_fpu: an FMA-pipe operation on issue port 1");
  // Port 1 carries one result: a granted slot is never taken by the misc pipe.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ds_wb_q && misc_res.valid))
  else $error("elm_fpu: misc result in a slot granted to divide/square root");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ds_grant && misc_wake.valid))
  else $error("elm_fpu: two wakeups on port 1");
  // No result is lost: a held result is taken within a few cycles once the misc pipe stops.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ds_done && !ds_wb_q |-> ##[0:3] (ds_grant || !ds_done))
  else $error("elm_fpu: held divide/square-root result not granted");
  for (genvar p = 0; p < 2; p++) begin : gen_known
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        res_o[p].valid
    ) && !$isunknown(
        wakeup_o[p].valid
    ))
    else $error("elm_fpu: result or wakeup valid unknown on port %0d", p);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_fpu
