// elm_rename_free_list: free list of one physical register file, with per-checkpoint recovery.
//
// Function: one bit per physical register (1 = free). The k-th destination of the rename group
//   (program order) takes the k-th free register, found by a saturating prefix count
//   (elm_rename_rank) of the registered vector, so pops need no search loop. Per checkpoint, an
//   allocated-since vector collects the registers popped by micro-ops younger than the checkpoint;
//   a mispredict ORs the vector of its checkpoint back into the free list in one cycle. A flush
//   rebuilds the list as the complement of the registers the architectural map holds. Retirement
//   returns stale registers.
// Latency: alloc_preg_o and avail_ok_o are combinational from registers and need_i; every update
//   is visible in the next cycle.
module elm_rename_free_list
  import elm_pkg::*;
#(
    parameter int unsigned NumPregs = 128,  // physical registers of this file
    parameter int unsigned NumReserved = 32,  // registers 0 .. NumReserved-1 are mapped at reset
    parameter int unsigned NumSlots = 4,  // rename slots per cycle
    parameter int unsigned NumRelease = 4,  // retire slots per cycle
    parameter int unsigned NumCheckpoints = 8  // map-table checkpoints
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic                          clk_i,           // core clock
    input  logic                          rst_ni,          // asynchronous reset, active low
    // ---- Allocation (rename stage) --------------------------------------------------------------
    input  logic     [      NumSlots-1:0] need_i,          // slot has a destination here
    output preg_t    [      NumSlots-1:0] alloc_preg_o,    // register given to each slot
    output logic                          avail_ok_o,      // enough free registers
    input  logic                          fire_i,          // the group is renamed
    input  br_mask_t [      NumSlots-1:0] alloc_ckpt_i,    // checkpoints older than slot
    input  logic     [NumCheckpoints-1:0] ckpt_alloc_i,    // checkpoints taken (with fire)
    // ---- Recovery -------------------------------------------------------------------------------
    input  logic                          restore_i,       // mispredict of restore_tag_i
    input  br_tag_t                       restore_tag_i,   // checkpoint to recover
    input  logic                          rebuild_i,       // flush: rebuild from arch map
    input  logic     [      NumPregs-1:0] rebuild_used_i,  // registers the arch map holds
    // ---- Retirement -----------------------------------------------------------------------------
    input  logic     [    NumRelease-1:0] release_i,       // slot frees a register
    input  preg_t    [    NumRelease-1:0] release_preg_i   // stale register freed
);

  localparam int unsigned CntWidth = $clog2(NumSlots + 1);
  localparam int unsigned PregIdxWidth = elm_cfg_pkg::idx_width(NumPregs);
  localparam int unsigned CkptIdxWidth = elm_cfg_pkg::idx_width(NumCheckpoints);

  // Tag bits above the configured checkpoints are zero.
  logic unused_tag;
  assign unused_tag = ^restore_tag_i;

  // ---------------------------------------------------------------------------------------------
  // Candidates: the first NumSlots free registers
  // ---------------------------------------------------------------------------------------------
  logic [NumPregs-1:0]               free_q;
  logic [NumPregs-1:0]               free_d;
  logic [NumPregs-1:0][CntWidth-1:0] rank;  // free registers below each register (saturated)
  logic [CntWidth-1:0]               total;  // free registers (saturated)

  elm_rename_rank #(
      .N       (NumPregs),
      .MaxCount(NumSlots)
  ) u_rank (
      .in_i   (free_q),
      .rank_o (rank),
      .total_o(total)
  );

  // need_rank[i]: destinations of this file in slots older than i; num_need: all of them.
  logic [NumSlots-1:0][CntWidth-1:0] need_rank;
  logic [CntWidth-1:0]               num_need;

  always_comb begin : count_need
    num_need = '0;
    for (int i = 0; i < NumSlots; i++) begin
      need_rank[i] = num_need;
      num_need     = num_need + CntWidth'(need_i[i]);
    end
  end

  assign avail_ok_o = (total >= num_need);

  // Candidate k: the free register whose rank is k.
  preg_t [NumSlots-1:0] cand;

  always_comb begin : select_cand
    for (int k = 0; k < NumSlots; k++) begin
      cand[k] = '0;
      for (int j = 0; j < NumPregs; j++) begin
        if (free_q[j] && (rank[j] == CntWidth'(k))) begin
          cand[k] = cand[k] | preg_t'(j);
        end
      end
    end
  end

  for (genvar gs = 0; gs < NumSlots; gs++) begin : gen_alloc
    assign alloc_preg_o[gs] = cand[need_rank[gs]];
  end

  // ---------------------------------------------------------------------------------------------
  // Pops and allocated-since updates
  // ---------------------------------------------------------------------------------------------
  // pop_ckpt[k]: checkpoints older than the micro-op taking candidate k.
  br_mask_t [NumSlots-1:0] pop_ckpt;
  logic     [NumPregs-1:0] popped;

  always_comb begin : map_pop_ckpt
    pop_ckpt = '0;
    for (int k = 0; k < NumSlots; k++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (need_i[i] && (need_rank[i] == CntWidth'(k))) begin
          pop_ckpt[k] = pop_ckpt[k] | alloc_ckpt_i[i];
        end
      end
    end
  end

  for (genvar gj = 0; gj < NumPregs; gj++) begin : gen_pop
    assign popped[gj] = fire_i && free_q[gj] && (rank[gj] < num_need);
  end

  logic [NumCheckpoints-1:0][NumPregs-1:0] since_q;
  logic [NumCheckpoints-1:0][NumPregs-1:0] since_d;

  always_comb begin : next_since
    for (int c = 0; c < NumCheckpoints; c++) begin
      since_d[c] = ckpt_alloc_i[c] ? '0 : since_q[c];
      for (int j = 0; j < NumPregs; j++) begin
        if (popped[j] && pop_ckpt[rank[j]][c]) begin
          since_d[c][j] = 1'b1;
        end
      end
    end
  end

  // Datapath: only read for a busy checkpoint, which was cleared when it was taken.
  always_ff @(posedge clk_i) begin : reg_since
    if (fire_i) begin
      since_q <= since_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Free vector
  // ---------------------------------------------------------------------------------------------
  logic [NumPregs-1:0] released;

  always_comb begin : decode_release
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_i[r]) begin
        released[release_preg_i[r][PregIdxWidth-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin : next_free
    free_d = (free_q & ~popped) | released;
    if (restore_i) begin
      free_d = free_d | since_q[restore_tag_i[CkptIdxWidth-1:0]];
    end
    if (rebuild_i) begin
      free_d = ~rebuild_used_i;
    end
  end

  // Reset: registers below NumReserved hold the identity mapping, the rest are free.
  function automatic logic [NumPregs-1:0] free_at_reset();
    logic [NumPregs-1:0] v;
    for (int j = 0; j < NumPregs; j++) begin
      v[j] = (j >= NumReserved);
    end
    return v;
  endfunction

  localparam logic [NumPregs-1:0] FreeReset = free_at_reset();

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_free
    if (!rst_ni) begin
      free_q <= FreeReset;
    end else begin
      free_q <= free_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumPregs < NumReserved + NumSlots || NumPregs > (1 << PregWidth)) begin : gen_chk_pregs
    $fatal(1, "elm_rename_free_list: NumPregs must be in [NumReserved + NumSlots, 2^PregWidth]");
  end

  if (NumCheckpoints < 1 || NumCheckpoints > $bits(br_mask_t)) begin : gen_chk_ckpt
    $fatal(1, "elm_rename_free_list: NumCheckpoints must be in [1, MaxCheckpoints]");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // A register is only popped when the group fits.
  a_pop_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> avail_ok_o);

  // A released register is not free already, and no register is released twice in a cycle.
  a_release_not_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rebuild_i |-> ((released & free_q) == '0));

  for (genvar gr = 0; gr < NumRelease; gr++) begin : gen_chk_release
    if (NumPregs < (1 << PregWidth)) begin : gen_chk_range
      a_release_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_i[gr] |-> (release_preg_i[gr] < preg_t'(NumPregs)));
    end
    for (genvar gq = gr + 1; gq < NumRelease; gq++) begin : gen_pair
      a_release_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (release_i[gr] && release_i[gq]) |-> (release_preg_i[gr] != release_preg_i[gq]));
    end
  end

  // Pops and recovery are never in the same cycle.
  a_pop_not_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_i |-> !(restore_i || rebuild_i));

  a_free_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(free_q));
`endif

endmodule : elm_rename_free_list
