// elm_iq_mem: memory issue queue, out of order with strictly age-ordered selection.
//
// Function: up to NumAlloc micro-ops per cycle are written into free entries (the k-th slot
//   takes the k-th free entry, a chain of priority encoders); the common age matrix
//   (elm_iq_age_order) orders them and elm_iq_src keeps the sources. On
//   each address pipe the oldest ready entry issues past older entries that wait: port 0 (or
//   the only ready port) takes the oldest ready entry, port 1 the oldest of the rest. A load
//   may issue ahead of an older store whose address is unknown (the LSU's ordering check and,
//   for loads it predicts dependent, its store-set wait repair or prevent a wrong guess).
//   Barriers: a FENCE is ready only when it is the oldest entry and is the last micro-op
//   selected in its cycle; nothing is selected while it or a ROB-head operation (LR, SC, AMO)
//   is in RF (from AG on the LSU holds port_ready_i low until the fence is satisfied or the
//   operation is performed); no entry younger than an unissued FENCE or ROB-head operation is
//   ready. The select sees no branch update, load cancel or flush of its cycle: a grant they
//   kill or cancel is cleared at the RF register's input. A micro-op cancelled then or in RF
//   (a load it rests on was cancelled) stays in its entry; it is freed when it leaves RF valid.
// Latency: allocated in cycle c, selectable in c + 1; select in c, RF in c + 1 (rf_*_o).
// Handshakes: the caller allocates only when free_cnt_o (registered) allows.
module elm_iq_mem
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter int unsigned NumEntries = 24,  // queue entries
    parameter int unsigned NumPorts   = 2,   // address pipes (1 or 2)
    parameter int unsigned NumAlloc   = 4,   // allocation slots per cycle
    parameter int unsigned NumSrc     = 2    // sources (base, store data)
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                    clk_i,              // clock
    input  logic                                    rst_ni,             // async reset, active low
    // ---- Allocation (slots in program order, contiguous from slot 0) ----------------------
    input  logic         [NumAlloc-1:0]             alloc_valid_i,      // slot allocates an entry
    input  mem_payload_t [NumAlloc-1:0]             alloc_uop_i,        // payload (mask updated)
    input  alloc_src_t   [NumAlloc-1:0][NumSrc-1:0] alloc_src_i,        // source states, this cycle
    input  logic         [NumAlloc-1:0][NumSrc-1:0] alloc_fp_i,         // source is an FP register
    input  preg_t        [NumAlloc-1:0][NumSrc-1:0] alloc_tag_i,        // source register
    output logic         [         4:0]             free_cnt_o,         // free entries (registered)
    // ---- Wakeup, cancel, squash -----------------------------------------------------------
    input  spec_wakeup_t [ MaxWake-1:0]             wake_i,             // wakeup buses
    input  ld_dep_t                                 cancel_i,           // load cancel per pipe
    input  br_update_t                              br_update_i,        // branch resolution
    input  logic                                    flush_i,            // empty the queue
    input  logic                                    head_valid_i,       // head permission
    input  rob_idx_t                                head_idx_i,         // ROB head
    input  logic                                    head_valid_next_i,  // ... next cycle
    input  rob_idx_t                                head_idx_next_i,    // ... next cycle
    // ---- Select ---------------------------------------------------------------------------
    input  logic         [NumPorts-1:0]             port_ready_i,       // pipe takes a micro-op
    // ---- RF stage -------------------------------------------------------------------------
    output logic         [NumPorts-1:0]             rf_valid_o,         // leaves RF to the pipe
    output mem_payload_t [NumPorts-1:0]             rf_uop_o            // payload in RF
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned CntWidth = $clog2(NumEntries + 1);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [NumEntries-1:0] vec_t;

  // ---- State ----------------------------------------------------------------------------
  vec_t valid_q, valid_d;
  vec_t issued_q, issued_d;  // in RF (returns to the queue on a cancel)
  mem_payload_t [NumEntries-1:0] uop_q, uop_d;  // payload; its br_mask field is not used
  br_mask_t [NumEntries-1:0] mask_q, mask_d;  // branch masks (control, updated every cycle)
  vec_t wr_en;  // entry payload written this cycle
  vec_t [NumEntries-1:0] older;  // older[i][j]: entry i was allocated before entry j
  cnt_t free_cnt_q, free_cnt_d;

  logic [NumPorts-1:0] rf_valid_q, rf_valid_d;
  idx_t [NumPorts-1:0] rf_idx_q, rf_idx_d;
  mem_payload_t [NumPorts-1:0] rf_uop_q, rf_uop_d;
  ld_dep_t [NumPorts-1:0] rf_dep_q, rf_dep_d;
  logic [NumPorts-1:0] rf_cancel;  // cancelled in RF: back to the queue

  // ---- Allocation: the k-th slot takes the k-th free entry ------------------------------
  vec_t [NumAlloc-1:0] free_vec;
  idx_t [NumAlloc-1:0] alloc_idx;
  logic [NumAlloc-1:0] alloc_found;
  logic [NumAlloc-1:0] alloc_go;

  assign free_vec[0] = ~valid_q;
  assign alloc_go    = alloc_valid_i & ~{NumAlloc{flush_i}};

  for (genvar gs = 0; gs < NumAlloc; gs++) begin : gen_alloc
    elm_prio_enc #(
        .N(NumEntries)
    ) u_free_enc (
        .in_i   (free_vec[gs]),
        .idx_o  (alloc_idx[gs]),
        .valid_o(alloc_found[gs])
    );
    if (gs + 1 < NumAlloc) begin : gen_next
      assign free_vec[gs+1] = free_vec[gs] & ~(NumEntries'(alloc_found[gs]) << alloc_idx[gs]);
    end
  end

  // ---- Ready entries --------------------------------------------------------------------
  vec_t entry_ready;
  vec_t entry_kill;  // killed by this cycle's branch update
  vec_t entry_cancel;  // rests on a load cancelled in this cycle
  vec_t srcs_ready;  // every source of the entry ready
  vec_t barrier;  // unissued FENCE or ROB-head operation
  vec_t older_barrier;  // an older entry is an unissued barrier
  vec_t older_valid;  // an older entry is in the queue (or in RF)
  ld_dep_t [NumEntries-1:0] entry_dq0;
  ld_dep_t [NumEntries-1:0] entry_dq1;
  logic fence_in_rf;  // a FENCE is in RF: the LSU's port_ready_i reflects it only from AG on
  logic head_op_in_rf;  // an LR, SC or AMO is in RF: likewise, nothing younger is selected

  // Source operands: tags, wakeup and cancel (the common cell of every queue).
  elm_iq_src #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumSrc    (NumSrc)
  ) u_src (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_go),
      .alloc_idx_i  (alloc_idx),
      .alloc_src_i  (alloc_src_i),
      .alloc_fp_i   (alloc_fp_i),
      .alloc_tag_i  (alloc_tag_i),
      .wake_i       (wake_i),
      .cancel_i     (cancel_i),
      .ready_o      (srcs_ready),
      .dq0_o        (entry_dq0),
      .dq1_o        (entry_dq1)
  );

  always_comb begin : barriers
    for (int unsigned e = 0; e < NumEntries; e++) begin
      barrier[e] = valid_q[e] && !issued_q[e] && ((uop_q[e].fu == FuFence) || uop_q[e].at_head);
    end
    fence_in_rf   = 1'b0;
    head_op_in_rf = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      fence_in_rf |= rf_valid_q[p] && (rf_uop_q[p].fu == FuFence);
      head_op_in_rf |= rf_valid_q[p] && rf_uop_q[p].at_head;
    end
  end

  // Column e of the age matrix: the entries older than e. The row of a free entry is stale;
  // barrier and valid_q mask it.
  always_comb begin : older_entries
    for (int unsigned e = 0; e < NumEntries; e++) begin
      older_barrier[e] = 1'b0;
      older_valid[e]   = 1'b0;
      for (int unsigned j = 0; j < NumEntries; j++) begin
        older_barrier[e] |= barrier[j] && older[j][e];
        older_valid[e] |= valid_q[j] && older[j][e];
      end
    end
  end

  // At-head flags (elm_iq_head_flag): registered, loaded one cycle early from commit's
  // next-cycle head, so the select sees a flop instead of the fanned-out head compare.
  logic [NumEntries-1:0] head_ok;  // entry is the ROB head with the permission

  elm_iq_head_flag #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .entry_t   (mem_payload_t)
  ) u_head_flag (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_i     (head_valid_i),
      .head_idx_i       (head_idx_i),
      .head_valid_next_i(head_valid_next_i),
      .head_idx_next_i  (head_idx_next_i),
      .entry_valid_i    (valid_q),
      .entry_uop_i      (uop_q),
      .alloc_valid_i    (alloc_go),
      .alloc_idx_i      (alloc_idx),
      .alloc_uop_i      (alloc_uop_i),
      .head_ok_o        (head_ok)
  );

  // The request has no term of this cycle's branch update, load cancels or flush: they arrive
  // late (from the execution unit's and the D-cache's registers and from commit), and would lie
  // in series before both selects and the payload multiplexer. A grant whose entry one of them
  // kills or cancels is cleared after the select, at the RF register's input; the port's slot is
  // lost for the cycle.
  always_comb begin : entry_requests
    for (int unsigned e = 0; e < NumEntries; e++) begin
      logic order_ok;
      // A FENCE waits until it is the oldest entry; nothing passes an unissued barrier.
      order_ok = !older_barrier[e] && ((uop_q[e].fu != FuFence) || !older_valid[e]);
      entry_ready[e] = valid_q[e] && !issued_q[e] && srcs_ready[e] && order_ok && !fence_in_rf &&
          !head_op_in_rf && (!uop_q[e].at_head || head_ok[e]);
      entry_kill[e] = br_killed(mask_q[e], br_update_i);
      entry_cancel[e] = (entry_dq1[e] & cancel_i) != '0;
    end
  end

  // ---- Select: the oldest ready entry and the oldest of the rest, in parallel ------------
  vec_t first_sel;  // oldest ready entry
  vec_t second_ready;  // ready entry with exactly one older ready entry
  vec_t second_sel;  // the oldest of the rest (none after a FENCE)
  vec_t [NumPorts-1:0] grant;

  // Allocation order (the common age matrix) with the oldest and second-oldest select.
  elm_iq_age_order #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumReq    (1)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_go),
      .alloc_idx_i  (alloc_idx),
      .req_i        (entry_ready),
      .oldest_o     (first_sel),
      .second_o     (second_ready),
      .older_o      (older)
  );

  always_comb begin : select_second
    logic first_fence;
    first_fence = 1'b0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      first_fence |= first_sel[i] && (uop_q[i].fu == FuFence);
    end
    second_sel = first_fence ? '0 : second_ready;
  end

  // Port 0 takes the oldest when it is ready, port 1 the next; with port 0 not ready, port 1
  // takes the oldest.
  always_comb begin : port_grants
    grant = '0;
    if (port_ready_i[0]) begin
      grant[0] = first_sel;
      if (NumPorts > 1) begin
        if (port_ready_i[NumPorts-1]) grant[NumPorts-1] = second_sel;
      end
    end else if (NumPorts > 1) begin
      if (port_ready_i[NumPorts-1]) grant[NumPorts-1] = first_sel;
    end
  end

  // ---- Selected entry per port: index, payload, dependence ------------------------------
  idx_t [NumPorts-1:0] sel_idx;
  logic [NumPorts-1:0] sel_valid;
  mem_payload_t [NumPorts-1:0] sel_uop;
  ld_dep_t [NumPorts-1:0] sel_dq0;
  logic [NumPorts-1:0] sel_drop;  // granted, but killed by the branch update or cancelled now

  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_sel
    elm_onehot_to_bin #(
        .N(NumEntries)
    ) u_sel_bin (
        .onehot_i(grant[gp]),
        .bin_o   (sel_idx[gp])
    );

    always_comb begin : sel_mux
      sel_uop[gp] = '0;
      sel_dq0[gp] = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (grant[gp][e]) begin
          sel_uop[gp] = sel_uop[gp] | uop_q[e];
          sel_dq0[gp] = sel_dq0[gp] | entry_dq0[e];
        end
      end
    end

    assign sel_valid[gp] = |grant[gp];
    // AND-ORs of the grant, beside the payload multiplexer.
    assign sel_drop[gp]  = ((grant[gp] & entry_kill) != '0) || ((grant[gp] & entry_cancel) != '0);
  end

  // ---- RF stage -------------------------------------------------------------------------
  always_comb begin : rf_next
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rf_valid_d[p]       = sel_valid[p] && !sel_drop[p] && !flush_i;
      rf_idx_d[p]         = sel_idx[p];
      rf_uop_d[p]         = sel_uop[p];
      rf_uop_d[p].br_mask = br_mask_update(mask_q[sel_idx[p]], br_update_i);
      rf_dep_d[p]         = sel_dq0[p];
    end
  end

  always_comb begin : rf_out
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rf_cancel[p] = rf_valid_q[p] && ((rf_dep_q[p] & cancel_i) != '0);
      rf_valid_o[p] = rf_valid_q[p] && !rf_cancel[p] && !flush_i &&
          !br_killed(rf_uop_q[p].br_mask, br_update_i);
      rf_uop_o[p] = rf_uop_q[p];
      rf_uop_o[p].br_mask = br_mask_update(rf_uop_q[p].br_mask, br_update_i);
    end
  end

  // ---- Entry next state -----------------------------------------------------------------
  always_comb begin : entry_next
    valid_d  = valid_q;
    issued_d = issued_q;
    uop_d    = uop_q;
    wr_en    = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
      if (entry_kill[e]) valid_d[e] = 1'b0;
    end
    // A grant dropped after the select leaves its entry unissued (a killed entry is dropped).
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rf_valid_d[p]) issued_d[sel_idx[p]] = 1'b1;
      if (rf_cancel[p]) issued_d[rf_idx_q[p]] = 1'b0;
      if (rf_valid_o[p]) valid_d[rf_idx_q[p]] = 1'b0;
    end
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_go[a]) begin
        valid_d[alloc_idx[a]]  = 1'b1;
        issued_d[alloc_idx[a]] = 1'b0;
        uop_d[alloc_idx[a]]    = alloc_uop_i[a];
        mask_d[alloc_idx[a]]   = alloc_uop_i[a].br_mask;
        wr_en[alloc_idx[a]]    = 1'b1;
      end
    end
    if (flush_i) valid_d = '0;
  end

  // Free entries after this cycle's allocations and frees.
  always_comb begin : free_count
    free_cnt_d = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      free_cnt_d = free_cnt_d + cnt_t'(!valid_d[e]);
    end
  end

  assign free_cnt_o = 5'(free_cnt_q);

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      issued_q   <= '0;
      mask_q     <= '0;
      free_cnt_q <= cnt_t'(NumEntries);
      rf_valid_q <= '0;
    end else begin
      valid_q    <= valid_d;
      issued_q   <= issued_d;
      mask_q     <= mask_d;
      free_cnt_q <= free_cnt_d;
      rf_valid_q <= rf_valid_d;
    end
  end

  // Payload: loaded on allocation; the branch mask is control and updated every cycle.
  always_ff @(posedge clk_i) begin : payload_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (wr_en[e]) begin
        uop_q[e] <= uop_d[e];
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (sel_valid[p]) begin
        rf_idx_q[p] <= rf_idx_d[p];
        rf_uop_q[p] <= rf_uop_d[p];
        rf_dep_q[p] <= rf_dep_d[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumEntries < 2 || NumEntries > 31) begin : gen_chk_entries
    $fatal(1, "elm_iq_mem: NumEntries must be in 2..31 (free count is 5 bits)");
  end
  if (NumPorts < 1 || NumPorts > 2) begin : gen_chk_ports
    $fatal(1, "elm_iq_mem: NumPorts must be 1 or 2");
  end
  if (NumAlloc < 1 || NumAlloc > NumEntries) begin : gen_chk_alloc
    $fatal(1, "elm_iq_mem: NumAlloc must be in 1..NumEntries");
  end

