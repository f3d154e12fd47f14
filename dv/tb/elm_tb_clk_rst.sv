// elm_tb_clk_rst: clocks and resets of the testbench.
//
// Function: core clock of 400 MHz (2.5 ns) and safety reference clock of 100 MHz (10 ns) with a
//   phase offset drawn from the seed, so the two are unrelated. Both resets fall at 1 ps (from
//   high, so that the falling edge exists whatever the random initial state and every
//   asynchronous reset acts before the first clock edge) and are released after ResetCycles
//   cycles of their own clock, at a falling edge so that the release never coincides with an
//   active edge; assert_reset() asserts both again asynchronously at any time (reset under
//   traffic).
// Latency: rst_no is low for ResetCycles core cycles after time 0.
module elm_tb_clk_rst #(
    parameter int unsigned ResetCycles = 10  // cycles of reset at start
) (
    output logic clk_o,      // core clock
    output logic rst_no,     // core reset, active low
    output logic clk_ref_o,  // reference clock
    output logic rst_ref_no  // reference reset, active low
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned CoreHalfPs = 1250;  // 400 MHz
  localparam int unsigned RefHalfPs = 5000;  // 100 MHz

  int unsigned ref_phase_ps = 0;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("axi_seed=%d", seed)) seed = 1;
    ref_phase_ps = (seed * 2654435761) % (2 * RefHalfPs);
    clk_o = 1'b0;
    clk_ref_o = 1'b0;
    rst_no = 1'b1;
    rst_ref_no = 1'b1;
    #1;
    rst_no = 1'b0;
    rst_ref_no = 1'b0;
    fork
      forever #(CoreHalfPs) clk_o = ~clk_o;
      begin
        #(ref_phase_ps + 1);
        forever #(RefHalfPs) clk_ref_o = ~clk_ref_o;
      end
      begin
        repeat (ResetCycles) @(posedge clk_o);
        @(negedge clk_o);
        rst_no = 1'b1;
      end
      begin
        repeat (ResetCycles / 4 + 2) @(posedge clk_ref_o);
        @(negedge clk_ref_o);
        rst_ref_no = 1'b1;
      end
    join_none
  end

  // Assert both resets now and release them after ResetCycles again.
  task automatic assert_reset();
    rst_no = 1'b0;
    rst_ref_no = 1'b0;
    repeat (ResetCycles) @(posedge clk_o);
    @(negedge clk_o);
    rst_no = 1'b1;
    @(negedge clk_ref_o);
    rst_ref_no = 1'b1;
  endtask
endmodule : elm_tb_clk_rst
