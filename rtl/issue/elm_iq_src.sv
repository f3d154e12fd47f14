// elm_iq_src: source operands of the entries of one issue queue (every queue uses it).
//
// Function: per entry and source, the physical tag, the register file and the operand state
//   (ready bit and load dependence, elm_issue_pkg::src_state_t). Every cycle each state takes
//   its next value from the wakeup buses and the load cancels (elm_issue_pkg::src_next, the only
//   place where those rules are written). An allocation slot brings a source's state of the
//   dispatch cycle (the busy table's flops); its next state is split (src_next's kept and taken
//   parts): the kept part, with this cycle's cancels, is written into the entry, and the taken
//   part, from this cycle's wakeup buses, is registered per slot and ORed into the entry's
//   state in the next cycle. The entry's state in that cycle is the one the busy table's next
//   state would have given it. Per entry, ready_o is the AND of the ready bits of its sources,
//   dq0_o and dq1_o the OR of their load-dependence bits (the dependence a select-time wakeup
//   carries and the one a cancel resolves now).
// Latency: allocation and wakeup in cycle c update the state at the next clock edge; ready_o,
//   dq0_o and dq1_o come from flops (an entry written in c + 1 and its slot's register OR).
// Handshakes: none; the queue allocates only free entries, one slot per entry.
module elm_iq_src
  import elm_pkg::*;
  import elm_issue_pkg::*;
#(
    parameter int unsigned NumEntries = 24,  // queue entries, at least 2
    parameter int unsigned NumAlloc   = 4,   // allocation slots per cycle, at least 1
    parameter int unsigned NumSrc     = 2    // sources per entry, 1 to 3
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // async reset, active low
    // ---- Allocation (one entry per slot) --------------------------------------------------
    input logic [NumAlloc-1:0] alloc_valid_i,  // slot writes its entry
    input logic [NumAlloc-1:0][$clog2(NumEntries)-1:0] alloc_idx_i,  // entry
    input alloc_src_t [NumAlloc-1:0][NumSrc-1:0] alloc_src_i,  // state, this cycle
    input logic [NumAlloc-1:0][NumSrc-1:0] alloc_fp_i,  // FP register file
    input preg_t [NumAlloc-1:0][NumSrc-1:0] alloc_tag_i,  // source register
    // ---- Wakeup and cancel ----------------------------------------------------------------
    input spec_wakeup_t [MaxWake-1:0] wake_i,  // wakeup buses
    input ld_dep_t cancel_i,  // load cancel per pipe
    // ---- Entry operand state (registered) -------------------------------------------------
    output logic [NumEntries-1:0] ready_o,  // every source ready
    output ld_dep_t [NumEntries-1:0] dq0_o,  // rests on wakeup of c-1
    output ld_dep_t [NumEntries-1:0] dq1_o  // rests on wakeup of c-2
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);

  src_state_t [NumEntries-1:0][NumSrc-1:0] src_q, src_d;  // operand state (control)
  src_state_t [NumEntries-1:0][NumSrc-1:0] src_cur;  // with the dispatch-cycle wakeups
  logic [NumEntries-1:0][NumSrc-1:0] fp_q, fp_d;  // register file (payload)
  preg_t [NumEntries-1:0][NumSrc-1:0] tag_q, tag_d;  // physical tag (payload)
  logic [NumEntries-1:0] wr_en;  // entry written by an allocation

  // ---- Allocation: the kept part now, the taken part registered per slot ----------------
  // The buses of the dispatch cycle are the ones the busy tables hear: not the early FMA
  // wakeup, which only sources already in the FP queue take.
  spec_wakeup_t [MaxWake-1:0] dis_wake;
  src_state_t [NumAlloc-1:0][NumSrc-1:0] alloc_keep;  // busy-table state with the cancels
  src_state_t [NumAlloc-1:0][NumSrc-1:0] alloc_take;  // dispatch-cycle wakeups
  src_state_t [NumAlloc-1:0][NumSrc-1:0] take_q;  // ... registered (payload)
  logic [NumEntries-1:0][NumAlloc-1:0] wr_slot_q, wr_slot_d;  // entry written by slot, c - 1

  always_comb begin : alloc_state
    dis_wake               = wake_i;
    dis_wake[WakeFmaEarly] = '0;
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        alloc_keep[a][s] = src_next(alloc_src_i[a][s].state, alloc_fp_i[a][s], alloc_tag_i[a][s],
                                    NoWake, cancel_i);
        alloc_take[a][s] = SrcBusy;
        if (alloc_src_i[a][s].match) begin
          alloc_take[a][s] =
              src_next(SrcBusy, alloc_fp_i[a][s], alloc_tag_i[a][s], dis_wake, cancel_i);
        end
      end
    end
  end

  always_comb begin : alloc_slot_decode
    wr_slot_d = '0;
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        wr_slot_d[alloc_idx_i[a]][a] = 1'b1;
      end
    end
  end

  // An entry written in the previous cycle: its state with its slot's registered taken part.
  always_comb begin : current_state
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        src_cur[e][s] = src_q[e][s];
        for (int unsigned a = 0; a < NumAlloc; a++) begin
          if (wr_slot_q[e][a]) begin
            src_cur[e][s] = src_state_t'(src_cur[e][s] | take_q[a][s]);
          end
        end
      end
    end
  end

  // Wakeups and cancels of this cycle.
  always_comb begin : wake_next
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        src_d[e][s] = src_next(src_cur[e][s], fp_q[e][s], tag_q[e][s], wake_i, cancel_i);
      end
    end
    // Allocation overwrites the state of its entry (the entry was free).
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        src_d[alloc_idx_i[a]] = alloc_keep[a];
      end
    end
  end

  always_comb begin : alloc_payload
    fp_d  = fp_q;
    tag_d = tag_q;
    wr_en = '0;
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        fp_d[alloc_idx_i[a]]  = alloc_fp_i[a];
        tag_d[alloc_idx_i[a]] = alloc_tag_i[a];
        wr_en[alloc_idx_i[a]] = 1'b1;
      end
    end
  end

  // Per entry: all sources ready, and the union of their load dependences.
  always_comb begin : entry_state
    for (int unsigned e = 0; e < NumEntries; e++) begin
      ready_o[e] = 1'b1;
      dq0_o[e]   = '0;
      dq1_o[e]   = '0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        ready_o[e] = ready_o[e] & src_cur[e][s].rdy;
        dq0_o[e]   = dq0_o[e] | src_cur[e][s].dq0;
        dq1_o[e]   = dq1_o[e] | src_cur[e][s].dq1;
      end
    end
  end

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      src_q     <= '0;
      wr_slot_q <= '0;
    end else begin
      src_q     <= src_d;
      wr_slot_q <= wr_slot_d;
    end
  end

  // Tags and register files: loaded on allocation.
  always_ff @(posedge clk_i) begin : tag_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (wr_en[e]) begin
        fp_q[e]  <= fp_d[e];
        tag_q[e] <= tag_d[e];
      end
    end
  end

  // Taken parts: loaded by a valid slot, read only in the next cycle through wr_slot_q.
  always_ff @(posedge clk_i) begin : take_regs
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        take_q[a] <= alloc_take[a];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_iq_src: NumEntries must be at least 2");
  end
  if (NumAlloc < 1 || NumAlloc > NumEntries) begin : gen_chk_alloc
    $fatal(1, "elm_iq_src: NumAlloc must be in 1..NumEntries");
  end
  if (NumSrc < 1 || NumSrc > 3) begin : gen_chk_src
    $fatal(1, "elm_iq_src: NumSrc must be in 1..3");
  end

