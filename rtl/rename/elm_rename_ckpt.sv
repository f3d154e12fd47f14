// elm_rename_ckpt: checkpoint allocation, branch masks and branch resolution bookkeeping.
//
// Function: keeps a busy bit per checkpoint and, per checkpoint, the mask of the checkpoints
//   older than it. Every branch of the rename group takes the k-th free checkpoint (k = its number
//   among the group's branches); br_mask of a slot is the busy checkpoints, minus the one resolved
//   correctly in this cycle, plus those taken by older branches of the group. A correct resolution
//   frees its checkpoint; a mispredict frees its checkpoint and every younger one; a flush frees
//   all of them.
// Latency: outputs are combinational from registers, branch_i and br_update_i; updates are
//   visible in the next cycle.
module elm_rename_ckpt
  import elm_pkg::*;
#(
    parameter int unsigned NumCheckpoints = 8,  // map-table checkpoints
    parameter int unsigned NumSlots       = 4   // rename slots per cycle
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // async reset, active low
    // ---- Allocation (rename stage) --------------------------------------------------------------
    input logic [NumSlots-1:0] branch_i,  // slot holds a branch
    output logic avail_ok_o,  // enough free checkpoints
    input logic fire_i,  // the group is renamed
    output br_mask_t [NumSlots-1:0] br_mask_o,  // older unresolved branches
    output br_tag_t [NumSlots-1:0] br_tag_o,  // checkpoint of each branch
    output logic [NumSlots-1:0][NumCheckpoints-1:0] alloc_o,  // slot takes checkpoint (fire)
    output logic [NumCheckpoints-1:0] ckpt_alloc_o,  // checkpoints taken (fire)
    // ---- Resolution and flush -------------------------------------------------------------------
    input br_update_t br_update_i,  // branch resolution
    input logic flush_i,  // commit flush
    output logic restore_o,  // mispredict to recover from
    output br_tag_t restore_tag_o  // its checkpoint
);

  localparam int unsigned CntWidth = $clog2(NumSlots + 1);
  localparam int unsigned CkptIdxWidth = elm_cfg_pkg::idx_width(NumCheckpoints);

  logic     [NumCheckpoints-1:0] busy_q;
  logic     [NumCheckpoints-1:0] busy_d;
  br_mask_t [NumCheckpoints-1:0] older_q;  // checkpoints older than each checkpoint
  br_mask_t [NumCheckpoints-1:0] older_d;

  logic                          resolve_ok;  // correct resolution this cycle
  logic                          mispredict;  // mispredict this cycle
  logic     [  CkptIdxWidth-1:0] upd_idx;  // checkpoint of the resolution
  br_mask_t                      resolved_bit;  // bit cleared by a correct resolution

  // The ROB, LQ and SQ fields of the resolution are for the units that hold those queues.
  logic                          unused_upd;
  assign unused_upd = ^{br_update_i.rob_idx, br_update_i.lq_idx, br_update_i.sq_idx};

  assign upd_idx = br_update_i.br_tag[CkptIdxWidth-1:0];
  assign resolve_ok = br_update_i.valid && !br_update_i.mispredict;
  assign mispredict = br_update_i.valid && br_update_i.mispredict;
  assign resolved_bit = resolve_ok ? (br_mask_t'(1) << upd_idx) : '0;

  assign restore_o = mispredict && !flush_i;
  assign restore_tag_o = br_update_i.br_tag;

  // ---------------------------------------------------------------------------------------------
  // Allocation: the k-th branch of the group takes the k-th free checkpoint
  // ---------------------------------------------------------------------------------------------
  logic [NumCheckpoints-1:0]                     free_ckpt;
  logic [NumCheckpoints-1:0][      CntWidth-1:0] rank;
  logic [      CntWidth-1:0]                     total;
  logic [      NumSlots-1:0][      CntWidth-1:0] br_rank;
  logic [      CntWidth-1:0]                     num_branch;
  logic [      NumSlots-1:0][NumCheckpoints-1:0] sel;  // slot would take checkpoint

  assign free_ckpt = ~busy_q;

  elm_rename_rank #(
      .N       (NumCheckpoints),
      .MaxCount(NumSlots)
  ) u_rank (
      .in_i   (free_ckpt),
      .rank_o (rank),
      .total_o(total)
  );

  always_comb begin : count_branch
    num_branch = '0;
    for (int i = 0; i < NumSlots; i++) begin
      br_rank[i] = num_branch;
      num_branch = num_branch + CntWidth'(branch_i[i]);
    end
  end

  assign avail_ok_o = (total >= num_branch);

  always_comb begin : select_ckpt
    for (int i = 0; i < NumSlots; i++) begin
      br_tag_o[i] = '0;
      for (int c = 0; c < NumCheckpoints; c++) begin
        sel[i][c] = branch_i[i] && free_ckpt[c] && (rank[c] == br_rank[i]);
        if (sel[i][c]) begin
          br_tag_o[i] = br_tag_o[i] | br_tag_t'(c);
        end
      end
    end
  end

  assign alloc_o = fire_i ? sel : '0;

  always_comb begin : combine_alloc
    ckpt_alloc_o = '0;
    for (int i = 0; i < NumSlots; i++) begin
      ckpt_alloc_o = ckpt_alloc_o | alloc_o[i];
    end
  end

  // Branch masks: busy checkpoints (minus the one resolved now) and older branches of the group.
  always_comb begin : build_masks
    br_mask_t m;
    m = br_mask_t'(busy_q) & ~resolved_bit;
    for (int i = 0; i < NumSlots; i++) begin
      br_mask_o[i] = m;
      m = m | br_mask_t'(sel[i]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------------------------
  always_comb begin : next_state
    busy_d  = busy_q & ~NumCheckpoints'(resolved_bit);
    older_d = older_q;
    for (int c = 0; c < NumCheckpoints; c++) begin
      older_d[c] = older_q[c] & ~resolved_bit;
    end
    if (mispredict) begin
      // The branch and every younger checkpoint are freed.
      busy_d[upd_idx] = 1'b0;
      for (int c = 0; c < NumCheckpoints; c++) begin
        if (older_q[c][br_update_i.br_tag]) begin
          busy_d[c] = 1'b0;
        end
      end
    end
    for (int i = 0; i < NumSlots; i++) begin
      for (int c = 0; c < NumCheckpoints; c++) begin
        if (alloc_o[i][c]) begin
          busy_d[c]  = 1'b1;
          older_d[c] = br_mask_o[i];
        end
      end
    end
    if (flush_i) begin
      busy_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_state
    if (!rst_ni) begin
      busy_q  <= '0;
      older_q <= '0;
    end else begin
      busy_q  <= busy_d;
      older_q <= older_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumCheckpoints < 1 || NumCheckpoints > $bits(br_mask_t)) begin : gen_chk_ckpt
    $fatal(1, "elm_rename_ckpt: NumCheckpoints must be in [1, MaxCheckpoints]");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Only busy checkpoints resolve, and only within range.
  a_resolve_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (br_update_i.valid && !flush_i) |-> busy_q[upd_idx]);

  if (NumCheckpoints < (1 << BrTagWidth)) begin : gen_chk_tag_range
    a_resolve_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      br_update_i.valid |-> (br_update_i.br_tag < br_tag_t'(NumCheckpoints)));
  end

  // Checkpoints are taken only when free and only when the group fits.
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ckpt_alloc_o & busy_q) == '0);

  a_alloc_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> avail_ok_o);

  a_fire_not_mispredict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> !mispredict && !flush_i);

  // Each branch of a renamed group takes exactly one checkpoint.
  for (genvar gs = 0; gs < NumSlots; gs++) begin : gen_chk_slot
    a_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (fire_i && branch_i[gs]) |-> $onehot(
        sel[gs]
    ));
  end

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(busy_q));
`endif

endmodule : elm_rename_ckpt
