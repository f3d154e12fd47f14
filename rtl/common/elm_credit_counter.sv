// Credit counter.
//
// Function: holds the number of free credits, NumCredits after reset. take_i spends one credit,
// give_i returns one; both in one cycle leave the count unchanged.
// Latency: the count and available_o are registered-state outputs; a take or give changes them
// the next cycle. available_o does not depend on take_i or give_i in the same cycle.
// Handshakes: take_i only while available_o is high; give_i never beyond NumCredits (a give
// with a take in the same cycle is allowed at any count).
module elm_credit_counter #(
    parameter int unsigned NumCredits = 4  // credits after reset, at least 1
) (
    // Clock and reset
    input  logic                            clk_i,        // clock
    input  logic                            rst_ni,       // asynchronous reset, active low
    // Credit updates
    input  logic                            take_i,       // spend one credit
    input  logic                            give_i,       // return one credit
    // Status
    output logic                            available_o,  // at least one credit is free
    output logic [$clog2(NumCredits+1)-1:0] credits_o     // number of free credits
);

  localparam int unsigned CountWidth = $clog2(NumCredits + 1);
  localparam logic [CountWidth-1:0] MaxCredits = CountWidth'(NumCredits);

  logic [CountWidth-1:0] credits_q;
  logic [CountWidth-1:0] credits_d;

  always_comb begin : credits_next
    credits_d = credits_q;
    if (take_i && !give_i) begin
      credits_d = credits_q - 1'b1;
    end else if (give_i && !take_i) begin
      credits_d = credits_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : credit_regs
    if (!rst_ni) begin
      credits_q <= MaxCredits;
    end else begin
      credits_q <= credits_d;
    end
  end

  assign available_o = (credits_q != '0);
  assign credits_o   = credits_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumCredits < 1) begin : gen_chk_num_credits
    $fatal(1, "elm_credit_counter: NumCredits must be at least 1");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_no_take_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (credits_q != '0))
  else $error("elm_credit_counter: take with no credit left");
  a_no_give_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (give_i && !take_i) |-> (credits_q != MaxCredits))
  else $error("elm_credit_counter: give beyond NumCredits");
  if (NumCredits + 1 != 2 ** CountWidth) begin : gen_chk_count
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= MaxCredits)
    else $error("elm_credit_counter: count above NumCredits");
  end
`endif

endmodule
