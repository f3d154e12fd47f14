// elm_iq_age_order: age order of an issue queue with oldest and second-oldest select.
//
// Function: the allocation order is kept by the common elm_age_matrix (older_q[i][j] set means
//   entry i was allocated before entry j), which also gives oldest_o, one-hot at the requesting
//   entry with no older requester, for each of NumReq request vectors. second_o is one-hot at
//   the requesting entry with exactly one older requester (the oldest once the oldest is taken
//   by another port), from the same registered matrix in parallel: an (any, two or more)
//   reduction tree over NumEntries bits, one gate per level deeper than the OR of oldest_o.
//   older_o is the registered matrix, for order rules of the queue (barriers).
// Latency: alloc_*_i update the matrix at the next clock edge; req_i to oldest_o / second_o is
//   combinational.
module elm_iq_age_order #(
    parameter int unsigned NumEntries = 24,  // queue entries, at least 2
    parameter int unsigned NumAlloc   = 4,   // allocation slots per cycle, at least 1
    parameter int unsigned NumReq     = 2    // request vectors, at least 1
) (
    // ---- Clock and reset ------------------------------------------------------------------
    input  logic                                          clk_i,          // clock
    input  logic                                          rst_ni,         // async reset, low
    // ---- Allocation, slots in program order -----------------------------------------------
    input  logic [  NumAlloc-1:0]                         alloc_valid_i,  // slot allocates
    input  logic [  NumAlloc-1:0][$clog2(NumEntries)-1:0] alloc_idx_i,    // entry of each slot
    // ---- Selection ------------------------------------------------------------------------
    input  logic [    NumReq-1:0][        NumEntries-1:0] req_i,          // requests per vector
    output logic [    NumReq-1:0][        NumEntries-1:0] oldest_o,       // oldest requester
    output logic [    NumReq-1:0][        NumEntries-1:0] second_o,       // second-oldest one
    // ---- Order, for rules built on it (registered) ----------------------------------------
    output logic [NumEntries-1:0][        NumEntries-1:0] older_o         // [i][j]: i before j
);

  // Allocation order and the oldest requester of each vector: the common age matrix.
  logic [NumEntries-1:0][NumEntries-1:0] older_q;

  assign older_o = older_q;

  elm_age_matrix #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumReq    (NumReq)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_idx_i  (alloc_idx_i),
      .req_i        (req_i),
      .oldest_o     (oldest_o),
      .older_o      (older_q)
  );

  // Entry i: any older requester, and two or more older requesters, by a balanced tree of
  // (any, two) pairs in heap order (node n has children 2n and 2n + 1, leaves from Leaves):
  // any = any_a | any_b, two = two_a | two_b | (any_a & any_b).
  localparam int unsigned Leaves = 2 ** $clog2(NumEntries);

  for (genvar gr = 0; gr < NumReq; gr++) begin : gen_req
    for (genvar gi = 0; gi < NumEntries; gi++) begin : gen_entry
      logic [2*Leaves-1:1] any_t;
      logic [2*Leaves-1:1] two_t;
      for (genvar gj = 0; gj < Leaves; gj++) begin : gen_leaf
        if (gj < NumEntries && gj != gi) begin : gen_cmp
          assign any_t[Leaves+gj] = req_i[gr][gj] & older_q[gj][gi];
        end else begin : gen_none
          assign any_t[Leaves+gj] = 1'b0;
        end
        assign two_t[Leaves+gj] = 1'b0;
      end
      for (genvar gn = 1; gn < Leaves; gn++) begin : gen_node
        assign any_t[gn] = any_t[2*gn] | any_t[2*gn+1];
        assign two_t[gn] = two_t[2*gn] | two_t[2*gn+1] | (any_t[2*gn] & any_t[2*gn+1]);
      end
      assign second_o[gr][gi] = req_i[gr][gi] & any_t[1] & ~two_t[1];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_iq_age_order: NumEntries must be at least 2");
  end
  if (NumAlloc < 1 || NumAlloc > NumEntries) begin : gen_chk_alloc
    $fatal(1, "elm_iq_age_order: NumAlloc must be in 1..NumEntries");
  end
  if (NumReq < 1) begin : gen_chk_req
    $fatal(1, "elm_iq_age_order: NumReq must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously
  for (genvar gr = 0; gr < NumReq; gr++) begin : gen_chk_req_vec
    a_oldest_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_o[gr]))
    else $error("elm_iq_age_order: more than one oldest entry");
    a_second_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(second_o[gr]))
    else $error("elm_iq_age_order: more than one second-oldest entry");
    a_oldest_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i[gr]) |-> (|oldest_o[gr]))
    else $error("elm_iq_age_order: requests but no oldest entry");
    a_second_found :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$onehot0(
        req_i[gr]
    ) |-> (|second_o[gr]))
    else $error("elm_iq_age_order: two requests but no second-oldest entry");
    a_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest_o[gr] & second_o[gr]) == '0)
    else $error("elm_iq_age_order: oldest and second-oldest are one entry");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_iq_age_order
