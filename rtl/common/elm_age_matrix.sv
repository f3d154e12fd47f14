// Age matrix for an issue queue.
//
// Function: older_q[i][j] set means entry i was allocated before entry j. Up to NumAlloc
// entries are allocated per cycle; slot 0 is the oldest of a cycle and every entry allocated in
// a cycle is younger than all entries allocated earlier. For each of NumReq request vectors,
// oldest_o is one-hot at the oldest requesting entry (all zero without a request): entry i wins
// when no other requesting entry j has older_q[j][i] set.
// Freeing an entry needs no input: when an entry is allocated its row is rewritten and its
// column set in every other row, so any pair of live entries is ordered by the later of their
// two allocations. The row of a freed entry goes stale, which is harmless because an entry is
// only compared while it requests, and a free entry must not request.
// Latency: alloc_*_i update the matrix at the next clock edge (an entry allocated this cycle
// may request from the next cycle); req_i to oldest_o is combinational (one AND-OR level
// over NumEntries bits per entry); older_o is the registered matrix.
module elm_age_matrix #(
    parameter int unsigned NumEntries = 24,  // queue entries, at least 2
    parameter int unsigned NumAlloc   = 4,   // allocation slots per cycle, at least 1
    parameter int unsigned NumReq     = 2    // request vectors (issue ports), at least 1
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Allocation, slots in program order
    input logic [NumAlloc-1:0] alloc_valid_i,  // slot allocates an entry
    input logic [NumAlloc-1:0][$clog2(NumEntries)-1:0] alloc_idx_i,  // entry of each slot
    // Selection
    input logic [NumReq-1:0][NumEntries-1:0] req_i,  // requesting entries per vector
    output logic [NumReq-1:0][NumEntries-1:0] oldest_o,  // oldest requesting entry
    // Order, for selects built on it (registered)
    output logic [NumEntries-1:0][NumEntries-1:0] older_o  // [i][j]: i allocated before j
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned SlotWidth = (NumAlloc > 1) ? $clog2(NumAlloc) : 1;

  logic [NumEntries-1:0][NumEntries-1:0] older_q;
  logic [NumEntries-1:0][NumEntries-1:0] older_d;
  logic [NumEntries-1:0]                 alloc_hit;
  logic [NumEntries-1:0][ SlotWidth-1:0] alloc_slot;

  // Which entries are allocated this cycle, and by which slot.
  always_comb begin : decode_alloc
    alloc_hit  = '0;
    alloc_slot = '0;
    for (int unsigned s = 0; s < NumAlloc; s++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_valid_i[s] && (alloc_idx_i[s] == IdxWidth'(e))) begin
          alloc_hit[e]  = 1'b1;
          alloc_slot[e] = SlotWidth'(s);
        end
      end
    end
  end

  // Row i of an allocated entry: older only than entries of later slots in the same cycle.
  // Column j of an allocated entry: every entry not allocated this cycle is older.
  always_comb begin : matrix_next
    older_d = older_q;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned j = 0; j < NumEntries; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (alloc_hit[i] && alloc_hit[j]) begin
          older_d[i][j] = (alloc_slot[i] < alloc_slot[j]);
        end else if (alloc_hit[i]) begin
          older_d[i][j] = 1'b0;
        end else if (alloc_hit[j]) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : matrix_regs
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  assign older_o = older_q;

  // Entry i is the oldest requester when no other requester is older than it.
  always_comb begin : select_oldest
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned i = 0; i < NumEntries; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int unsigned j = 0; j < NumEntries; j++) begin
          if (j != i) begin
            blocked = blocked | (req_i[r][j] & older_q[j][i]);
          end
        end
        oldest_o[r][i] = req_i[r][i] & ~blocked;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_age_matrix: NumEntries must be at least 2");
  end
  if (NumAlloc < 1 || NumAlloc > NumEntries) begin : gen_chk_alloc
    $fatal(1, "elm_age_matrix: NumAlloc must be in 1..NumEntries");
  end
  if (NumReq < 1) begin : gen_chk_req
    $fatal(1, "elm_age_matrix: NumReq must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar gs = 0; gs < NumAlloc; gs++) begin : gen_chk_slot
    if (NumEntries != 2 ** IdxWidth) begin : gen_chk_range
      a_alloc_idx_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[gs] |-> (32'(alloc_idx_i[gs]) < NumEntries))
      else $error("elm_age_matrix: allocation index out of range");
    end
    for (genvar gt = gs + 1; gt < NumAlloc; gt++) begin : gen_pair
      a_alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (alloc_valid_i[gs] && alloc_valid_i[gt]) |-> (alloc_idx_i[gs] != alloc_idx_i[gt]))
      else $error("elm_age_matrix: two slots allocate the same entry");
    end
  end
  for (genvar gr = 0; gr < NumReq; gr++) begin : gen_chk_req_vec
    a_oldest_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_o[gr]))
    else $error("elm_age_matrix: more than one oldest entry");
    a_oldest_subset :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest_o[gr] & ~req_i[gr]) == '0)
    else $error("elm_age_matrix: oldest entry does not request");
    a_oldest_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i[gr]) |-> (|oldest_o[gr]))
    else $error("elm_age_matrix: requests but no oldest entry");
  end
`endif

endmodule
