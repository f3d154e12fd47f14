// elm_iq_age: issue queue with oldest-ready-first select (integer and FP queues).
//
// Function: up to NumAlloc micro-ops per cycle are written into free entries (the k-th
//   allocation slot takes the k-th free entry, by a chain of priority encoders). The sources
//   and their wakeup are kept by elm_iq_src; the payload is of the queue's own type
//   (payload_t). No entry is bound to a port: port p takes the classes enabled in cls_en_i[p].
//   Port 0 takes the oldest ready entry (with Alu0Prio, the oldest ready ClsAlu0 entry first);
//   port 1 takes the oldest ready entry of its classes, or the second-oldest when the oldest is
//   the one port 0 took (elm_iq_age_order gives both in parallel). The selected micro-op enters
//   the RF stage register; it is cancelled there (or already in IS) if a load it rests on is
//   cancelled, and its entry returns to not issued. An entry is freed when its micro-op leaves
//   RF valid. The select does not see this cycle's branch update: a grant of an entry that it
//   kills is cleared at the RF register's input (the port's slot is lost for the cycle).
// Latency: allocated in cycle c, selectable in c + 1; select in c, RF in c + 1 (rf_*_o).
// Handshakes: none; the caller allocates only when free_cnt_o (registered) allows.
module elm_iq_age
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter int unsigned NumEntries = 24,            // queue entries
    parameter int unsigned NumPorts   = 2,             // issue ports
    parameter int unsigned NumAlloc   = 4,             // allocation slots per cycle
    parameter int unsigned NumSrc     = 2,             // sources per micro-op (2 or 3)
    parameter bit          Alu0Prio   = 1'b0,          // port 0 selects ClsAlu0 entries first
    // Payload of an entry (elm_issue_pkg: int_payload_t, fp_payload_t); it has the fields
    // at_head, rob_idx, pdst and br_mask
    parameter type         payload_t  = int_payload_t
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                    clk_i,              // clock
    input  logic                                    rst_ni,             // async reset, active low
    // ---- Allocation (slots in program order, contiguous from slot 0) ----------------------
    input  logic         [NumAlloc-1:0]             alloc_valid_i,      // slot allocates an entry
    input  payload_t     [NumAlloc-1:0]             alloc_uop_i,        // payload (mask updated)
    input  alloc_src_t   [NumAlloc-1:0][NumSrc-1:0] alloc_src_i,        // source states, this cycle
    input  logic         [NumAlloc-1:0][NumSrc-1:0] alloc_fp_i,         // source is an FP register
    input  preg_t        [NumAlloc-1:0][NumSrc-1:0] alloc_tag_i,        // source register
    input  logic         [NumAlloc-1:0][       1:0] alloc_cls_i,        // class
    input  logic         [NumAlloc-1:0]             alloc_wake_i,       // woken at select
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
    input  logic         [NumPorts-1:0][       3:0] cls_en_i,           // class enables per port
    output logic         [NumPorts-1:0]             sel_valid_o,        // port selected an entry
    output logic         [NumPorts-1:0][       1:0] sel_cls_o,          // class of the selection
    output spec_wakeup_t [NumPorts-1:0]             sel_wake_o,         // select-time wakeup
    // ---- RF stage -------------------------------------------------------------------------
    output logic         [NumPorts-1:0]             rf_pending_o,       // RF register occupied
    output logic         [NumPorts-1:0][       1:0] rf_cls_o,           // class in the RF register
    output logic         [NumPorts-1:0]             rf_valid_o,         // leaves RF to the unit
    output payload_t     [NumPorts-1:0]             rf_uop_o            // payload in RF
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned NumReq = NumPorts + (Alu0Prio ? 1 : 0);
  localparam int unsigned ReqPrio = NumReq - 1;  // request vector of the ClsAlu0 entries
  localparam int unsigned CntWidth = $clog2(NumEntries + 1);

  typedef logic [IdxWidth-1:0] idx_t;

  // ---- Entry state ----------------------------------------------------------------------
  logic [NumEntries-1:0] valid_q, valid_d;
  logic [NumEntries-1:0] issued_q, issued_d;
  payload_t [NumEntries-1:0] uop_q, uop_d;  // payload; its br_mask field is not used
  br_mask_t [NumEntries-1:0] mask_q, mask_d;  // branch masks (control, updated every cycle)
  payload_t [NumEntries-1:0] uop_cur;  // payload with the current mask
  logic [NumEntries-1:0] wr_en;  // entry payload written this cycle
  logic [NumEntries-1:0][1:0] cls_q, cls_d;
  logic [NumEntries-1:0] wsel_q, wsel_d;
  logic [CntWidth-1:0] free_cnt_q, free_cnt_d;

  // ---- RF stage -------------------------------------------------------------------------
  logic [NumPorts-1:0] rf_valid_q, rf_valid_d;
  idx_t [NumPorts-1:0] rf_idx_q, rf_idx_d;
  payload_t [NumPorts-1:0] rf_uop_q, rf_uop_d;
  ld_dep_t [NumPorts-1:0] rf_dep_q, rf_dep_d;
  logic [NumPorts-1:0][1:0] rf_cls_q, rf_cls_d;
  logic [NumPorts-1:0]                 rf_cancel;  // cancelled in RF: back to queue

  // ---- Allocation: k-th slot takes the k-th free entry ----------------------------------
  logic [NumAlloc-1:0][NumEntries-1:0] free_vec;
  idx_t [NumAlloc-1:0]                 alloc_idx;
  logic [NumAlloc-1:0]                 alloc_found;

  assign free_vec[0] = ~valid_q;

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

  // ---- Requests -------------------------------------------------------------------------
  logic    [NumEntries-1:0]                 entry_ready;
  logic    [NumEntries-1:0]                 entry_kill;  // killed by this cycle's branch update
  logic    [    NumReq-1:0][NumEntries-1:0] req;
  logic    [    NumReq-1:0][NumEntries-1:0] oldest;
  logic    [    NumReq-1:0][NumEntries-1:0] second;
  logic    [  NumPorts-1:0][NumEntries-1:0] grant;
  logic    [NumEntries-1:0][NumEntries-1:0] older;  // age matrix: no order rule beyond select
  ld_dep_t [NumEntries-1:0]                 entry_dq0;
  ld_dep_t [NumEntries-1:0]                 entry_dq1;

  logic    [NumEntries-1:0]                 srcs_ready;

  // Source operands: tags, wakeup and cancel (the common cell of every queue).
  elm_iq_src #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumSrc    (NumSrc)
  ) u_src (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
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

  // At-head flags (elm_iq_head_flag): registered, loaded one cycle early from commit's
  // next-cycle head, so the select sees a flop instead of the fanned-out head compare.
  logic [NumEntries-1:0] head_ok;  // entry is the ROB head with the permission

  elm_iq_head_flag #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .entry_t   (payload_t)
  ) u_head_flag (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_i     (head_valid_i),
      .head_idx_i       (head_idx_i),
      .head_valid_next_i(head_valid_next_i),
      .head_idx_next_i  (head_idx_next_i),
      .entry_valid_i    (valid_q),
      .entry_uop_i      (uop_q),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_idx_i      (alloc_idx),
      .alloc_uop_i      (alloc_uop_i),
      .head_ok_o        (head_ok)
  );

  // The request has no term of this cycle's branch update: it arrives late from the execution
  // unit's register, and its kill of each entry's mask would lie in series before the select,
  // the select-time wakeup and every source compare. A killed entry may be granted; its grant
  // is cleared after the select (sel_brk), at the RF register's input, and the entry is dropped.
  always_comb begin : entry_requests
    for (int unsigned e = 0; e < NumEntries; e++) begin
      entry_ready[e] = valid_q[e] && !issued_q[e] && srcs_ready[e] &&
          (!uop_q[e].at_head || head_ok[e]);
      entry_kill[e] = br_killed(mask_q[e], br_update_i);
    end
  end

  always_comb begin : port_requests
    req = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        logic r;
        r = entry_ready[e] && cls_en_i[p][cls_q[e]];
        if (Alu0Prio && p == 0) begin
          req[0][e]       = r && (cls_q[e] != ClsAlu0);
          req[ReqPrio][e] = r && (cls_q[e] == ClsAlu0);
        end else begin
          req[p][e] = r;
        end
      end
    end
  end

  elm_iq_age_order #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumReq    (NumReq)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i & ~{NumAlloc{flush_i}}),
      .alloc_idx_i  (alloc_idx),
      .req_i        (req),
      .oldest_o     (oldest),
      .second_o     (second),
      .older_o      (older)
  );

  // Port 0: a ready ClsAlu0 entry wins over any other micro-op. Port 1: its oldest requester,
  // or its second-oldest when port 0 took that same entry (a class both ports accept).
  always_comb begin : grants
    grant[0] = oldest[0];
    if (Alu0Prio && (oldest[ReqPrio] != '0)) begin
      grant[0] = oldest[ReqPrio];
    end
    for (int unsigned p = 1; p < NumPorts; p++) begin
      grant[p] = ((oldest[p] & grant[0]) != '0) ? second[p] : oldest[p];
    end
  end

  // Second-oldest requests of port 0 and of the priority vector, and the matrix itself, are not
  // used.
  logic unused_second;
  assign unused_second = ^{second[0], second[NumReq-1], older};

  // ---- Selected entry per port: index, payload, dependence ------------------------------
  idx_t    [NumPorts-1:0] sel_idx;
  logic    [NumPorts-1:0] sel_kill;  // selected, but rests on a load cancelled now
  logic    [NumPorts-1:0] sel_brk;  // selected, but killed by this cycle's branch update
  payload_t [NumPorts-1:0] sel_uop;
  ld_dep_t [NumPorts-1:0] sel_dq0;
  ld_dep_t [NumPorts-1:0] sel_dq1;
  logic    [NumPorts-1:0] sel_wsel;

  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_sel
    elm_onehot_to_bin #(
        .N(NumEntries)
    ) u_sel_bin (
        .onehot_i(grant[gp]),
        .bin_o   (sel_idx[gp])
    );

    always_comb begin : sel_mux
      sel_uop[gp]   = '0;
      sel_dq0[gp]   = '0;
      sel_dq1[gp]   = '0;
      sel_wsel[gp]  = 1'b0;
      sel_cls_o[gp] = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (grant[gp][e]) begin
          sel_uop[gp]   = sel_uop[gp] | uop_cur[e];
          sel_dq0[gp]   = sel_dq0[gp] | entry_dq0[e];
          sel_dq1[gp]   = sel_dq1[gp] | entry_dq1[e];
          sel_wsel[gp]  = sel_wsel[gp] | wsel_q[e];
          sel_cls_o[gp] = sel_cls_o[gp] | cls_q[e];
        end
      end
    end

    assign sel_valid_o[gp] = |grant[gp];
    assign sel_kill[gp]    = (sel_dq1[gp] & cancel_i) != '0;
    // An AND-OR of the grant, beside the payload multiplexer: only the RF register's valid and
    // the payload's mask wait for the branch update.
    assign sel_brk[gp]     = (grant[gp] & entry_kill) != '0;

    // The wakeup carries the dependence; consumers drop it themselves on a cancel. A grant
    // killed by the branch update still wakes its destination: every reader of it is younger,
    // so killed in the same cycle, and the register itself returns to rename's free list (the
    // busy table marks it busy again when rename allocates it).
    always_comb begin : sel_wakeup
      sel_wake_o[gp]        = '0;
      sel_wake_o[gp].valid  = sel_valid_o[gp] && sel_wsel[gp];
      sel_wake_o[gp].fp     = 1'b0;
      sel_wake_o[gp].pdst   = sel_uop[gp].pdst;
      sel_wake_o[gp].ld_new = '0;
      sel_wake_o[gp].dep1   = sel_dq0[gp];
      sel_wake_o[gp].dep2   = sel_dq1[gp];
    end
  end

  // ---- RF stage -------------------------------------------------------------------------
  always_comb begin : rf_next
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rf_valid_d[p]       = sel_valid_o[p] && !sel_kill[p] && !sel_brk[p] && !flush_i;
      rf_idx_d[p]         = sel_idx[p];
      rf_uop_d[p]         = sel_uop[p];
      rf_uop_d[p].br_mask = br_mask_update(sel_uop[p].br_mask, br_update_i);
      rf_dep_d[p]         = sel_dq0[p];
      rf_cls_d[p]         = sel_cls_o[p];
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

  assign rf_pending_o = rf_valid_q;
  assign rf_cls_o     = rf_cls_q;

  // ---- Entry next state -----------------------------------------------------------------
  always_comb begin : entry_next
    valid_d  = valid_q;
    issued_d = issued_q;
    uop_d    = uop_q;
    wr_en    = '0;
    cls_d    = cls_q;
    wsel_d   = wsel_q;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
      if (entry_kill[e]) begin
        valid_d[e] = 1'b0;
      end
    end
    // Select, cancel in RF, leave RF. A grant killed by the branch update may set its entry's
    // issued bit: the entry is dropped in the same cycle, and allocation clears the bit.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (sel_valid_o[p] && !sel_kill[p]) begin
        issued_d[sel_idx[p]] = 1'b1;
      end
      if (rf_cancel[p]) begin
        issued_d[rf_idx_q[p]] = 1'b0;
      end
      if (rf_valid_o[p]) begin
        valid_d[rf_idx_q[p]] = 1'b0;
      end
    end
    // Allocation.
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        valid_d[alloc_idx[a]]  = 1'b1;
        issued_d[alloc_idx[a]] = 1'b0;
        uop_d[alloc_idx[a]]    = alloc_uop_i[a];
        mask_d[alloc_idx[a]]   = alloc_uop_i[a].br_mask;
        wr_en[alloc_idx[a]]    = 1'b1;
        cls_d[alloc_idx[a]]    = alloc_cls_i[a];
        wsel_d[alloc_idx[a]]   = alloc_wake_i[a];
      end
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  // Free entries after this cycle's allocations and frees.
  always_comb begin : free_count
    free_cnt_d = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      free_cnt_d = free_cnt_d + CntWidth'(!valid_d[e]);
    end
  end

  assign free_cnt_o = 5'(free_cnt_q);

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      issued_q   <= '0;
      mask_q     <= '0;
      rf_valid_q <= '0;
      free_cnt_q <= CntWidth'(NumEntries);
    end else begin
      valid_q    <= valid_d;
      issued_q   <= issued_d;
      mask_q     <= mask_d;
      rf_valid_q <= rf_valid_d;
      free_cnt_q <= free_cnt_d;
    end
  end

  // Payload: loaded on allocation; the branch mask is control and updated every cycle.
  always_ff @(posedge clk_i) begin : payload_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (wr_en[e]) begin
        uop_q[e]  <= uop_d[e];
        cls_q[e]  <= cls_d[e];
        wsel_q[e] <= wsel_d[e];
      end
    end
  end

  always_comb begin : current_payload
    for (int unsigned e = 0; e < NumEntries; e++) begin
      uop_cur[e]         = uop_q[e];
      uop_cur[e].br_mask = mask_q[e];
    end
  end

  always_ff @(posedge clk_i) begin : rf_payload_regs
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (sel_valid_o[p]) begin
        rf_idx_q[p] <= rf_idx_d[p];
        rf_uop_q[p] <= rf_uop_d[p];
        rf_dep_q[p] <= rf_dep_d[p];
        rf_cls_q[p] <= rf_cls_d[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumEntries < 2 || NumEntries > 31) begin : gen_chk_entries
    $fatal(1, "elm_iq_age: NumEntries must be in 2..31 (free count is 5 bits)");
  end
  if (NumSrc < 1 || NumSrc > 3) begin : gen_chk_src
    $fatal(1, "elm_iq_age: NumSrc must be in 1..3");
  end
  if (NumPorts < 1 || NumPorts > 2) begin : gen_chk_ports
    $fatal(1, "elm_iq_age: NumPorts must be 1 or 2 (port 1 takes the second-oldest)");
  end

`ifndef SYNTHESIS
  // Per port: the granted entry's mask names the branch this cycle's update kills (written
  // apart from entry_kill and sel_brk).
  logic [NumPorts-1:0] sel_brk_chk;

  always_comb begin : chk_sel_killed
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sel_brk_chk[p] = br_killed(mask_q[sel_idx[p]], br_update_i);
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar ga = 0; ga < NumAlloc; ga++) begin : gen_chk_alloc
    a_alloc_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i[ga] |-> alloc_found[ga])
    else $error("elm_iq_age: allocation without a free entry");
    if (ga > 0) begin : gen_contig
      a_alloc_contig :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[ga] |-> alloc_valid_i[ga-1])
      else $error("elm_iq_age: allocation slots not contiguous");
    end
  end
  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_chk_port
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[gp]))
    else $error("elm_iq_age: grant not one-hot");
    for (genvar gq = gp + 1; gq < NumPorts; gq++) begin : gen_pair
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (grant[gp] & grant[gq]) == '0)
      else $error("elm_iq_age: one entry granted to two ports");
    end
    // A grant that this cycle's branch update kills never enters RF.
    a_killed_grant_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sel_valid_o[gp] && sel_brk_chk[gp]) |=> !rf_valid_q[gp])
    else $error("elm_iq_age: port %0d took a killed grant into RF", gp);
    a_rf_entry_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rf_valid_q[gp] && !flush_i) |-> (valid_q[rf_idx_q[gp]] && issued_q[rf_idx_q[gp]]))
    else $error("elm_iq_age: RF micro-op without its issued entry");
  end
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_cnt_q == CntWidth'($countones(
      ~valid_q
  )))
  else $error("elm_iq_age: free count does not match the entries");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_age
