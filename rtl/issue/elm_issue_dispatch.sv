// elm_issue_dispatch: dispatch side of the issue unit: busy tables, source states, routing.
//
// Function: reads the integer and FP busy tables' registered state for every source (the
//   queues apply this cycle's cancels and wakeups, elm_iq_src), marks sources written by an
//   older slot of the same group not ready, marks the destinations busy (a killed slot's too:
//   rename frees it), and packs the slots of each queue into allocation slots in program
//   order, with the integer class
//   (elm_issue_pkg::int_class) and the FP pipe of each micro-op. Routing uses the slot valid
//   bits only; a slot killed by br_update_i or flush_i then loses its allocation valid, and the
//   masks of the others are updated. The killed slots of a group are a suffix of it (every
//   slot younger than a killed slot carries the same branch), so this packs as routing by the
//   surviving slots would. No ALU is chosen here: the integer queue chooses at select.
// Latency: combinational to the queues' allocation inputs; busy tables update at the clock.
module elm_issue_dispatch
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                     clk_i,              // clock
    input  logic                                     rst_ni,             // async reset
    // ---- Dispatch -------------------------------------------------------------------------
    input  logic         [Cfg.decode_width-1:0]      dis_valid_i,        // slot valid
    input  uop_t         [Cfg.decode_width-1:0]      dis_uops_i,         // micro-ops
    // ---- Wakeup, cancel, squash -----------------------------------------------------------
    input  spec_wakeup_t [         MaxWake-1:0]      wake_i,             // wakeups
    input  ld_dep_t                                  cancel_i,           // cancels
    input  br_update_t                               br_update_i,        // resolution
    input  logic                                     flush_i,            // drop all
    // ---- Integer queue allocation ---------------------------------------------------------
    output logic         [Cfg.decode_width-1:0]      int_alloc_valid_o,  // slot
    output uop_t         [Cfg.decode_width-1:0]      int_alloc_uop_o,    // uop
    output alloc_src_t   [Cfg.decode_width-1:0][1:0] int_alloc_src_o,    // state
    output logic         [Cfg.decode_width-1:0][1:0] int_alloc_fp_o,     // FP src
    output preg_t        [Cfg.decode_width-1:0][1:0] int_alloc_tag_o,    // tags
    output logic         [Cfg.decode_width-1:0][1:0] int_alloc_cls_o,    // class
    output logic         [Cfg.decode_width-1:0]      int_alloc_wake_o,   // wake
    // ---- Memory queue allocation ----------------------------------------------------------
    output logic         [Cfg.decode_width-1:0]      mem_alloc_valid_o,  // slot
    output uop_t         [Cfg.decode_width-1:0]      mem_alloc_uop_o,    // uop
    output alloc_src_t   [Cfg.decode_width-1:0][1:0] mem_alloc_src_o,    // state
    output logic         [Cfg.decode_width-1:0][1:0] mem_alloc_fp_o,     // FP src
    output preg_t        [Cfg.decode_width-1:0][1:0] mem_alloc_tag_o,    // tags
    // ---- FP queue allocation --------------------------------------------------------------
    output logic         [Cfg.decode_width-1:0]      fp_alloc_valid_o,   // slot
    output uop_t         [Cfg.decode_width-1:0]      fp_alloc_uop_o,     // uop
    output alloc_src_t   [Cfg.decode_width-1:0][2:0] fp_alloc_src_o,     // state
    output logic         [Cfg.decode_width-1:0][2:0] fp_alloc_fp_o,      // FP src
    output preg_t        [Cfg.decode_width-1:0][2:0] fp_alloc_tag_o,     // tags
    output logic         [Cfg.decode_width-1:0][1:0] fp_alloc_cls_o      // pipe
);

  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned NumIntPregs = Cfg.int_pregs;
  localparam int unsigned NumFpPregs = Cfg.fp_pregs;
  localparam int unsigned NumSrcMax = 3;  // rs1, rs2, rs3

  // ---------------------------------------------------------------------------------------
  // Dispatch: kill, sources, busy tables
  // ---------------------------------------------------------------------------------------
  logic       [          DecodeWidth-1:0]                dis_kill;  // squashed this cycle
  logic       [          DecodeWidth-1:0]                dis_live;  // valid and not squashed
  reg_type_e  [          DecodeWidth-1:0][NumSrcMax-1:0] src_type;
  preg_t      [          DecodeWidth-1:0][NumSrcMax-1:0] src_tag;
  alloc_src_t [          DecodeWidth-1:0][NumSrcMax-1:0] src_state;
  preg_t      [DecodeWidth*NumSrcMax-1:0]                bt_rd_preg;
  src_state_t [DecodeWidth*NumSrcMax-1:0]                int_bt_state;
  src_state_t [DecodeWidth*NumSrcMax-1:0]                fp_bt_state;
  logic       [DecodeWidth*NumSrcMax-1:0]                int_bt_match;
  logic       [DecodeWidth*NumSrcMax-1:0]                fp_bt_match;
  logic       [          DecodeWidth-1:0]                int_dst;  // writes an integer register
  logic       [          DecodeWidth-1:0]                fp_dst;  // writes an FP register
  logic       [          DecodeWidth-1:0]                int_bt_alloc;
  logic       [          DecodeWidth-1:0]                fp_bt_alloc;
  preg_t      [          DecodeWidth-1:0]                bt_alloc_preg;

  always_comb begin : dispatch_decode
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      dis_kill[i] = flush_i || br_killed(dis_uops_i[i].br_mask, br_update_i);
      dis_live[i] = dis_valid_i[i] && !dis_kill[i];
      src_type[i][0] = dis_uops_i[i].rs1_type;
      src_type[i][1] = dis_uops_i[i].rs2_type;
      src_type[i][2] = dis_uops_i[i].rs3_type;
      src_tag[i][0] = dis_uops_i[i].prs1;
      src_tag[i][1] = dis_uops_i[i].prs2;
      src_tag[i][2] = dis_uops_i[i].prs3;
      for (int unsigned s = 0; s < NumSrcMax; s++) begin
        bt_rd_preg[i*NumSrcMax+s] = src_tag[i][s];
      end
      bt_alloc_preg[i] = dis_uops_i[i].pdst;
      int_dst[i] = dis_valid_i[i] && (dis_uops_i[i].iq != IqNone) &&
                   (dis_uops_i[i].rd_type == RegInt) && (dis_uops_i[i].pdst != '0);
      fp_dst[i] = dis_valid_i[i] && (dis_uops_i[i].iq != IqNone) &&
                  (dis_uops_i[i].rd_type == RegFp);
      // The busy tables' allocation has no term of the branch update: a killed slot's
      // destination is marked busy, returns to rename's free list and is marked busy again
      // when rename allocates it; no live micro-op reads a register on the free list. A flush
      // makes every register ready in the table, whatever is allocated in its cycle.
      int_bt_alloc[i] = int_dst[i];
      fp_bt_alloc[i] = fp_dst[i];
    end
  end

  elm_busy_table #(
      .NumRegs (NumIntPregs),
      .NumAlloc(DecodeWidth),
      .NumRd   (DecodeWidth * NumSrcMax),
      .FpFile  (1'b0),
      .ZeroReg (1'b1)
  ) u_int_busy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(int_bt_alloc),
      .alloc_preg_i (bt_alloc_preg),
      .wake_i       (wake_i),
      .cancel_i     (cancel_i),
      .flush_i      (flush_i),
      .rd_preg_i    (bt_rd_preg),
      .rd_state_o   (int_bt_state),
      .rd_match_o   (int_bt_match)
  );

  elm_busy_table #(
      .NumRegs (NumFpPregs),
      .NumAlloc(DecodeWidth),
      .NumRd   (DecodeWidth * NumSrcMax),
      .FpFile  (1'b1),
      .ZeroReg (1'b0)
  ) u_fp_busy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(fp_bt_alloc),
      .alloc_preg_i (bt_alloc_preg),
      .wake_i       (wake_i),
      .cancel_i     (cancel_i),
      .flush_i      (flush_i),
      .rd_preg_i    (bt_rd_preg),
      .rd_state_o   (fp_bt_state),
      .rd_match_o   (fp_bt_match)
  );

  // Source state at dispatch: the busy table's registered state, compared with this cycle's
  // wakeups in the queue, unless an older slot of the same group writes the register (its busy
  // bit is set only at the end of this cycle). The older slot's kill is not looked at: if it
  // is killed, so is this slot.
  always_comb begin : dispatch_sources
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      for (int unsigned s = 0; s < NumSrcMax; s++) begin
        logic group_dep;
        group_dep = 1'b0;
        for (int unsigned j = 0; j < i; j++) begin
          if ((int_dst[j] && src_type[i][s] == RegInt && src_tag[i][s] == bt_alloc_preg[j]) ||
              (fp_dst[j] && src_type[i][s] == RegFp && src_tag[i][s] == bt_alloc_preg[j])) begin
            group_dep = 1'b1;
          end
        end
        unique case (src_type[i][s])
          RegInt: begin
            src_state[i][s].state = int_bt_state[i*NumSrcMax+s];
            src_state[i][s].match = int_bt_match[i*NumSrcMax+s];
          end
          RegFp: begin
            src_state[i][s].state = fp_bt_state[i*NumSrcMax+s];
            src_state[i][s].match = fp_bt_match[i*NumSrcMax+s];
          end
          default: begin
            src_state[i][s].state = SrcReady;
            src_state[i][s].match = 1'b0;
          end
        endcase
        if (group_dep) begin
          src_state[i][s].state = SrcBusy;
          src_state[i][s].match = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch: per-queue allocation slots in program order
  // ---------------------------------------------------------------------------------------
  // The routing selects are prefix counts of the slot valid bits, which come from rename's
  // register; the branch update and the flush act only after routing (alloc_kill).
  logic [DecodeWidth-1:0] int_route_valid;
  logic [DecodeWidth-1:0] mem_route_valid;
  logic [DecodeWidth-1:0] fp_route_valid;
  uop_t [DecodeWidth-1:0] int_route_uop;
  uop_t [DecodeWidth-1:0] mem_route_uop;
  uop_t [DecodeWidth-1:0] fp_route_uop;

  always_comb begin : dispatch_route
    int unsigned       n_int;
    int unsigned       n_mem;
    int unsigned       n_fp;
    logic        [1:0] cls;
    int_route_valid  = '0;
    int_route_uop    = '0;
    int_alloc_src_o  = '0;
    int_alloc_fp_o   = '0;
    int_alloc_tag_o  = '0;
    int_alloc_cls_o  = '0;
    int_alloc_wake_o = '0;
    mem_route_valid  = '0;
    mem_route_uop    = '0;
    mem_alloc_src_o  = '0;
    mem_alloc_fp_o   = '0;
    mem_alloc_tag_o  = '0;
    fp_route_valid   = '0;
    fp_route_uop     = '0;
    fp_alloc_src_o   = '0;
    fp_alloc_fp_o    = '0;
    fp_alloc_tag_o   = '0;
    fp_alloc_cls_o   = '0;
    n_int            = 0;
    n_mem            = 0;
    n_fp             = 0;
    cls              = '0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      if (dis_valid_i[i] && dis_uops_i[i].iq == IqInt) begin
        cls = int_class(dis_uops_i[i].fu);
        int_route_valid[n_int] = 1'b1;
        int_route_uop[n_int] = dis_uops_i[i];
        int_alloc_cls_o[n_int] = cls;
        int_alloc_wake_o[n_int]  = (cls == ClsSingle || cls == ClsAlu0) &&
                                 (dis_uops_i[i].rd_type == RegInt);
        for (int unsigned s = 0; s < 2; s++) begin
          int_alloc_src_o[n_int][s] = src_state[i][s];
          int_alloc_fp_o[n_int][s]  = (src_type[i][s] == RegFp);
          int_alloc_tag_o[n_int][s] = src_tag[i][s];
        end
        n_int++;
      end
      if (dis_valid_i[i] && dis_uops_i[i].iq == IqMem) begin
        mem_route_valid[n_mem] = 1'b1;
        mem_route_uop[n_mem]   = dis_uops_i[i];
        for (int unsigned s = 0; s < 2; s++) begin
          mem_alloc_src_o[n_mem][s] = src_state[i][s];
          mem_alloc_fp_o[n_mem][s]  = (src_type[i][s] == RegFp);
          mem_alloc_tag_o[n_mem][s] = src_tag[i][s];
        end
        n_mem++;
      end
      if (dis_valid_i[i] && dis_uops_i[i].iq == IqFp) begin
        fp_route_valid[n_fp] = 1'b1;
        fp_route_uop[n_fp]   = dis_uops_i[i];
        fp_alloc_cls_o[n_fp] = fp_class(dis_uops_i[i].fp_op);
        for (int unsigned s = 0; s < 3; s++) begin
          fp_alloc_src_o[n_fp][s] = src_state[i][s];
          fp_alloc_fp_o[n_fp][s]  = (src_type[i][s] == RegFp);
          fp_alloc_tag_o[n_fp][s] = src_tag[i][s];
        end
        n_fp++;
      end
    end
  end

  // After routing: a killed slot loses its allocation valid (the killed ones are the last
  // allocation slots of each queue), the others have their branch mask updated.
  function automatic uop_t mask_updated(uop_t u, br_update_t upd);
    uop_t r;
    r         = u;
    r.br_mask = br_mask_update(u.br_mask, upd);
    return r;
  endfunction

  always_comb begin : alloc_kill
    for (int unsigned k = 0; k < DecodeWidth; k++) begin
      int_alloc_valid_o[k] = int_route_valid[k] && !flush_i &&
          !br_killed(int_route_uop[k].br_mask, br_update_i);
      mem_alloc_valid_o[k] = mem_route_valid[k] && !flush_i &&
          !br_killed(mem_route_uop[k].br_mask, br_update_i);
      fp_alloc_valid_o[k] = fp_route_valid[k] && !flush_i &&
          !br_killed(fp_route_uop[k].br_mask, br_update_i);
      int_alloc_uop_o[k] = mask_updated(int_route_uop[k], br_update_i);
      mem_alloc_uop_o[k] = mask_updated(mem_route_uop[k], br_update_i);
      fp_alloc_uop_o[k] = mask_updated(fp_route_uop[k], br_update_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Slots that go to queue q and survive this cycle.
  function automatic logic [DecodeWidth-1:0] live_slots(iq_e q);
    logic [DecodeWidth-1:0] m;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      m[i] = dis_live[i] && (dis_uops_i[i].iq == q);
    end
    return m;
  endfunction

  // Queue q has as many allocation slots as surviving slots.
  function automatic logic count_ok(iq_e q, logic [DecodeWidth-1:0] alloc);
    return $countones(alloc) == $countones(live_slots(q));
  endfunction

  logic [2:0] alloc_count_ok;  // integer, memory, FP queue

  always_comb begin : chk_counts
    alloc_count_ok[0] = count_ok(IqInt, int_alloc_valid_o);
    alloc_count_ok[1] = count_ok(IqMem, mem_alloc_valid_o);
    alloc_count_ok[2] = count_ok(IqFp, fp_alloc_valid_o);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gi = 0; gi < DecodeWidth; gi++) begin : gen_chk_slot
    // The kills of a group are a suffix of it: a younger valid slot of a killed one is killed.
    for (genvar gj = gi + 1; gj < DecodeWidth; gj++) begin : gen_younger
      a_kill_suffix :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dis_valid_i[gi] && dis_valid_i[gj] && dis_kill[gi]) |-> dis_kill[gj])
      else $error("elm_issue_dispatch: slot %0d killed, younger slot %0d not", gi, gj);
    end
  end
  // Every surviving slot of a queue is allocated: as many allocation slots as live slots.
  a_alloc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &alloc_count_ok)
  else $error("elm_issue_dispatch: allocation slots differ from the surviving slots");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_issue_dispatch
