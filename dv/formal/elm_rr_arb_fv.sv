// Formal harness of elm_rr_arb: one-hot grant, grant only with a request, and bounded waiting.
//
// Function: drives elm_rr_arb with free inputs and checks, every cycle, that the grant is
// one-hot or empty, that it goes only to a requester, that valid_o and gnt_idx_o match it, and
// that a requester that keeps requesting is granted before N-1 other grants are accepted.
// Each property is written twice: as an immediate assertion, which SymbiYosys proves
// (make formal), and as concurrent SVA, checked in simulation under random stimulus
// (tb_elm_formal_sim). The reset is assumed low in the first cycle of a proof.
// Latency: none (checker only). Handshakes: those of elm_rr_arb.
module elm_rr_arb_fv #(
    parameter int unsigned N = 4  // number of requesters
) (
    input logic         clk_i,     // clock
    input logic         rst_ni,    // asynchronous reset, active low
    input logic [N-1:0] req_i,     // free requests
    input logic         advance_i  // free grant acceptance
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitWidth = $clog2(N + 1);

  logic [N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic valid;

  elm_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  // Accepted grants to others while requester i kept requesting.
  logic [N-1:0][WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : wait_regs
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (gnt[i] && advance_i)) begin
          wait_q[i] <= '0;
        end else if (valid && advance_i) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  logic p_onehot;
  logic p_subset;
  logic p_valid;
  logic p_idx;
  logic p_fair;

  always_comb begin : properties
    p_onehot = (gnt & (gnt - 1'b1)) == '0;
    p_subset = (gnt & ~req_i) == '0;
    p_valid  = valid == (|gnt);
    p_idx    = !valid || gnt[gnt_idx];
    p_fair   = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      p_fair &= (wait_q[i] < WaitWidth'(N));
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin : proofs
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assert (p_onehot);
      assert (p_subset);
      assert (p_valid);
      assert (p_idx);
      assert (p_fair);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_i) == '0);
  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == (|gnt));
  a_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> gnt[gnt_idx]);
  a_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> p_fair);
`endif

endmodule