`ifndef SYNTHESIS
  // Checker state, per slot of the previous cycle: the entry written, its sources' next state
  // in one step (src_next of the registered state with that cycle's wakeups and cancels, as the
  // busy table's next state was), and which sources a wakeup of that cycle hit (a bus the busy
  // tables hear, its resolving dependence not cancelled; written out apart from src_next).
  logic [NumAlloc-1:0] chk_valid_q;
  logic [NumAlloc-1:0][IdxWidth-1:0] chk_idx_q;
  src_state_t [NumAlloc-1:0][NumSrc-1:0] chk_next_d, chk_next_q;
  logic [NumAlloc-1:0][NumSrc-1:0] chk_hit_d, chk_hit_q;

  always_comb begin : chk_next
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        chk_next_d[a][s] = src_next(
          alloc_src_i[a][s].state,
          alloc_fp_i[a][s],
          alloc_tag_i[a][s],
          alloc_src_i[a][s].match ? dis_wake : NoWake,
          cancel_i
        );
        chk_hit_d[a][s] = 1'b0;
        for (int unsigned w = 0; w < MaxWake; w++) begin
          if (w != WakeFmaEarly && wake_i[w].valid && wake_i[w].fp == alloc_fp_i[a][s] &&
              wake_i[w].pdst == alloc_tag_i[a][s] && (wake_i[w].dep2 & cancel_i) == '0) begin
            chk_hit_d[a][s] = alloc_src_i[a][s].match;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_regs
    if (!rst_ni) begin
      chk_valid_q <= '0;
    end else begin
      chk_valid_q <= alloc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : chk_data_regs
    chk_idx_q  <= alloc_idx_i;
    chk_next_q <= chk_next_d;
    chk_hit_q  <= chk_hit_d;
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar ga = 0; ga < NumAlloc; ga++) begin : gen_chk_slot
    if (NumEntries != 2 ** IdxWidth) begin : gen_chk_range
      a_alloc_idx_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[ga] |-> (32'(alloc_idx_i[ga]) < NumEntries))
      else $error("elm_iq_src: allocation index out of range");
    end
    for (genvar gb = ga + 1; gb < NumAlloc; gb++) begin : gen_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (alloc_valid_i[ga] && alloc_valid_i[gb]) |-> (alloc_idx_i[ga] != alloc_idx_i[gb]))
      else $error("elm_iq_src: two slots allocate the same entry");
    end
    for (genvar gs = 0; gs < NumSrc; gs++) begin : gen_src
      // A source whose producer woke in the dispatch cycle is ready in the first cycle of its
      // entry (the cycle after the write), before that cycle's cancels.
      a_dis_wake_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (chk_valid_q[ga] && chk_hit_q[ga][gs]) |-> src_cur[chk_idx_q[ga]][gs].rdy)
      else $error("elm_iq_src: slot %0d source %0d woken at dispatch is not ready", ga, gs);
      // The entry's state in its first cycle is the one-step next state of the dispatch cycle.
      a_first_state :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_valid_q[ga] |-> (src_cur[chk_idx_q[ga]][gs] == chk_next_q[ga][gs]))
      else $error("elm_iq_src: slot %0d source %0d state differs from the table's next", ga, gs);
    end
  end
  for (genvar ge = 0; ge < NumEntries; ge++) begin : gen_chk_entry
    a_wr_slot_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_slot_q[ge]))
    else $error("elm_iq_src: entry %0d written by two slots", ge);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_src
