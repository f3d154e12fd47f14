// Pulse synchronizer.
//
// Function: each cycle of pulse_i in the source domain becomes one cycle of pulse_o in the
// destination domain. The source flips a toggle flop per pulse; the toggle crosses through a
// two-flop elm_sync and an edge detector turns each change back into a one-cycle pulse.
// Latency: 1 source cycle plus 3 destination cycles.
// Spacing: two source pulses must be at least 3 destination cycles plus 1 source cycle apart,
// otherwise the second toggle can undo the first before it is sampled and both pulses are
// lost. Back-to-back source pulses are therefore never allowed, whatever the clock ratio.
// Reset: both domains must be reset together (toggle and sampled toggle both reset to 0).
module elm_pulse_sync (
    // Source domain
    input  logic clk_src_i,   // source clock
    input  logic rst_src_ni,  // source asynchronous reset, active low
    input  logic pulse_i,     // one-cycle event in the source domain
    // Destination domain
    input  logic clk_dst_i,   // destination clock
    input  logic rst_dst_ni,  // destination asynchronous reset, active low
    output logic pulse_o      // one-cycle event in the destination domain
);

  logic toggle_src_q;
  logic toggle_dst;
  logic toggle_dst_q;

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin : src_regs
    if (!rst_src_ni) begin
      toggle_src_q <= 1'b0;
    end else begin
      toggle_src_q <= toggle_src_q ^ pulse_i;
    end
  end

  elm_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .d_i   (toggle_src_q),
      .q_o   (toggle_dst)
  );

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin : dst_regs
    if (!rst_dst_ni) begin
      toggle_dst_q <= 1'b0;
    end else begin
      toggle_dst_q <= toggle_dst;
    end
  end

  assign pulse_o = toggle_dst ^ toggle_dst_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_no_back_to_back :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) pulse_i |=> !pulse_i)
  else $error("elm_pulse_sync: source pulses closer than the minimum spacing");
`endif

endmodule
