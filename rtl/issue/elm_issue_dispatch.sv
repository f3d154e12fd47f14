// elm_issue_dispatch: dispatch side of the issue unit: busy tables, source states, routing.
//
// Function: squashes dispatch slots killed by br_update_i or flush_i and updates their masks;
//   reads the integer and FP busy tables (next state: this cycle's wakeups and cancels
//   included), marks sources written by an older slot of the same group not ready, marks the
//   destinations busy, and packs the slots of each queue into allocation slots in program
//   order, with the integer class (elm_issue_pkg::int_class) and the FP pipe of each micro-op.
//   No ALU is chosen here: the integer queue chooses at select.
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
    output src_state_t   [Cfg.decode_width-1:0][1:0] int_alloc_src_o,    // state
    output logic         [Cfg.decode_width-1:0][1:0] int_alloc_fp_o,     // FP src
    output preg_t        [Cfg.decode_width-1:0][1:0] int_alloc_tag_o,    // tags
    output logic         [Cfg.decode_width-1:0][1:0] int_alloc_cls_o,    // class
    output logic         [Cfg.decode_width-1:0]      int_alloc_wake_o,   // wake
    // ---- Memory queue allocation ----------------------------------------------------------
    output logic         [Cfg.decode_width-1:0]      mem_alloc_valid_o,  // slot
    output uop_t         [Cfg.decode_width-1:0]      mem_alloc_uop_o,    // uop
    output src_state_t   [Cfg.decode_width-1:0][1:0] mem_alloc_src_o,    // state
    output logic         [Cfg.decode_width-1:0][1:0] mem_alloc_fp_o,     // FP src
    output preg_t        [Cfg.decode_width-1:0][1:0] mem_alloc_tag_o,    // tags
    // ---- FP queue allocation --------------------------------------------------------------
    output logic         [Cfg.decode_width-1:0]      fp_alloc_valid_o,   // slot
    output uop_t         [Cfg.decode_width-1:0]      fp_alloc_uop_o,     // uop
    output src_state_t   [Cfg.decode_width-1:0][2:0] fp_alloc_src_o,     // state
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
  logic       [          DecodeWidth-1:0]                dis_live;  // valid and not squashed
  uop_t       [          DecodeWidth-1:0]                dis_uop;  // mask updated
  reg_type_e  [          DecodeWidth-1:0][NumSrcMax-1:0] src_type;
  preg_t      [          DecodeWidth-1:0][NumSrcMax-1:0] src_tag;
  src_state_t [          DecodeWidth-1:0][NumSrcMax-1:0] src_state;
  preg_t      [DecodeWidth*NumSrcMax-1:0]                bt_rd_preg;
  src_state_t [DecodeWidth*NumSrcMax-1:0]                int_bt_state;
  src_state_t [DecodeWidth*NumSrcMax-1:0]                fp_bt_state;
  logic       [          DecodeWidth-1:0]                int_bt_alloc;
  logic       [          DecodeWidth-1:0]                fp_bt_alloc;
  preg_t      [          DecodeWidth-1:0]                bt_alloc_preg;

  always_comb begin : dispatch_decode
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      dis_live[i] = dis_valid_i[i] && !flush_i && !br_killed(dis_uops_i[i].br_mask, br_update_i);
      dis_uop[i] = dis_uops_i[i];
      dis_uop[i].br_mask = br_mask_update(dis_uops_i[i].br_mask, br_update_i);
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
      int_bt_alloc[i]  = dis_live[i] && (dis_uops_i[i].iq != IqNone) &&
                         (dis_uops_i[i].rd_type == RegInt) && (dis_uops_i[i].pdst != '0);
      fp_bt_alloc[i]   = dis_live[i] && (dis_uops_i[i].iq != IqNone) &&
                         (dis_uops_i[i].rd_type == RegFp);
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
      .rd_state_o   (int_bt_state)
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
      .rd_state_o   (fp_bt_state)
  );

  // Source state at dispatch: busy table next state, unless an older slot of the same group
  // writes the register (its busy bit is set only at the end of this cycle).
  always_comb begin : dispatch_sources
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      for (int unsigned s = 0; s < NumSrcMax; s++) begin
        logic group_dep;
        group_dep = 1'b0;
        for (int unsigned j = 0; j < i; j++) begin
          if ((int_bt_alloc[j] && src_type[i][s] == RegInt && src_tag[i][s] == bt_alloc_preg[j]) ||
              (fp_bt_alloc[j] && src_type[i][s] == RegFp && src_tag[i][s] == bt_alloc_preg[j]))
          begin
            group_dep = 1'b1;
          end
        end
        unique case (src_type[i][s])
          RegInt:  src_state[i][s] = int_bt_state[i*NumSrcMax+s];
          RegFp:   src_state[i][s] = fp_bt_state[i*NumSrcMax+s];
          default: src_state[i][s] = SrcReady;
        endcase
        if (group_dep) begin
          src_state[i][s] = SrcBusy;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch: per-queue allocation slots in program order
  // ---------------------------------------------------------------------------------------

  always_comb begin : dispatch_route
    int unsigned       n_int;
    int unsigned       n_mem;
    int unsigned       n_fp;
    logic        [1:0] cls;
    int_alloc_valid_o = '0;
    int_alloc_uop_o   = '0;
    int_alloc_src_o   = '0;
    int_alloc_fp_o    = '0;
    int_alloc_tag_o   = '0;
    int_alloc_cls_o   = '0;
    int_alloc_wake_o  = '0;
    mem_alloc_valid_o = '0;
    mem_alloc_uop_o   = '0;
    mem_alloc_src_o   = '0;
    mem_alloc_fp_o    = '0;
    mem_alloc_tag_o   = '0;
    fp_alloc_valid_o  = '0;
    fp_alloc_uop_o    = '0;
    fp_alloc_src_o    = '0;
    fp_alloc_fp_o     = '0;
    fp_alloc_tag_o    = '0;
    fp_alloc_cls_o    = '0;
    n_int             = 0;
    n_mem             = 0;
    n_fp              = 0;
    cls               = '0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      if (dis_live[i] && dis_uops_i[i].iq == IqInt) begin
        cls = int_class(dis_uops_i[i].fu);
        int_alloc_valid_o[n_int] = 1'b1;
        int_alloc_uop_o[n_int] = dis_uop[i];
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
      if (dis_live[i] && dis_uops_i[i].iq == IqMem) begin
        mem_alloc_valid_o[n_mem] = 1'b1;
        mem_alloc_uop_o[n_mem]   = dis_uop[i];
        for (int unsigned s = 0; s < 2; s++) begin
          mem_alloc_src_o[n_mem][s] = src_state[i][s];
          mem_alloc_fp_o[n_mem][s]  = (src_type[i][s] == RegFp);
          mem_alloc_tag_o[n_mem][s] = src_tag[i][s];
        end
        n_mem++;
      end
      if (dis_live[i] && dis_uops_i[i].iq == IqFp) begin
        fp_alloc_valid_o[n_fp] = 1'b1;
        fp_alloc_uop_o[n_fp]   = dis_uop[i];
        fp_alloc_cls_o[n_fp]   = fp_class(dis_uops_i[i].fp_op);
        for (int unsigned s = 0; s < 3; s++) begin
          fp_alloc_src_o[n_fp][s] = src_state[i][s];
          fp_alloc_fp_o[n_fp][s]  = (src_type[i][s] == RegFp);
          fp_alloc_tag_o[n_fp][s] = src_tag[i][s];
        end
        n_fp++;
      end
    end
  end

endmodule : elm_issue_dispatch
