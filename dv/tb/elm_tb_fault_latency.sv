// elm_tb_fault_latency: the 16-cycle bound from detection to the fault output, measured per path
// (doc/units/safety.rst, "The 16-cycle bound per path"; the requirement's use case 2).
//
// Function: watches the error events at the safety unit's inputs (the array ports, the bus
//   timeout, the write-back bus error and the watchdog expiry in the core domain) and the three
//   fault outputs. An event is detected OwnerDelay cycles before it reaches the unit (the
//   owner's event register: 1 for the arrays, the bus timeout and the write-back error, 0 for
//   the watchdog, as the specification's table gives; the D-cache write-back path registers
//   twice, which the unit's input does not show, so its figure here is one cycle short). For
//   each event whose output was low, the cycles from detection to the rise of the output of its
//   severity are measured; a figure above MaxCycles fails the test. An event that finds its
//   output already high (not yet acknowledged) is counted but not measured. Each measurement is
//   printed with the source and whether the ROB head was a device load waiting for its
//   response (not interruptible); +fault_latency_blocked makes at least one measurement with
//   the head so blocked required.
//   Hardware-error exception: from the first detection of an event with uncorrectable and trap
//   set (the safety unit's head request) that no hardware-error trap has answered yet, to the
//   cycle commit decides that trap (hw_err_ack_i); each figure is printed. +hw_exc_bound makes
//   at least one detection required, and each figure above MaxCycles (the requirement's bound
//   for the exception too) and a detection still unanswered at the end of the test failures,
//   reported at the end of the test (an unanswered detection at the safety unit's core halt
//   when the halt comes).
// Latency: passive.
module elm_tb_fault_latency #(
    parameter int unsigned NumPorts  = 8,  // array error ports of the unit
    parameter int unsigned MaxCycles = 16  // the requirement's bound
) (
    input logic                                      clk_i,           // core clock
    input logic                                      rst_ni,          // core reset, active low
    input elm_safety_pkg::err_event_t [NumPorts-1:0] arr_err_i,       // array error events
    input logic                                      bus_timeout_i,   // bus timeout event
    input logic                                      wb_err_i,        // write-back bus error
    input logic                                      wdt_expired_i,   // watchdog expiry (core)
    input logic                       [         2:0] fault_i,         // corrected, uncorr., fatal
    input logic                                      head_blocked_i,  // device load at the head
    input logic                                      hw_err_ack_i,    // hardware-error trap decided
    input logic                                      core_halt_i      // safe state: core halted
);
  import elm_safety_pkg::*;

  typedef struct {
    longint unsigned det;      // detection cycle
    int unsigned     src;      // source ID
    bit              blocked;  // the ROB head was a waiting device load
  } pend_t;

  pend_t pend[3][$];  // events waiting for the rise of their output, per level
  longint unsigned cycle = 0;
  int unsigned num_measured = 0;
  int unsigned num_blocked = 0;
  int unsigned num_masked = 0;
  int unsigned num_errors = 0;
  int unsigned worst = 0;
  logic [2:0] fault_q = '0;

  // Hardware-error exception: the first and the last detection of a trap event since the last
  // hardware-error trap (a request dropped by a flush is not answered: its reader reads the
  // register again), and the figures measured.
  bit hw_pend = 1'b0;
  longint unsigned hw_first = 0;
  longint unsigned hw_last = 0;
  int unsigned hw_src = 0;
  bit hw_blocked = 1'b0;
  int unsigned hw_fig[$];
  int unsigned hw_fig_src[$];
  bit hw_halt_seen = 1'b0;  // a halt came with a detection unanswered

  // An event that finds its output already high (also in the cycle it rises for an earlier
  // event) is not measured: the output it would raise is already up.
  function automatic void add(int unsigned lvl, int unsigned src, int unsigned owner_delay);
    pend_t p;
    if (fault_q[lvl] || fault_i[lvl]) begin
      num_masked++;
      return;
    end
    p.det     = cycle - 64'(owner_delay);
    p.src     = src;
    p.blocked = head_blocked_i;
    pend[lvl].push_back(p);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (pend[l]) pend[l].delete();
      fault_q <= '0;
      hw_pend = 1'b0;
    end else begin
      cycle++;
      // Rises first: an output that rises in this cycle answers the events already pending.
      for (int l = 0; l < 3; l++) begin
        if (fault_i[l] && !fault_q[l]) begin
          while (pend[l].size() != 0) begin
            automatic pend_t p = pend[l].pop_front();
            automatic int unsigned n = int'(cycle - p.det);
            num_measured++;
            if (p.blocked) num_blocked++;
            if (n > worst) worst = n;
            $display("fault latency: source %0d, level %0d, %0d cycles from detection%s", p.src, l,
                     n, p.blocked ? " (ROB head: a waiting device load)" : "");
            if (n > MaxCycles) begin
              num_errors++;
              $display("tb: fault output %0d rose %0d cycles after the detection of source %0d %s",
                       l, n, p.src, $sformatf("(bound %0d)", MaxCycles));
            end
          end
        end
      end
      for (int p = 0; p < int'(NumPorts); p++) begin
        if (arr_err_i[p].err.valid) begin
          add(!arr_err_i[p].err.uncorrectable ? 0 : arr_err_i[p].uncontained ? 2 : 1,
              int'(arr_err_i[p].src), 1);
        end
      end
      if (hw_err_ack_i && hw_pend) begin
        hw_fig.push_back(int'(cycle - hw_first));
        hw_fig_src.push_back(hw_src);
        $display("hw-exception latency: source %0d, %0d cycles from the first detection to the %s",
                 hw_src, cycle - hw_first,
                 $sformatf("trap (%0d from the last)%s", cycle - hw_last,
                           hw_blocked ? ", ROB head at the detection: a waiting device load" : ""));
        hw_pend = 1'b0;
      end
      for (int p = 0; p < int'(NumPorts); p++) begin
        if (arr_err_i[p].err.valid && arr_err_i[p].err.uncorrectable && arr_err_i[p].trap) begin
          if (!hw_pend) begin
            hw_pend    = 1'b1;
            hw_first   = cycle - 1;
            hw_src     = int'(arr_err_i[p].src);
            hw_blocked = head_blocked_i;
          end
          hw_last = cycle - 1;
        end
      end
      // A halted core takes no trap: a detection still unanswered at the halt is reported then
      // (the test may end at the safe-state grant, whose report comes first otherwise).
      if (core_halt_i && hw_pend && !hw_halt_seen && $test$plusargs("hw_exc_bound")) begin
        hw_halt_seen = 1'b1;
        $display("tb: hardware-error exception not taken in the %0d cycles from the %s",
                 cycle - hw_first,
                 $sformatf("detection of source %0d to the safe-state halt (bound %0d)", hw_src,
                           MaxCycles));
      end
      if (bus_timeout_i) add(1, int'(SrcBusTimeout), 1);
      if (wb_err_i) add(1, int'(SrcBusWrErr), 1);
      if (wdt_expired_i) add(2, int'(SrcWatchdog), 0);
      // An event still pending after the bound has missed it.
      for (int l = 0; l < 3; l++) begin
        if (pend[l].size() != 0 && cycle - pend[l][0].det > 64'(MaxCycles) + 1) begin
          num_errors++;
          $display("tb: fault output %0d not raised %0d cycles after the detection of %s %0d", l,
                   MaxCycles, "source", pend[l][0].src);
          void'(pend[l].pop_front());
        end
      end
      fault_q <= fault_i;
    end
  end

  function automatic int unsigned final_check();
    $display("fault latency: %0d measured (worst %0d cycles, %0d with the head blocked), %0d %s",
             num_measured, worst, num_blocked, num_masked, "events with the output already high");
    if ($test$plusargs("fault_latency_blocked") && num_blocked == 0) begin
      num_errors++;
      $display("tb: +fault_latency_blocked given, but %0d of the %0d measured events came %s",
               num_blocked, num_measured, "with the head blocked");
    end
    if ($test$plusargs("hw_exc_bound")) begin
      if (hw_fig.size() == 0 && !hw_pend) begin
        num_errors++;
        $display("tb: +hw_exc_bound given, but no hardware-error trap followed a detection");
      end
      foreach (hw_fig[i]) begin
        if (hw_fig[i] > MaxCycles) begin
          num_errors++;
          $display("tb: hardware-error exception taken %0d cycles after the detection of %s",
                   hw_fig[i], $sformatf("source %0d (bound %0d)", hw_fig_src[i], MaxCycles));
        end
      end
      // A detection that no hardware-error trap answered by the end of the test.
      if (hw_pend) begin
        num_errors++;
      end
      if (hw_pend && !hw_halt_seen) begin
        $display("tb: hardware-error exception not taken in the %0d cycles after the %s",
                 cycle - hw_first, $sformatf("detection of source %0d (bound %0d)", hw_src,
                                             MaxCycles));
      end
    end
    return num_errors;
  endfunction
endmodule : elm_tb_fault_latency
