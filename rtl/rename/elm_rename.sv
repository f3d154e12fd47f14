// elm_rename: rename (R) and dispatch (DS) stages of Elmwood-CPU.
//
// Function: R renames the decode group: integer and FP map tables with dependencies inside the
//   group (elm_rename_map), free lists (elm_rename_free_list), checkpoint allocation and branch
//   masks (elm_rename_ckpt). DS holds the renamed group in the dispatch register and dispatches it
//   when the ROB, issue queues, LQ and SQ have room for the whole group, adding rob_idx, lq_idx and
//   sq_idx from the tails of that cycle. A mispredict (from its checkpoint) or a flush (from the
//   architectural maps) restores maps and free lists in one cycle and clears the dispatch register.
// Latency: two cycles from dec_uops_i to dis_uops_o (R, then DS).
// Handshakes: dec_valid_i/dec_ready_o: the whole group is taken or none of it; dec_ready_o leaves
//   out the flush and the mispredict, in whose cycle decode drops its group. dis_valid_o: the
//   receivers accept every valid slot; it is raised only when all resources fit.
module elm_rename
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic                               clk_i,          // core clock
    input  logic                               rst_ni,         // asynchronous reset, active low
    // ---- Micro-ops from decode ------------------------------------------------------------------
    input  logic        [Cfg.decode_width-1:0] dec_valid_i,    // slot holds a micro-op
    input  uop_t        [Cfg.decode_width-1:0] dec_uops_i,     // micro-ops in program order
    output logic                               dec_ready_o,    // the group is taken this cycle
    // ---- Dispatch -------------------------------------------------------------------------------
    output logic        [Cfg.decode_width-1:0] dis_valid_o,    // slot is dispatched this cycle
    output uop_t        [Cfg.decode_width-1:0] dis_uops_o,     // renamed micro-ops
    // ---- Resources (registered in their units) --------------------------------------------------
    input  rob_idx_t                           rob_tail_i,     // next ROB entry
    input  logic        [       RobIdxWidth:0] rob_free_i,     // free ROB entries
    input  logic        [                 4:0] int_iq_free_i,  // free integer IQ entries
    input  logic        [                 4:0] mem_iq_free_i,  // free memory IQ entries
    input  logic        [                 4:0] fp_iq_free_i,   // free FP IQ entries
    input  lq_idx_t                            lq_tail_i,      // next LQ entry
    input  sq_idx_t                            sq_tail_i,      // next SQ entry
    input  logic        [        LqIdxWidth:0] lq_free_i,      // free LQ entries
    input  logic        [        SqIdxWidth:0] sq_free_i,      // free SQ entries
    // ---- Branch resolution, retirement, flush ---------------------------------------------------
    input  br_update_t                         br_update_i,    // resolution broadcast
    input  retire_map_t [Cfg.retire_width-1:0] retire_i,       // retiring destinations
    input  logic                               flush_i         // commit flush
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned NumIntPregs = Cfg.int_pregs;
  localparam int unsigned NumFpPregs = Cfg.fp_pregs;
  localparam int unsigned NumCheckpoints = Cfg.checkpoints;
  localparam int unsigned NumRobEntries = Cfg.rob_entries;
  localparam int unsigned NumLqEntries = Cfg.lq_entries;
  localparam int unsigned NumSqEntries = Cfg.sq_entries;
  localparam int unsigned NumArchRegsMapped = 32;  // registers mapped at reset per file
  localparam int unsigned NumSrcs = 3;  // rs1, rs2, rs3
  localparam int unsigned CntWidth = $clog2(DecodeWidth + 1);

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  // LQ and SQ users: elm_pkg::uses_lq and uses_sq.

  // (base + offset) modulo size, for base < size and offset < size: one compare and subtract.
  function automatic logic [7:0] wrap_add(logic [7:0] base, logic [7:0] offset, logic [7:0] size);
    logic [8:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    return (sum >= {1'b0, size}) ? 8'(sum - {1'b0, size}) : sum[7:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // R stage: slot classification
  // ---------------------------------------------------------------------------------------------
  logic  [DecodeWidth-1:0]              int_dst;  // destination in the integer file
  logic  [DecodeWidth-1:0]              fp_dst;  // destination in the FP file
  logic  [DecodeWidth-1:0]              branch;  // takes a checkpoint
  logic  [DecodeWidth-1:0][NumSrcs-1:0] int_src;  // source in the integer file
  logic  [DecodeWidth-1:0][NumSrcs-1:0] fp_src;  // source in the FP file
  areg_t [DecodeWidth-1:0][NumSrcs-1:0] src_areg;
  areg_t [DecodeWidth-1:0]              dst_areg;

  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_classify
    assign int_dst[gs] = dec_valid_i[gs] && (dec_uops_i[gs].rd_type == RegInt);
    assign fp_dst[gs] = dec_valid_i[gs] && (dec_uops_i[gs].rd_type == RegFp);
    assign branch[gs] = dec_valid_i[gs] && (dec_uops_i[gs].fu == FuBranch);
    assign int_src[gs][0] = dec_valid_i[gs] && (dec_uops_i[gs].rs1_type == RegInt);
    assign int_src[gs][1] = dec_valid_i[gs] && (dec_uops_i[gs].rs2_type == RegInt);
    assign int_src[gs][2] = dec_valid_i[gs] && (dec_uops_i[gs].rs3_type == RegInt);
    assign fp_src[gs][0] = dec_valid_i[gs] && (dec_uops_i[gs].rs1_type == RegFp);
    assign fp_src[gs][1] = dec_valid_i[gs] && (dec_uops_i[gs].rs2_type == RegFp);
    assign fp_src[gs][2] = dec_valid_i[gs] && (dec_uops_i[gs].rs3_type == RegFp);
    assign src_areg[gs][0] = dec_uops_i[gs].rs1;
    assign src_areg[gs][1] = dec_uops_i[gs].rs2;
    assign src_areg[gs][2] = dec_uops_i[gs].rs3;
    assign dst_areg[gs] = dec_uops_i[gs].rd;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------------------------
  logic                   kill;  // flush or mispredict: nothing renamed or dispatched this cycle
  logic                   r_fire;  // the decode group is renamed into the dispatch register
  logic                   ds_fire;  // the dispatch register is dispatched
  logic                   ds_free;  // the dispatch register is empty or its group fits (no kill)
  logic                   int_avail_ok;  // integer destinations fit
  logic                   fp_avail_ok;  // FP destinations fit
  logic                   ckpt_avail_ok;  // branches fit in the free checkpoints
  logic                   ds_res_ok;  // the dispatch register's group fits in ROB, IQs, LQ and SQ

  logic [DecodeWidth-1:0] ds_valid_q;
  logic [DecodeWidth-1:0] ds_valid_d;

  assign kill = flush_i || (br_update_i.valid && br_update_i.mispredict);
  assign ds_fire = (|ds_valid_q) && ds_res_ok && !kill;
  // The ready leaves the kill out: the branch update and the flush fan out to most of the unit,
  // and a path from them to the ready passes through rename between two other units' halves of
  // the cycle. In a kill cycle decode drops its group whatever the ready says (its flush input is
  // the commit flush or the branch redirect, which comes with every mispredicting update); r_fire
  // and the dispatch register take the kill themselves. a_kill_drops_group checks decode's side.
  assign ds_free = !(|ds_valid_q) || ds_res_ok;
  assign dec_ready_o = ds_free && int_avail_ok && fp_avail_ok && ckpt_avail_ok;
  assign r_fire = (|dec_valid_i) && dec_ready_o && !kill;

  // ---------------------------------------------------------------------------------------------
  // Checkpoints
  // ---------------------------------------------------------------------------------------------
  br_mask_t [   DecodeWidth-1:0]                     br_mask;
  br_tag_t  [   DecodeWidth-1:0]                     br_tag;
  logic     [   DecodeWidth-1:0][NumCheckpoints-1:0] slot_ckpt_alloc;
  logic     [NumCheckpoints-1:0]                     ckpt_alloc;
  logic                                              restore;
  br_tag_t                                           restore_tag;

  elm_rename_ckpt #(
      .NumCheckpoints(NumCheckpoints),
      .NumSlots      (DecodeWidth)
  ) u_ckpt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .branch_i     (branch),
      .avail_ok_o   (ckpt_avail_ok),
      .fire_i       (r_fire),
      .br_mask_o    (br_mask),
      .br_tag_o     (br_tag),
      .alloc_o      (slot_ckpt_alloc),
      .ckpt_alloc_o (ckpt_alloc),
      .br_update_i  (br_update_i),
      .flush_i      (flush_i),
      .restore_o    (restore),
      .restore_tag_o(restore_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Retirement per register file
  // ---------------------------------------------------------------------------------------------
  logic  [RetireWidth-1:0] int_retire;
  logic  [RetireWidth-1:0] fp_retire;
  areg_t [RetireWidth-1:0] retire_rd;
  preg_t [RetireWidth-1:0] retire_pdst;
  preg_t [RetireWidth-1:0] retire_stale;

  for (genvar gr = 0; gr < RetireWidth; gr++) begin : gen_retire
    assign int_retire[gr] = retire_i[gr].valid && (retire_i[gr].rd_type == RegInt);
    assign fp_retire[gr] = retire_i[gr].valid && (retire_i[gr].rd_type == RegFp);
    assign retire_rd[gr] = retire_i[gr].rd;
    assign retire_pdst[gr] = retire_i[gr].pdst;
    assign retire_stale[gr] = retire_i[gr].stale_pdst;
  end

  // ---------------------------------------------------------------------------------------------
  // Integer and FP map tables and free lists
  // ---------------------------------------------------------------------------------------------
  preg_t [DecodeWidth-1:0]              int_pdst;
  preg_t [DecodeWidth-1:0]              fp_pdst;
  preg_t [DecodeWidth-1:0][NumSrcs-1:0] int_prs;
  preg_t [DecodeWidth-1:0][NumSrcs-1:0] fp_prs;
  preg_t [DecodeWidth-1:0]              int_stale;
  preg_t [DecodeWidth-1:0]              fp_stale;
  logic  [NumIntPregs-1:0]              int_arch_used;
  logic  [ NumFpPregs-1:0]              fp_arch_used;

  elm_rename_map #(
      .IsInt         (1'b1),
      .NumPregs      (NumIntPregs),
      .NumSlots      (DecodeWidth),
      .NumSrcs       (NumSrcs),
      .NumRetire     (RetireWidth),
      .NumCheckpoints(NumCheckpoints)
  ) u_int_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (int_src),
      .src_i        (src_areg),
      .src_preg_o   (int_prs),
      .dst_valid_i  (int_dst),
      .dst_i        (dst_areg),
      .dst_preg_i   (int_pdst),
      .stale_preg_o (int_stale),
      .fire_i       (r_fire),
      .ckpt_alloc_i (slot_ckpt_alloc),
      .restore_i    (restore),
      .restore_tag_i(restore_tag),
      .flush_i      (flush_i),
      .retire_i     (int_retire),
      .retire_rd_i  (retire_rd),
      .retire_preg_i(retire_pdst),
      .arch_used_o  (int_arch_used)
  );

  elm_rename_free_list #(
      .NumPregs      (NumIntPregs),
      .NumReserved   (NumArchRegsMapped),
      .NumSlots      (DecodeWidth),
      .NumRelease    (RetireWidth),
      .NumCheckpoints(NumCheckpoints)
  ) u_int_free_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (int_dst),
      .alloc_preg_o  (int_pdst),
      .avail_ok_o    (int_avail_ok),
      .fire_i        (r_fire),
      .alloc_ckpt_i  (br_mask),
      .ckpt_alloc_i  (ckpt_alloc),
      .restore_i     (restore),
      .restore_tag_i (restore_tag),
      .rebuild_i     (flush_i),
      .rebuild_used_i(int_arch_used),
      .release_i     (int_retire),
      .release_preg_i(retire_stale)
  );

  elm_rename_map #(
      .IsInt         (1'b0),
      .NumPregs      (NumFpPregs),
      .NumSlots      (DecodeWidth),
      .NumSrcs       (NumSrcs),
      .NumRetire     (RetireWidth),
      .NumCheckpoints(NumCheckpoints)
  ) u_fp_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (fp_src),
      .src_i        (src_areg),
      .src_preg_o   (fp_prs),
      .dst_valid_i  (fp_dst),
      .dst_i        (dst_areg),
      .dst_preg_i   (fp_pdst),
      .stale_preg_o (fp_stale),
      .fire_i       (r_fire),
      .ckpt_alloc_i (slot_ckpt_alloc),
      .restore_i    (restore),
      .restore_tag_i(restore_tag),
      .flush_i      (flush_i),
      .retire_i     (fp_retire),
      .retire_rd_i  (retire_rd),
      .retire_preg_i(retire_pdst),
      .arch_used_o  (fp_arch_used)
  );

  elm_rename_free_list #(
      .NumPregs      (NumFpPregs),
      .NumReserved   (NumArchRegsMapped),
      .NumSlots      (DecodeWidth),
      .NumRelease    (RetireWidth),
      .NumCheckpoints(NumCheckpoints)
  ) u_fp_free_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (fp_dst),
      .alloc_preg_o  (fp_pdst),
      .avail_ok_o    (fp_avail_ok),
      .fire_i        (r_fire),
      .alloc_ckpt_i  (br_mask),
      .ckpt_alloc_i  (ckpt_alloc),
      .restore_i     (restore),
      .restore_tag_i (restore_tag),
      .rebuild_i     (flush_i),
      .rebuild_used_i(fp_arch_used),
      .release_i     (fp_retire),
      .release_preg_i(retire_stale)
  );

  // ---------------------------------------------------------------------------------------------
  // R stage: renamed micro-ops and their resource needs
  // ---------------------------------------------------------------------------------------------
  uop_t [DecodeWidth-1:0] r_uops;

  always_comb begin : assemble_uops
    for (int i = 0; i < DecodeWidth; i++) begin
      r_uops[i]            = dec_uops_i[i];
      r_uops[i].prs1       = int_prs[i][0] | fp_prs[i][0];
      r_uops[i].prs2       = int_prs[i][1] | fp_prs[i][1];
      r_uops[i].prs3       = int_prs[i][2] | fp_prs[i][2];
      r_uops[i].pdst       = int_dst[i] ? int_pdst[i] : (fp_dst[i] ? fp_pdst[i] : '0);
      r_uops[i].stale_pdst = int_stale[i] | fp_stale[i];
      r_uops[i].br_mask    = br_mask[i];
      r_uops[i].br_tag     = branch[i] ? br_tag[i] : '0;
      r_uops[i].rob_idx    = '0;
      r_uops[i].lq_idx     = '0;
      r_uops[i].sq_idx     = '0;
    end
  end

  // Counts of the group for the dispatch check, registered with the group.
  typedef struct packed {
    logic [CntWidth-1:0] rob;     // micro-ops
    logic [CntWidth-1:0] int_iq;  // integer IQ entries
    logic [CntWidth-1:0] mem_iq;  // memory IQ entries
    logic [CntWidth-1:0] fp_iq;   // FP IQ entries
    logic [CntWidth-1:0] lq;      // LQ entries
    logic [CntWidth-1:0] sq;      // SQ entries
  } need_t;

  need_t r_need;
  need_t ds_need_q;

  always_comb begin : count_need
    r_need = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      if (dec_valid_i[i]) begin
        r_need.rob = r_need.rob + 1'b1;
        if (dec_uops_i[i].iq == IqInt) r_need.int_iq = r_need.int_iq + 1'b1;
        if (dec_uops_i[i].iq == IqMem) r_need.mem_iq = r_need.mem_iq + 1'b1;
        if (dec_uops_i[i].iq == IqFp) r_need.fp_iq = r_need.fp_iq + 1'b1;
        if (uses_lq(dec_uops_i[i].fu, dec_uops_i[i].amo_op)) r_need.lq = r_need.lq + 1'b1;
        if (uses_sq(dec_uops_i[i].fu, dec_uops_i[i].amo_op)) r_need.sq = r_need.sq + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DS stage: dispatch register
  // ---------------------------------------------------------------------------------------------
  uop_t     [DecodeWidth-1:0] ds_uop_q;
  br_mask_t [DecodeWidth-1:0] ds_mask_q;  // kept apart: updated by every resolution
  br_mask_t [DecodeWidth-1:0] ds_mask_d;
  br_mask_t [DecodeWidth-1:0] ds_mask_now;  // with this cycle's resolution applied

  assign ds_res_ok = (rob_free_i >= (RobIdxWidth + 1)'(ds_need_q.rob)) &&
                     (int_iq_free_i >= 5'(ds_need_q.int_iq)) &&
                     (mem_iq_free_i >= 5'(ds_need_q.mem_iq)) &&
                     (fp_iq_free_i >= 5'(ds_need_q.fp_iq)) &&
                     (lq_free_i >= (LqIdxWidth + 1)'(ds_need_q.lq)) &&
                     (sq_free_i >= (SqIdxWidth + 1)'(ds_need_q.sq));

  always_comb begin : next_ds_valid
    ds_valid_d = ds_valid_q;
    if (kill) begin
      ds_valid_d = '0;
    end else if (ds_free) begin
      ds_valid_d = r_fire ? dec_valid_i : '0;
    end
  end

  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_ds_mask
    assign ds_mask_now[gs] = br_mask_update(ds_mask_q[gs], br_update_i);
    assign ds_mask_d[gs]   = r_fire ? br_mask[gs] : ds_mask_now[gs];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_ds_ctrl
    if (!rst_ni) begin
      ds_valid_q <= '0;
      ds_mask_q  <= '0;
      ds_need_q  <= '0;
    end else begin
      ds_valid_q <= ds_valid_d;
      ds_mask_q  <= ds_mask_d;
      if (r_fire) begin
        ds_need_q <= r_need;
      end
    end
  end

  // Datapath register: loaded with each renamed group, no reset.
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_ds_uop
    always_ff @(posedge clk_i) begin : reg_ds_uop
      if (r_fire && dec_valid_i[gs]) begin
        ds_uop_q[gs] <= r_uops[gs];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DS stage: dispatch indices
  // ---------------------------------------------------------------------------------------------
  always_comb begin : assemble_dispatch
    logic [7:0] rob_pos;
    logic [7:0] lq_pos;
    logic [7:0] sq_pos;
    rob_pos = '0;
    lq_pos  = '0;
    sq_pos  = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      dis_uops_o[i]         = ds_uop_q[i];
      dis_uops_o[i].br_mask = ds_mask_now[i];
      dis_uops_o[i].rob_idx = rob_idx_t'(wrap_add(8'(rob_tail_i), rob_pos, 8'(NumRobEntries)));
      dis_uops_o[i].lq_idx  = lq_idx_t'(wrap_add(8'(lq_tail_i), lq_pos, 8'(NumLqEntries)));
      dis_uops_o[i].sq_idx  = sq_idx_t'(wrap_add(8'(sq_tail_i), sq_pos, 8'(NumSqEntries)));
      if (ds_valid_q[i]) begin
        rob_pos = rob_pos + 1'b1;
        if (uses_lq(ds_uop_q[i].fu, ds_uop_q[i].amo_op)) lq_pos = lq_pos + 1'b1;
        if (uses_sq(ds_uop_q[i].fu, ds_uop_q[i].amo_op)) sq_pos = sq_pos + 1'b1;
      end
    end
  end

  assign dis_valid_o = ds_fire ? ds_valid_q : '0;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (DecodeWidth < 1 || DecodeWidth > elm_cfg_pkg::MaxWidth) begin : gen_chk_width
    $fatal(1, "elm_rename: Cfg.decode_width must be in [1, MaxWidth]");
  end

  if (NumRobEntries > 255 || NumLqEntries > 255 || NumSqEntries > 255) begin : gen_chk_idx
    $fatal(1, "elm_rename: ROB, LQ and SQ sizes must fit the 8-bit index adders");
  end

  if (NumIntPregs < NumArchRegsMapped + DecodeWidth || NumIntPregs > elm_cfg_pkg::MaxIntPregs)
  begin : gen_chk_int_pregs
    $fatal(1, "elm_rename: Cfg.int_pregs must be in [32 + decode_width, MaxIntPregs]");
  end

  if (NumFpPregs < NumArchRegsMapped + DecodeWidth || NumFpPregs > elm_cfg_pkg::MaxFpPregs)
  begin : gen_chk_fp_pregs
    $fatal(1, "elm_rename: Cfg.fp_pregs must be in [32 + decode_width, MaxFpPregs]");
  end

  if (NumCheckpoints < 1 || NumCheckpoints > elm_cfg_pkg::MaxCheckpoints) begin : gen_chk_ckpt
    $fatal(1, "elm_rename: Cfg.checkpoints must be in [1, MaxCheckpoints]");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Valid slots are contiguous from slot 0 (decode group and dispatch register).
  function automatic logic contiguous(logic [DecodeWidth-1:0] v);
    logic [DecodeWidth:0] ext;
    ext = {1'b0, v};
    return ((ext + 1'b1) & ext) == '0;
  endfunction

  a_dec_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contiguous(dec_valid_i));

  a_ds_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contiguous(ds_valid_q));

  // Decode holds a group that was not taken.
  a_dec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|dec_valid_i && !dec_ready_o && !kill) |=> (dec_valid_i == $past(
      dec_valid_i
  )));

  // A group waiting in the dispatch register stays unchanged until dispatched or killed.
  a_ds_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|ds_valid_q && !ds_fire && !kill) |=> (ds_valid_q == $past(
      ds_valid_q
  )) && (ds_uop_q == $past(
      ds_uop_q
  )));

  // Every micro-op of the dispatch register is younger than the mispredicting branch.
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_chk_slot
    a_ds_killed_by_branch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ds_valid_q[gs] && br_update_i.valid && br_update_i.mispredict && !flush_i) |->
        ds_mask_q[gs][br_update_i.br_tag]);
  end

  // A kill drops the decode group whatever dec_ready_o says: decode offers nothing in the next
  // cycle (its register is cleared and takes no packet in the kill cycle).
  a_kill_drops_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |=> (dec_valid_i == '0));

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ds_valid_q
  ) && !$isunknown(
      dis_valid_o
  ) && !$isunknown(
      dec_ready_o
  ));
`endif

endmodule : elm_rename
