// elm_safety_records: event capture, selection and the eight sticky error records.
//
// Function: every source has a one-entry pending register with an occurrence count; an event
//   loads it when it is empty or being selected, otherwise it is merged into the waiting event
//   (count + 1, the higher severity; its address and syndrome are those of the waiting event;
//   merged_o is set). No event is lost. A round-robin arbiter moves one pending event per
//   cycle into the update register. In the update cycle the event
//   is compared with every valid record on (source, address): a match adds its count
//   (saturating), raises the severity and takes the syndrome; otherwise the lowest free record
//   is allocated with its count; with all records valid nothing is written and overflow_o is
//   set. src_raise_o names the sources whose events are in this cycle's fault_set_o.
// Latency: event in cycle d, pending in d + 1, update register in d + 2 (with no other source
//   waiting), records and fault_set_o in d + 2 (fault_set_o is combinational from the update
//   register). With every source waiting, at most NumSrc - 1 cycles more.
// Handshakes: none; events are one-cycle strobes. clr_* are registered commands applied in the
//   cycle they are high (cleared records take no part in that cycle's match and free search).
module elm_safety_records
  import elm_safety_pkg::*;
#(
    parameter int unsigned NumSrc = 5  // event sources, 1..14
) (
    // ---- Clock and reset ----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Events -------------------------------------------------------------------------------
    input logic [NumSrc-1:0] ev_valid_i,  // an event per source this cycle
    input safe_event_t [NumSrc-1:0] ev_i,  // its normalized fields
    // ---- Clear commands (registered in elm_safety_csr) ----------------------------------------
    input logic [NumRecords-1:0] clr_rec_i,  // free these records
    input logic clr_overflow_i,  // clear the overflow flag
    input logic clr_merged_i,  // clear the merged flag
    // ---- State --------------------------------------------------------------------------------
    output err_record_t [NumRecords-1:0] rec_o,  // the records (fields valid with valid)
    output logic overflow_o,  // an event found no free record
    output logic merged_o,  // an event was merged into a waiting event of its source
    output logic [2:0] fault_set_o,  // {fatal, uncorrected, corrected} event recorded or merged
    output logic [NumSrc-1:0] src_raise_o  // the source's event is in this cycle's fault_set_o
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SrcIdxWidth = elm_cfg_pkg::idx_width(NumSrc);
  localparam logic [CountWidth-1:0] CountMax = '1;

  // ---------------------------------------------------------------------------------------------
  // Pending registers and selection
  // ---------------------------------------------------------------------------------------------
  logic [NumSrc-1:0] pend_vld_q;
  logic [NumSrc-1:0] pend_vld_d;
  safe_event_t [NumSrc-1:0] pend_q;
  logic [NumSrc-1:0] pend_load;  // the source's event is taken this cycle
  logic [NumSrc-1:0] pend_merge;  // the source's event joins its waiting event
  logic [CountWidth-1:0] pend_cnt_q[NumSrc];  // occurrences of the waiting event
  err_sev_e pend_sev_q[NumSrc];  // highest severity among them
  logic [CountWidth-1:0] sel_cnt;
  err_sev_e sel_sev;
  logic [NumSrc-1:0] gnt;
  logic [SrcIdxWidth-1:0] gnt_idx;
  logic gnt_valid;
  safe_event_t sel_ev;

  elm_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pend_vld_q),
      .advance_i(gnt_valid),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
  );

  // The update register takes one event every cycle, so every grant is accepted.
  always_comb begin : pend_next
    for (int s = 0; s < NumSrc; s++) begin
      pend_load[s]  = ev_valid_i[s] && (!pend_vld_q[s] || gnt[s]);
      pend_merge[s] = ev_valid_i[s] && pend_vld_q[s] && !gnt[s];
      pend_vld_d[s] = pend_load[s] || (pend_vld_q[s] && !gnt[s]);
    end
  end

  // One-hot AND-OR select of the granted event.
  always_comb begin : select
    sel_ev  = '0;
    sel_cnt = '0;
    sel_sev = SevNone;
    for (int s = 0; s < NumSrc; s++) begin
      if (gnt[s]) begin
        sel_ev  = sel_ev | pend_q[s];
        sel_cnt = sel_cnt | pend_cnt_q[s];
        sel_sev = err_sev_e'(sel_sev | pend_sev_q[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pend_ctrl_regs
    if (!rst_ni) begin
      pend_vld_q <= '0;
    end else begin
      pend_vld_q <= pend_vld_d;
    end
  end

  for (genvar s = 0; s < NumSrc; s++) begin : gen_pend
    always_ff @(posedge clk_i) begin : pend_data_regs
      if (pend_load[s]) begin
        pend_q[s]     <= ev_i[s];
        pend_cnt_q[s] <= CountWidth'(1);
        pend_sev_q[s] <= ev_i[s].sev;
      end else if (pend_merge[s]) begin
        pend_sev_q[s] <= (ev_i[s].sev > pend_sev_q[s]) ? ev_i[s].sev : pend_sev_q[s];
        pend_cnt_q[s] <= (pend_cnt_q[s] == CountMax) ? CountMax : pend_cnt_q[s] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Update register
  // ---------------------------------------------------------------------------------------------
  logic                         upd_vld_q;
  logic        [    NumSrc-1:0] upd_gnt_q;  // source of the update (one-hot)
  safe_event_t                  upd_q;
  logic        [CountWidth-1:0] upd_cnt_q;  // occurrences the update carries (1 or more)
  err_sev_e                     upd_sev_q;  // their highest severity (upd_q.sev: the first's)

  always_ff @(posedge clk_i or negedge rst_ni) begin : upd_ctrl_regs
    if (!rst_ni) begin
      upd_vld_q <= 1'b0;
    end else begin
      upd_vld_q <= gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin : upd_data_regs
    if (gnt_valid) begin
      upd_gnt_q <= gnt;
      upd_q     <= sel_ev;
      upd_cnt_q <= sel_cnt;
      upd_sev_q <= sel_sev;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Match, allocation and overflow
  // ---------------------------------------------------------------------------------------------
  logic [NumRecords-1:0] rec_vld_q;
  logic [NumRecords-1:0] rec_vld_d;
  logic [NumRecords-1:0] rec_vld_eff;  // valid and not being cleared
  err_record_t [NumRecords-1:0] rec_q;  // fields (the valid bit of the struct is unused)
  err_record_t [NumRecords-1:0] rec_d;
  logic [NumRecords-1:0] rec_we;
  logic [NumRecords-1:0] match;
  logic hit;
  logic [RecIdxWidth-1:0] free_idx;
  logic free_any;
  logic alloc;
  logic overflow_set;
  logic [CountWidth:0] count_sum[NumRecords];  // record count plus the update's

  assign rec_vld_eff = rec_vld_q & ~clr_rec_i;

  always_comb begin : match_records
    for (int k = 0; k < NumRecords; k++) begin
      match[k] = rec_vld_eff[k] && (rec_q[k].src == upd_q.src) && (rec_q[k].addr == upd_q.addr);
    end
  end

  assign hit = |match;

  // A record being cleared is not free in the cycle of its clear either: the event of that
  // cycle goes to another free record (or overflows), and the cleared record is free after it.
  elm_prio_enc #(
      .N(NumRecords)
  ) u_free (
      .in_i   (~(rec_vld_q | clr_rec_i)),
      .idx_o  (free_idx),
      .valid_o(free_any)
  );

  assign alloc        = upd_vld_q && !hit && free_any;
  assign overflow_set = upd_vld_q && !hit && !free_any;

  always_comb begin : count_add
    for (int k = 0; k < NumRecords; k++) begin
      count_sum[k] = {1'b0, rec_q[k].count} + {1'b0, upd_cnt_q};
    end
  end

  always_comb begin : record_next
    for (int k = 0; k < NumRecords; k++) begin
      rec_d[k]       = rec_q[k];
      rec_d[k].valid = 1'b1;
      rec_we[k]      = 1'b0;
      rec_vld_d[k]   = rec_vld_eff[k];
      if (alloc && (free_idx == RecIdxWidth'(k))) begin
        rec_we[k]         = 1'b1;
        rec_vld_d[k]      = 1'b1;
        rec_d[k].sev      = upd_sev_q;
        rec_d[k].src      = upd_q.src;
        rec_d[k].addr     = upd_q.addr;
        rec_d[k].syndrome = upd_q.syndrome;
        rec_d[k].count    = upd_cnt_q;
      end else if (upd_vld_q && match[k]) begin
        rec_we[k]         = 1'b1;
        rec_d[k].sev      = (upd_sev_q > rec_q[k].sev) ? upd_sev_q : rec_q[k].sev;
        rec_d[k].syndrome = upd_q.syndrome;
        rec_d[k].count    = count_sum[k][CountWidth] ? CountMax : count_sum[k][CountWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rec_ctrl_regs
    if (!rst_ni) begin
      rec_vld_q <= '0;
    end else begin
      rec_vld_q <= rec_vld_d;
    end
  end

  for (genvar k = 0; k < NumRecords; k++) begin : gen_rec
    always_ff @(posedge clk_i) begin : rec_data_regs
      if (rec_we[k]) begin
        rec_q[k] <= rec_d[k];
      end
    end

    always_comb begin : rec_out
      rec_o[k]       = rec_q[k];
      rec_o[k].valid = rec_vld_q[k];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Flags and fault strobes
  // ---------------------------------------------------------------------------------------------
  logic overflow_q;
  logic overflow_d;
  logic merged_q;
  logic merged_d;

  // A set in the cycle of a clear wins: the new event is not lost from view.
  assign overflow_d = overflow_set || (overflow_q && !clr_overflow_i);
  assign merged_d   = (|pend_merge) || (merged_q && !clr_merged_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : flag_regs
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      merged_q   <= 1'b0;
    end else begin
      overflow_q <= overflow_d;
      merged_q   <= merged_d;
    end
  end

  assign overflow_o = overflow_q;
  assign merged_o   = merged_q;

  // The update raises the fault output of its first event's severity; a merged event raised
  // its own in its capture cycle (it may wait up to NumSrc - 1 cycles with the event it joined).
  always_comb begin : fault_strobes
    fault_set_o = '0;
    if (upd_vld_q) begin
      fault_set_o[0] = (upd_q.sev == SevCorrected);
      fault_set_o[1] = (upd_q.sev == SevUncorrected);
      fault_set_o[2] = (upd_q.sev == SevFatal);
    end
    for (int s = 0; s < NumSrc; s++) begin
      if (pend_merge[s]) begin
        fault_set_o[0] = fault_set_o[0] | (ev_i[s].sev == SevCorrected);
        fault_set_o[1] = fault_set_o[1] | (ev_i[s].sev == SevUncorrected);
        fault_set_o[2] = fault_set_o[2] | (ev_i[s].sev == SevFatal);
      end
    end
  end

  // Per source: its first event reaches the update, or an event of it joins a waiting one, so
  // this cycle's fault_set_o carries its severity (the watchdog's record count, elm_safety_wdt).
  assign src_raise_o = (upd_vld_q ? upd_gnt_q : '0) | pend_merge;

  // The grant index is kept for the assertions only.
  logic unused_gnt_idx;
  assign unused_gnt_idx = ^gnt_idx;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumSrc < 1 || NumSrc > MaxErrPorts + 3) begin : gen_chk_num_src
    $fatal(1, "elm_safety_records: NumSrc must be in 1..14 (recording within 16 cycles)");
  end
  if (NumRecords != 2 ** RecIdxWidth) begin : gen_chk_records
    $fatal(1, "elm_safety_records: NumRecords must equal 2**RecIdxWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match))
  else $error("elm_safety_records: an event matches more than one record");
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("elm_safety_records: grant is not one-hot");
  a_gnt_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~pend_vld_q) == '0)
  else $error("elm_safety_records: grant to a source with nothing pending");
  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid |-> gnt[gnt_idx])
  else $error("elm_safety_records: grant index disagrees with the one-hot grant");
  a_upd_sev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_vld_q |-> (upd_q.sev != SevNone))
  else $error("elm_safety_records: event without a severity");
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rec_we))
  else $error("elm_safety_records: more than one record written in a cycle");
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc |-> !(rec_vld_q[free_idx] || clr_rec_i[free_idx]))
  else $error("elm_safety_records: allocation into a valid or cleared record");
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> (match == '0))
  else $error("elm_safety_records: allocation of an event that matches a record");
  for (genvar s = 0; s < NumSrc; s++) begin : gen_chk_cnt
    a_pend_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pend_vld_q[s] |-> (pend_cnt_q[s] != '0))
    else $error("elm_safety_records: waiting event with a zero count");
  end
  a_raise_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|src_raise_o) |-> (|fault_set_o))
  else $error("elm_safety_records: a source raised no fault output");
  a_rec_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rec_vld_q))
  else $error("elm_safety_records: record valid bits unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_safety_records
