// Formal harness of elm_credit_counter: the count equals the credits not yet returned.
//
// Function: drives elm_credit_counter with free takes and gives that keep its port contract
// (take only while available_o, give only for a credit that is out) and checks, every cycle,
// that credits_o is NumCredits minus the credits out, never above NumCredits, and that
// available_o is high exactly when a credit is free. Each property is written twice: as an
// immediate assertion, which SymbiYosys proves (make formal), and as concurrent SVA, checked
// in simulation under random stimulus (tb_elm_formal_sim). The reset is assumed low in the
// first cycle of a proof; the port contract is assumed there and enforced by masking in
// simulation.
// Latency: none (checker only). Handshakes: those of elm_credit_counter.
module elm_credit_counter_fv #(
    parameter int unsigned NumCredits = 5  // credits after reset (not a power of two)
) (
    input logic clk_i,   // clock
    input logic rst_ni,  // asynchronous reset, active low
    input logic take_i,  // free take request
    input logic give_i   // free give request
);

  localparam int unsigned CountWidth = $clog2(NumCredits + 1);
  typedef logic [CountWidth-1:0] count_t;

  logic   available;
  count_t credits;
  count_t out_q;  // credits taken and not yet given back
  logic   take;
  logic   give;

  // Requests kept within the contract.
  assign take = take_i && available;
  assign give = give_i && ((out_q != '0) || take);

  elm_credit_counter #(
      .NumCredits(NumCredits)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (take),
      .give_i     (give),
      .available_o(available),
      .credits_o  (credits)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : out_regs
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + count_t'(take) - count_t'(give);
    end
  end

  logic p_count;
  logic p_bound;
  logic p_avail;

  always_comb begin : properties
    p_count = credits == count_t'(NumCredits) - out_q;
    p_bound = credits <= count_t'(NumCredits);
    p_avail = available == (credits != '0);
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin : proofs
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      assert (p_count);
      assert (p_bound);
      assert (p_avail);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits == count_t'(NumCredits) - out_q);
  a_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits <= count_t'(NumCredits));
  a_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) available == (credits != '0));
`endif

endmodule
