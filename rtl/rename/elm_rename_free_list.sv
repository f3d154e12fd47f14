// elm_rename_free_list: free list of one physical register file, with per-checkpoint recovery.
//
// Function: free registers are a pool bit vector (1 = free) and a registered list of NumSlots
//   pre-selected free registers taken out of the pool, with registered valid flags (thermometer
//   from entry 0). The k-th destination of the rename group (program order) takes list entry k,
//   and the group fits when the flag of its number of destinations is set, so allocation
//   neither counts nor selects. Each cycle without recovery the entries left after the pops
//   shift down and the free places are filled from the registered pool by a saturating prefix
//   count (elm_rename_rank). Per checkpoint, an allocated-since vector collects the registers
//   popped by micro-ops younger than the checkpoint; a mispredict ORs the vector of its
//   checkpoint back into the pool in one cycle. A flush rebuilds the pool as the complement of
//   the registers the architectural map holds. Both keep the list and skip the refill of their
//   cycle. Retirement returns stale registers to the pool.
// Latency: alloc_preg_o and avail_ok_o are muxes of registers selected by need_i; a released or
//   restored register reaches the pool in the next cycle and the list one cycle later.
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
  localparam logic [CntWidth-1:0] ListSize = CntWidth'(NumSlots);

  // Tag bits above the configured checkpoints are zero.
  logic unused_tag;
  assign unused_tag = ^restore_tag_i;

  // One-hot vector of a register number.
  function automatic logic [NumPregs-1:0] preg_onehot(logic [PregIdxWidth-1:0] idx);
    logic [NumPregs-1:0] v;
    v      = '0;
    v[idx] = 1'b1;
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registered state
  // ---------------------------------------------------------------------------------------------
  logic  [NumPregs-1:0] pool_q;  // free registers not in the list
  logic  [NumPregs-1:0] pool_d;
  preg_t [NumSlots-1:0] list_q;  // pre-selected free registers, entry 0 first
  preg_t [NumSlots-1:0] list_d;
  logic  [NumSlots-1:0] list_vld_q;  // entry k valid: at least k + 1 registers pre-selected
  logic  [NumSlots-1:0] list_vld_d;
  logic  [CntWidth-1:0] list_cnt_q;  // valid entries
  logic  [CntWidth-1:0] list_cnt_d;
  logic                 refill;  // no recovery this cycle: the list is refilled from the pool

  assign refill = !(restore_i || rebuild_i);

  // ---------------------------------------------------------------------------------------------
  // Allocation: list entries only
  // ---------------------------------------------------------------------------------------------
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

  // The group fits when entry num_need - 1 is valid (valid flags are a thermometer).
  always_comb begin : avail
    avail_ok_o = 1'b1;
    for (int n = 1; n <= NumSlots; n++) begin
      if (num_need == CntWidth'(n)) begin
        avail_ok_o = list_vld_q[n-1];
      end
    end
  end

  for (genvar gs = 0; gs < NumSlots; gs++) begin : gen_alloc
    assign alloc_preg_o[gs] = list_q[need_rank[gs]];
  end

  // ---------------------------------------------------------------------------------------------
  // Refill: the entries left after the pops shift down, candidates fill the rest
  // ---------------------------------------------------------------------------------------------
  logic [NumPregs-1:0][CntWidth-1:0] rank;  // free pool registers below each register (saturated)
  logic [CntWidth-1:0]               pool_total;  // free pool registers (saturated)

  elm_rename_rank #(
      .N       (NumPregs),
      .MaxCount(NumSlots)
  ) u_rank (
      .in_i   (pool_q),
      .rank_o (rank),
      .total_o(pool_total)
  );

  // Candidate k: the pool register whose rank is k (valid when k < pool_total).
  preg_t [NumSlots-1:0] cand;

  always_comb begin : select_cand
    for (int k = 0; k < NumSlots; k++) begin
      cand[k] = '0;
      for (int j = 0; j < NumPregs; j++) begin
        if (pool_q[j] && (rank[j] == CntWidth'(k))) begin
          cand[k] = cand[k] | preg_t'(j);
        end
      end
    end
  end

  // fire_i comes late (resolution, resource counts): it only selects the number of pops.
  logic [CntWidth-1:0] num_pop;  // entries allocated this cycle
  logic [CntWidth-1:0] num_left;  // valid entries after the pops
  logic [CntWidth-1:0] num_take;  // candidates moved into the list

  assign num_pop  = fire_i ? num_need : '0;
  assign num_left = list_cnt_q - num_pop;
  assign num_take = ((ListSize - num_left) < pool_total) ? (ListSize - num_left) : pool_total;

  always_comb begin : merge_list
    list_d     = list_q;
    list_vld_d = list_vld_q;
    list_cnt_d = list_cnt_q;
    if (refill) begin
      for (int k = 0; k < NumSlots; k++) begin
        list_d[k] = '0;
        for (int m = 0; m < NumSlots; m++) begin
          // entry k takes old entry k + num_pop while one is left, then candidate k - num_left
          if ((CntWidth'(k) < num_left) && (32'(num_pop) + k == m)) begin
            list_d[k] = list_q[m];
          end
          if ((CntWidth'(k) >= num_left) && (32'(num_left) + m == k)) begin
            list_d[k] = cand[m];
          end
        end
      end
      list_cnt_d = num_left + num_take;
      for (int k = 0; k < NumSlots; k++) begin
        list_vld_d[k] = (CntWidth'(k) < list_cnt_d);
      end
    end
  end

  // Datapath: an entry is only read while its valid flag is set.
  always_ff @(posedge clk_i) begin : reg_list
    if (refill) begin
      list_q <= list_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_list_ctrl
    if (!rst_ni) begin
      list_vld_q <= '0;
      list_cnt_q <= '0;
    end else begin
      list_vld_q <= list_vld_d;
      list_cnt_q <= list_cnt_d;
    end
  end

  // Registers held by the list, to keep them out of the pool on recovery.
  logic [NumPregs-1:0] list_mask;

  always_comb begin : decode_list
    list_mask = '0;
    for (int k = 0; k < NumSlots; k++) begin
      if (list_vld_q[k]) begin
        list_mask = list_mask | preg_onehot(list_q[k][PregIdxWidth-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocated-since updates
  // ---------------------------------------------------------------------------------------------
  // pop_ckpt[k]: checkpoints older than the micro-op taking entry k.
  br_mask_t [NumSlots-1:0] pop_ckpt;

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

  logic [NumCheckpoints-1:0][NumPregs-1:0] since_q;
  logic [NumCheckpoints-1:0][NumPregs-1:0] since_d;

  always_comb begin : next_since
    for (int c = 0; c < NumCheckpoints; c++) begin
      since_d[c] = ckpt_alloc_i[c] ? '0 : since_q[c];
      for (int k = 0; k < NumSlots; k++) begin
        if ((CntWidth'(k) < num_need) && pop_ckpt[k][c]) begin
          since_d[c] = since_d[c] | preg_onehot(list_q[k][PregIdxWidth-1:0]);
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
  // Pool
  // ---------------------------------------------------------------------------------------------
  logic [NumPregs-1:0] released;
  logic [NumPregs-1:0] taken;  // pool registers moved into the list
  logic [NumPregs-1:0] restored;  // registers a mispredict returns

  always_comb begin : decode_release
    released = '0;
    for (int r = 0; r < NumRelease; r++) begin
      if (release_i[r]) begin
        released = released | preg_onehot(release_preg_i[r][PregIdxWidth-1:0]);
      end
    end
  end

  for (genvar gj = 0; gj < NumPregs; gj++) begin : gen_take
    assign taken[gj] = refill && pool_q[gj] && (rank[gj] < num_take);
  end

  // A register that an older restore already returned and the list has taken since stays in
  // the allocated-since vector of an older checkpoint: the list mask keeps it out of the pool.
  assign restored = since_q[restore_tag_i[CkptIdxWidth-1:0]] & ~list_mask;

  always_comb begin : next_pool
    pool_d = (pool_q & ~taken) | released;
    if (restore_i) begin
      pool_d = pool_d | restored;
    end
    if (rebuild_i) begin
      pool_d = ~rebuild_used_i & ~list_mask;
    end
  end

  // Reset: registers below NumReserved hold the identity mapping, the rest are in the pool; the
  // list is empty and fills in the first cycle after reset.
  function automatic logic [NumPregs-1:0] free_at_reset();
    logic [NumPregs-1:0] v;
    for (int j = 0; j < NumPregs; j++) begin
      v[j] = (j >= NumReserved);
    end
    return v;
  endfunction

  localparam logic [NumPregs-1:0] FreeReset = free_at_reset();

  always_ff @(posedge clk_i or negedge rst_ni) begin : reg_pool
    if (!rst_ni) begin
      pool_q <= FreeReset;
    end else begin
      pool_q <= pool_d;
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

  // A released register is neither in the pool nor in the list, and no register is released
  // twice in a cycle.
  a_release_not_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rebuild_i |-> ((released & (pool_q | list_mask)) == '0));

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

  // The valid flags are the thermometer code of the count.
  a_list_vld_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (list_cnt_q <= ListSize) && (list_vld_q == NumSlots'((1 << list_cnt_q) - 1)));

  // After a refill the list is full, or the pool gave it every register it had.
  a_list_full_or_pool_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(
      refill
  ) && $past(
      rst_ni
  )) |-> (list_vld_q[NumSlots-1] || ((pool_q & ~$past(
      released
  )) == '0)));

  // List entries are distinct in-range registers, none of them in the pool.
  for (genvar gk = 0; gk < NumSlots; gk++) begin : gen_chk_list
    a_list_not_in_pool :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_vld_q[gk] |-> !pool_q[list_q[gk][PregIdxWidth-1:0]]);
    a_list_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_vld_q[gk] |-> (32'(list_q[gk]) < NumPregs));
    for (genvar gm = gk + 1; gm < NumSlots; gm++) begin : gen_pair
      a_list_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_vld_q[gm] |-> (list_q[gk] != list_q[gm]));
    end
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pool_q
  ) && !$isunknown(
      list_vld_q
  ) && !$isunknown(
      list_cnt_q
  ) && !$isunknown(
      avail_ok_o
  ));
`endif

endmodule : elm_rename_free_list
