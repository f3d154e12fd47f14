// elm_iq_mem: memory issue queue, strictly age ordered.
//
// Function: a circular buffer in program order. Dispatch writes at tail; the oldest unissued
//   entry (at iss) and, with two pipes, the next one issue in order: candidate k issues only
//   if candidates 0..k-1 issue, its sources are ready and port_ready_i[k] is high; pipe k
//   takes candidate k. Issued micro-ops sit in the RF stage for one cycle and are then freed
//   at head. A micro-op cancelled in RF (a load it rests on was cancelled) cancels every
//   younger one in RF and IS, and iss moves back to it, so the pipes still see age order.
//   A mispredict kills a suffix of the buffer and moves tail back by the killed count.
// Latency: allocated in cycle c, selectable in c + 1; select in c, RF in c + 1 (rf_*_o).
// Handshakes: the caller allocates only when free_cnt_o (registered) allows.
module elm_iq_mem
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter int unsigned NumEntries = 24,  // queue entries
    parameter int unsigned NumPorts   = 2,   // address pipes
    parameter int unsigned NumAlloc   = 4,   // allocation slots per cycle
    parameter int unsigned NumSrc     = 2    // sources (base, store data)
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                    clk_i,          // clock
    input  logic                                    rst_ni,         // async reset, active low
    // ---- Allocation (slots in program order, contiguous from slot 0) ----------------------
    input  logic         [NumAlloc-1:0]             alloc_valid_i,  // slot allocates an entry
    input  uop_t         [NumAlloc-1:0]             alloc_uop_i,    // micro-op (mask updated)
    input  src_state_t   [NumAlloc-1:0][NumSrc-1:0] alloc_src_i,    // source states, next cycle
    input  logic         [NumAlloc-1:0][NumSrc-1:0] alloc_fp_i,     // source is an FP register
    input  preg_t        [NumAlloc-1:0][NumSrc-1:0] alloc_tag_i,    // source register
    output logic         [         4:0]             free_cnt_o,     // free entries (registered)
    // ---- Wakeup, cancel, squash -----------------------------------------------------------
    input  spec_wakeup_t [ MaxWake-1:0]             wake_i,         // wakeup buses
    input  ld_dep_t                                 cancel_i,       // load cancel per pipe
    input  br_update_t                              br_update_i,    // branch resolution
    input  logic                                    flush_i,        // empty the queue
    input  logic                                    head_valid_i,   // ROB not empty
    input  rob_idx_t                                head_idx_i,     // ROB head
    // ---- Select ---------------------------------------------------------------------------
    input  logic         [NumPorts-1:0]             port_ready_i,   // pipe takes a micro-op
    // ---- RF stage -------------------------------------------------------------------------
    output logic         [NumPorts-1:0]             rf_valid_o,     // leaves RF to the pipe
    output uop_t         [NumPorts-1:0]             rf_uop_o        // micro-op in RF
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned CntWidth = $clog2(NumEntries + 1);
  localparam int unsigned PortCntWidth = $clog2(NumPorts + 1);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [CntWidth-1:0] cnt_t;

  // Pointer plus offset, modulo NumEntries (offset at most NumEntries).
  function automatic idx_t ptr_add(idx_t ptr, cnt_t off);
    logic [CntWidth:0] sum;
    sum = (CntWidth + 1)'(ptr) + (CntWidth + 1)'(off);
    if (sum >= (CntWidth + 1)'(NumEntries)) begin
      sum = sum - (CntWidth + 1)'(NumEntries);
    end
    return idx_t'(sum);
  endfunction

  // Pointer minus offset, modulo NumEntries (the top bit of dif is always zero at the end).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t ptr_sub(idx_t ptr, cnt_t off);
    logic [CntWidth:0] dif;
    if ((CntWidth + 1)'(ptr) >= (CntWidth + 1)'(off)) begin
      dif = (CntWidth + 1)'(ptr) - (CntWidth + 1)'(off);
    end else begin
      dif = (CntWidth + 1)'(ptr) + (CntWidth + 1)'(NumEntries) - (CntWidth + 1)'(off);
    end
    return idx_t'(dif);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- State ----------------------------------------------------------------------------
  logic [NumEntries-1:0] valid_q, valid_d;
  uop_t [NumEntries-1:0] uop_q, uop_d;  // payload; its br_mask field is not used
  br_mask_t [NumEntries-1:0] mask_q, mask_d;  // branch masks (control, updated every cycle)
  logic [NumEntries-1:0] wr_en;  // entry payload written this cycle
  src_state_t [NumEntries-1:0][NumSrc-1:0] src_q, src_d;
  logic [NumEntries-1:0][NumSrc-1:0] fp_q, fp_d;
  preg_t [NumEntries-1:0][NumSrc-1:0] tag_q, tag_d;
  idx_t head_q, head_d;  // oldest entry (in RF or not)
  idx_t iss_q, iss_d;  // oldest unissued entry
  idx_t tail_q, tail_d;  // next entry to allocate
  cnt_t count_q, count_d;  // allocated entries
  cnt_t free_cnt_q;

  logic [NumPorts-1:0] rf_valid_q, rf_valid_d;
  idx_t [NumPorts-1:0] rf_idx_q, rf_idx_d;
  uop_t [NumPorts-1:0] rf_uop_q, rf_uop_d;
  ld_dep_t [NumPorts-1:0] rf_dep_q, rf_dep_d;

  // ---- RF stage: leave in order until the first cancelled or killed slot ----------------
  logic                    rf_roll;  // some RF slot is cancelled or killed
  idx_t                    rf_roll_idx;  // entry of the oldest such slot
  logic [PortCntWidth-1:0] n_exit;  // slots that leave RF valid

  always_comb begin : rf_stage
    logic stop;
    stop        = 1'b0;
    rf_roll     = 1'b0;
    rf_roll_idx = '0;
    n_exit      = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic kill;
      kill = ((rf_dep_q[p] & cancel_i) != '0) || br_killed(rf_uop_q[p].br_mask, br_update_i);
      rf_valid_o[p] = rf_valid_q[p] && !stop && !kill && !flush_i;
      rf_uop_o[p] = rf_uop_q[p];
      rf_uop_o[p].br_mask = br_mask_update(rf_uop_q[p].br_mask, br_update_i);
      if (rf_valid_q[p] && !stop && kill) begin
        rf_roll     = 1'b1;
        rf_roll_idx = rf_idx_q[p];
        stop        = 1'b1;
      end
      if (rf_valid_o[p]) begin
        n_exit = n_exit + 1'b1;
      end
    end
  end

  // ---- Select: candidates iss, iss + 1, ... in order ------------------------------------
  cnt_t                    n_rf;  // entries in RF (head .. iss)
  cnt_t                    n_unissued;
  idx_t [    NumPorts-1:0] cand_idx;
  logic [    NumPorts-1:0] sel_ok;  // candidate enters RF
  logic [PortCntWidth-1:0] n_sel;

  always_comb begin : select
    logic go;
    n_rf = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      n_rf = n_rf + cnt_t'(rf_valid_q[p]);
    end
    n_unissued = count_q - n_rf;
    go         = !rf_roll && !flush_i;
    n_sel      = '0;
    for (int unsigned k = 0; k < NumPorts; k++) begin
      logic     srcs_rdy;
      ld_dep_t  dq1;
      br_mask_t u_mask;
      logic     u_at_head;
      rob_idx_t u_rob_idx;
      cand_idx[k] = ptr_add(iss_q, cnt_t'(k));
      u_mask      = mask_q[cand_idx[k]];
      u_at_head   = uop_q[cand_idx[k]].at_head;
      u_rob_idx   = uop_q[cand_idx[k]].rob_idx;
      srcs_rdy    = 1'b1;
      dq1         = '0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        srcs_rdy = srcs_rdy & src_q[cand_idx[k]][s].rdy;
        dq1      = dq1 | src_q[cand_idx[k]][s].dq1;
      end
      go = go && (cnt_t'(k) < n_unissued) && srcs_rdy && port_ready_i[k] &&
           ((dq1 & cancel_i) == '0) && !br_killed(u_mask, br_update_i) &&
          (!u_at_head || (head_valid_i && head_idx_i == u_rob_idx));
      sel_ok[k] = go;
      if (go) begin
        n_sel = n_sel + 1'b1;
      end
    end
  end

  always_comb begin : rf_next
    for (int unsigned k = 0; k < NumPorts; k++) begin
      rf_valid_d[k]       = sel_ok[k];
      rf_idx_d[k]         = cand_idx[k];
      rf_uop_d[k]         = uop_q[cand_idx[k]];
      rf_uop_d[k].br_mask = br_mask_update(mask_q[cand_idx[k]], br_update_i);
      rf_dep_d[k]         = '0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        rf_dep_d[k] = rf_dep_d[k] | src_q[cand_idx[k]][s].dq0;
      end
    end
  end

  // ---- Entries and pointers -------------------------------------------------------------
  cnt_t n_kill;  // entries killed by a mispredict (a suffix)
  cnt_t n_alloc;

  always_comb begin : entry_next
    idx_t i;
    i       = '0;
    valid_d = valid_q;
    uop_d   = uop_q;
    wr_en   = '0;
    fp_d    = fp_q;
    tag_d   = tag_q;
    n_kill  = '0;
    n_alloc = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
      for (int unsigned s = 0; s < NumSrc; s++) begin
        src_d[e][s] = src_next(src_q[e][s], fp_q[e][s], tag_q[e][s], wake_i, cancel_i);
      end
      if (valid_q[e] && br_killed(mask_q[e], br_update_i)) begin
        valid_d[e] = 1'b0;
        n_kill     = n_kill + 1'b1;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rf_valid_o[p]) begin
        valid_d[rf_idx_q[p]] = 1'b0;
      end
    end
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        i          = ptr_add(tail_q, cnt_t'(a));
        valid_d[i] = 1'b1;
        uop_d[i]   = alloc_uop_i[a];
        mask_d[i]  = alloc_uop_i[a].br_mask;
        wr_en[i]   = 1'b1;
        src_d[i]   = alloc_src_i[a];
        fp_d[i]    = alloc_fp_i[a];
        tag_d[i]   = alloc_tag_i[a];
        n_alloc    = n_alloc + 1'b1;
      end
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_comb begin : pointers_next
    head_d  = ptr_add(head_q, cnt_t'(n_exit));
    iss_d   = rf_roll ? rf_roll_idx : ptr_add(iss_q, cnt_t'(n_sel));
    tail_d  = ptr_add(ptr_sub(tail_q, n_kill), n_alloc);
    count_d = count_q - cnt_t'(n_exit) - n_kill + n_alloc;
    if (flush_i) begin
      head_d  = '0;
      iss_d   = '0;
      tail_d  = '0;
      count_d = '0;
    end
  end

  assign free_cnt_o = 5'(free_cnt_q);

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q    <= '0;
      mask_q     <= '0;
      src_q      <= '0;
      head_q     <= '0;
      iss_q      <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      free_cnt_q <= cnt_t'(NumEntries);
      rf_valid_q <= '0;
    end else begin
      valid_q    <= valid_d;
      mask_q     <= mask_d;
      src_q      <= src_d;
      head_q     <= head_d;
      iss_q      <= iss_d;
      tail_q     <= tail_d;
      count_q    <= count_d;
      free_cnt_q <= cnt_t'(NumEntries) - count_d;
      rf_valid_q <= rf_valid_d;
    end
  end

  // Payload: loaded on allocation; the branch mask is control and updated every cycle.
  always_ff @(posedge clk_i) begin : payload_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (wr_en[e]) begin
        uop_q[e] <= uop_d[e];
        fp_q[e]  <= fp_d[e];
        tag_q[e] <= tag_d[e];
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rf_valid_d[p]) begin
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
  if (NumPorts < 1 || NumPorts > NumEntries) begin : gen_chk_ports
    $fatal(1, "elm_iq_mem: NumPorts must be in 1..NumEntries");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= cnt_t'(NumEntries))
  else $error("elm_iq_mem: more entries allocated than exist");
  a_count_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == cnt_t'($countones(valid_q)))
  else $error("elm_iq_mem: entry count does not match the valid bits");
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (n_alloc <= cnt_t'(NumEntries) - count_q))
  else $error("elm_iq_mem: allocation into a full queue");
  a_kill_no_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (n_kill != '0) |-> (n_alloc == '0))
  else $error("elm_iq_mem: allocation in the cycle of a mispredict kill");
  for (genvar gp = 1; gp < NumPorts; gp++) begin : gen_chk_order
    a_rf_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rf_valid_q[gp] |-> rf_valid_q[gp-1])
    else $error("elm_iq_mem: younger pipe issued without the older");
  end
  a_head_is_rf0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rf_valid_q[0] |-> (rf_idx_q[0] == head_q))
  else $error("elm_iq_mem: RF slot 0 is not the oldest entry");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_mem
