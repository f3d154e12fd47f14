// Formal harness of elm_age_matrix: the selected entry is the oldest requesting live entry.
//
// Function: drives elm_age_matrix with free allocations (up to NumAlloc per cycle, of entries
// not live), frees (of live entries) and requests (of live entries), keeps a shadow rank per
// live entry (the number of live entries allocated before it, slot order within a cycle) and
// checks, every cycle, that oldest_o is empty exactly when nothing requests and otherwise is
// the requesting entry of lowest rank. This is the priority rule of a strictly age-ordered
// queue. Each property is written twice: as an immediate assertion, which SymbiYosys proves
// (make formal), and as concurrent SVA, checked in simulation under random stimulus
// (tb_elm_formal_sim). The port contract is assumed in the proof and enforced by masking in
// simulation; the reset is assumed low in the first cycle of a proof.
// Latency: none (checker only). Handshakes: those of elm_age_matrix.
module elm_age_matrix_fv #(
    parameter int unsigned NumEntries = 4,  // queue entries
    parameter int unsigned NumAlloc   = 2   // allocations per cycle
) (
    input logic                                          clk_i,          // clock
    input logic                                          rst_ni,         // reset, active low
    input logic [  NumAlloc-1:0]                         alloc_valid_i,  // free allocations
    input logic [  NumAlloc-1:0][$clog2(NumEntries)-1:0] alloc_idx_i,    // free entry numbers
    input logic [NumEntries-1:0]                         free_i,         // free frees
    input logic [NumEntries-1:0]                         req_i           // free requests
);

  localparam int unsigned IdxWidth = $clog2(NumEntries);
  localparam int unsigned RankWidth = $clog2(NumEntries + 1);
  typedef logic [RankWidth-1:0] rank_t;

  logic  [NumEntries-1:0] live_q;
  rank_t [NumEntries-1:0] rank_q;
  logic  [  NumAlloc-1:0] alloc;
  logic  [NumEntries-1:0] frees;
  logic  [NumEntries-1:0] reqs;
  logic  [NumEntries-1:0] oldest;

  // Contract: allocate only entries that are not live, each at most once per cycle; free and
  // request only live entries.
  always_comb begin : contract
    for (int unsigned s = 0; s < NumAlloc; s++) begin
      alloc[s] = alloc_valid_i[s] && !live_q[alloc_idx_i[s]];
      for (int unsigned t = 0; t < s; t++) begin
        if (alloc[t] && (alloc_idx_i[t] == alloc_idx_i[s])) alloc[s] = 1'b0;
      end
    end
    frees = free_i & live_q;
    reqs  = req_i & live_q;
  end

  elm_age_matrix #(
      .NumEntries(NumEntries),
      .NumAlloc  (NumAlloc),
      .NumReq    (1)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc),
      .alloc_idx_i  (alloc_idx_i),
      .req_i        (reqs),
      .oldest_o     (oldest),
      .older_o      ()              // the order itself is not checked here
  );

  // Shadow ranks: a survivor loses one rank per older entry freed; a new entry ranks behind
  // every survivor and behind the earlier slots of its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin : shadow_regs
    if (!rst_ni) begin
      live_q <= '0;
      rank_q <= '0;
    end else begin
      rank_t survivors;
      rank_t placed;
      survivors = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        survivors += rank_t'(live_q[e] && !frees[e]);
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (live_q[e] && !frees[e]) begin
          rank_t drop;
          drop = '0;
          for (int unsigned f = 0; f < NumEntries; f++) begin
            drop += rank_t'(frees[f] && (rank_q[f] < rank_q[e]));
          end
          rank_q[e] <= rank_q[e] - drop;
        end
      end
      placed = '0;
      for (int unsigned s = 0; s < NumAlloc; s++) begin
        if (alloc[s]) begin
          rank_q[alloc_idx_i[s]] <= survivors + placed;
          placed += 1'b1;
        end
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        live_q[e] <= (live_q[e] && !frees[e]);
      end
      for (int unsigned s = 0; s < NumAlloc; s++) begin
        if (alloc[s]) live_q[alloc_idx_i[s]] <= 1'b1;
      end
    end
  end

  logic p_empty;
  logic p_oldest;

  always_comb begin : properties
    p_empty  = (oldest == '0) == (reqs == '0);
    p_oldest = 1'b1;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      for (int unsigned j = 0; j < NumEntries; j++) begin
        // The selected entry requests and ranks before every other requester.
        if (oldest[i] && (!reqs[i] || ((i != j) && reqs[j] && (rank_q[j] <= rank_q[i])))) begin
          p_oldest = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin : proofs
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assert (p_empty);
      assert (p_oldest);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (oldest == '0) == (reqs == '0));
  a_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_oldest);
`endif

endmodule
