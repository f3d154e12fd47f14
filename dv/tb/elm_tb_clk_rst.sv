// elm_tb_clk_rst: clocks and resets of the testbench.
//
// Function: core clock of 400 MHz (2.5 ns) and safety reference clock of 100 MHz (10 ns) with a
//   phase offset drawn from the seed, so the two are unrelated. Both resets fall at 1 ps (from
//   high, so that the falling edge exists whatever the random initial state and every
//   asynchronous reset acts before the first clock edge) and are released after ResetCycles
//   cycles of their own clock, at a falling edge so that the release never coincides with an
//   active edge; assert_reset() asserts both again asynchronously at any time (reset under
//   traffic).
//   Core clock stop (+clk_stop=D:H): after arm_stop() (the testbench calls it at the event the
//   test names, e.g. the AXI model's dropped response), the core clock stops D core cycles
//   later, held low after a falling edge, for H reference-clock cycles, and then runs again
//   with period +clk_restart_ps=P (default 2500 ps; the specification's limits are a fifth of
//   the reference clock to about 85 times it). core_stopped is high while it is stopped; the
//   reference clock never stops.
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
  int unsigned core_half_ps = CoreHalfPs;  // half period of the core clock (ps)
  bit core_run = 1'b1;  // the core clock runs
  bit core_stopped = 1'b0;  // the core clock is stopped (+clk_stop)
  bit stop_given = 1'b0;  // +clk_stop was given
  bit stop_armed = 1'b0;  // arm_stop() was called
  bit stop_done = 1'b0;  // the clock has stopped and restarted
  int unsigned stop_delay = 0;  // core cycles from arm_stop() to the stop
  int unsigned stop_hold = 0;  // reference cycles the clock stays stopped
  int unsigned restart_ps = 2 * CoreHalfPs;  // period after the restart
  longint stop_time = 0;  // time of the last core edge before the stop
  longint restart_time = 0;  // time of the restart

  initial begin
    int unsigned seed;
    string stop_arg;
    if (!$value$plusargs("axi_seed=%d", seed)) seed = 1;
    if ($value$plusargs("clk_stop=%s", stop_arg)) begin
      if ($sscanf(stop_arg, "%d:%d", stop_delay, stop_hold) != 2 || stop_hold == 0) begin
        $fatal(1, "elm_tb_clk_rst: +clk_stop=%s is not D:H with H > 0", stop_arg);
      end
      stop_given = 1'b1;
    end
    void'($value$plusargs("clk_restart_ps=%d", restart_ps));
    if (restart_ps < 2 || restart_ps > 5 * 2 * RefHalfPs || 85 * restart_ps < 2 * RefHalfPs) begin
      $fatal(1, "elm_tb_clk_rst: +clk_restart_ps=%0d outside the crossing limits", restart_ps);
    end
    ref_phase_ps = (seed * 2654435761) % (2 * RefHalfPs);
    clk_o = 1'b0;
    clk_ref_o = 1'b0;
    rst_no = 1'b1;
    rst_ref_no = 1'b1;
    #1;
    rst_no = 1'b0;
    rst_ref_no = 1'b0;
    fork
      forever begin
        #(core_half_ps) clk_o = 1'b1;
        #(core_half_ps) clk_o = 1'b0;
        if (!core_run) wait (core_run);
      end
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

  // +clk_stop: stop the core clock stop_delay core cycles from now, restart it after stop_hold
  // reference cycles. Only the first call acts.
  task automatic arm_stop();
    if (!stop_given || stop_armed) return;
    stop_armed = 1'b1;
    fork
      begin
        repeat (stop_delay) @(posedge clk_o);
        core_run = 1'b0;
        @(negedge clk_o);
        stop_time    = $time - core_half_ps;
        core_stopped = 1'b1;
        $display("clock: core clock stopped at %0d ps for %0d reference cycles", stop_time,
                 stop_hold);
        repeat (stop_hold) @(posedge clk_ref_o);
        core_half_ps = restart_ps / 2;
        restart_time = $time;
        core_stopped = 1'b0;
        stop_done    = 1'b1;
        core_run     = 1'b1;
        $display("clock: core clock restarted at %0d ps with period %0d ps", restart_time,
                 2 * core_half_ps);
      end
    join_none
  endtask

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
