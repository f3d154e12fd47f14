// Reset synchronizer.
//
// Function: rst_no goes low asynchronously with rst_ni and goes high synchronously to clk_i,
// Stages rising edges after rst_ni is released, so every flop of the domain leaves reset in
// the same cycle.
// Latency: assertion immediate; release after Stages clk_i cycles.
module elm_rst_sync #(
    parameter int unsigned Stages = 2  // synchronizer flops, at least 2
) (
    // Clock and reset
    input  logic clk_i,   // clock of the domain to reset
    input  logic rst_ni,  // asynchronous reset request, active low
    // Synchronized reset
    output logic rst_no   // reset with synchronous release, active low
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sync_regs
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Stages < 2) begin : gen_chk_stages
    $fatal(1, "elm_rst_sync: Stages must be at least 2");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the check samples the asynchronous reset on purpose
  a_held_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("elm_rst_sync: output released while the input is in reset");
`endif

endmodule
