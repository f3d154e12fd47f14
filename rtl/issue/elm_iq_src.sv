// elm_iq_src: source operands of the entries of one issue queue (every queue uses it).
//
// Function: per entry and source, the physical tag, the register file and the operand state
//   (ready bit and load dependence, elm_issue_pkg::src_state_t). Every cycle each state takes
//   its next value from the wakeup buses and the load cancels (elm_issue_pkg::src_next, the only
//   place where those rules are written); an allocation slot overwrites the entry it names
//   with the state dispatch computed for the next cycle. Per entry, ready_o is the AND of the
//   ready bits of its sources, dq0_o and dq1_o the OR of their load-dependence bits (the
//   dependence a select-time wakeup carries and the one a cancel resolves now).
// Latency: allocation and wakeup in cycle c update the state at the next clock edge; ready_o,
//   dq0_o and dq1_o come from flops.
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
    input src_state_t [NumAlloc-1:0][NumSrc-1:0] alloc_src_i,  // state, next cycle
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
  logic [NumEntries-1:0][NumSrc-1:0] fp_q, fp_d;  // register file (payload)
  preg_t [NumEntries-1:0][NumSrc-1:0] tag_q, tag_d;  // physical tag (payload)
  logic [NumEntries-1:0] wr_en;  // entry written by an allocation

  // Wakeups and cancels of this cycle.
  always_comb begin : wake_next
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        src_d[e][s] = src_next(src_q[e][s], fp_q[e][s], tag_q[e][s], wake_i, cancel_i);
      end
    end
    // Allocation overwrites the state of its entry (the entry was free).
    for (int unsigned a = 0; a < NumAlloc; a++) begin
      if (alloc_valid_i[a]) begin
        src_d[alloc_idx_i[a]] = alloc_src_i[a];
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
        ready_o[e] = ready_o[e] & src_q[e][s].rdy;
        dq0_o[e]   = dq0_o[e] | src_q[e][s].dq0;
        dq1_o[e]   = dq1_o[e] | src_q[e][s].dq1;
      end
    end
  end

  // ---- Registers ------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      src_q <= '0;
    end else begin
      src_q <= src_d;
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
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_src