`ifndef SYNTHESIS
  // Per port: the granted entry's mask names the branch this cycle's update kills (written
  // apart from entry_kill and sel_drop).
  logic [NumPorts-1:0] sel_brk_chk;

  always_comb begin : chk_sel_killed
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sel_brk_chk[p] = br_killed(mask_q[sel_idx[p]], br_update_i);
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gs = 0; gs < NumAlloc; gs++) begin : gen_chk_alloc_free
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_go[gs] |-> alloc_found[gs])
    else $error("elm_iq_mem: allocation without a free entry");
    if (gs > 0) begin : gen_contig
      a_alloc_contig :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[gs] |-> alloc_valid_i[gs-1])
      else $error("elm_iq_mem: allocation slots not contiguous");
    end
  end
  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_chk_grant
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[gp]))
    else $error("elm_iq_mem: grant not one-hot");
    a_grant_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (grant[gp] & ~entry_ready) == '0)
    else $error("elm_iq_mem: grant of an entry that is not ready");
    // A grant that this cycle's branch update kills never enters RF.
    a_killed_grant_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sel_valid[gp] && sel_brk_chk[gp]) |=> !rf_valid_q[gp])
    else $error("elm_iq_mem: port %0d took a killed grant into RF", gp);
    a_rf_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rf_valid_q[gp] |-> (valid_q[rf_idx_q[gp]] && issued_q[rf_idx_q[gp]]))
    else $error("elm_iq_mem: RF micro-op without its issued entry");
  end
  if (NumPorts > 1) begin : gen_chk_two
    a_grant_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (grant[0] & grant[1]) == '0)
    else $error("elm_iq_mem: one entry granted to two ports");
  end
  a_fence_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_in_rf |=> (rf_valid_q == '0))
  else $error("elm_iq_mem: a micro-op was selected while a FENCE was in RF");
  a_head_op_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_op_in_rf |=> (rf_valid_q == '0))
  else $error("elm_iq_mem: a micro-op was selected while an LR, SC or AMO was in RF");
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free_cnt_q) == NumEntries - $countones(
      valid_q
  ))
  else $error("elm_iq_mem: free count does not match the entries");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_mem
