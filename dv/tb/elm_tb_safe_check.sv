// elm_tb_safe_check: checks of the fatal fault output and of the safe-state grant at the core's
// ports, from doc/integration.rst ("Fault reporting and safe state").
//
// Function: fault_fatal_o is watched at every change: once high it must stay high until an
//   acknowledge rises (no gap, also across a stopped core clock); a rise while the testbench
//   holds the core clock stopped is counted (+fatal_in_stop makes it required). While
//   safe_state_grant_o is high, the AXI IDs open at the master port (counted by the protocol
//   checker from AR/R and AW/B) must be exactly the expected set: the IDs of the transactions
//   whose response the AXI model dropped and has not given yet (timed-out or abandoned
//   transactions), or none at all with +safe_open=none. The first grant's sets are printed.
// Latency: passive; the grant check runs at every rising core-clock edge.
module elm_tb_safe_check (
    input logic        clk_i,              // core clock
    input logic        rst_ni,             // core reset, active low
    input logic        fault_fatal_i,      // the core's fault_fatal_o
    input logic        fault_fatal_ack_i,  // its acknowledge (safety-manager model)
    input logic        clk_stopped_i,      // the testbench holds the core clock stopped
    input logic        grant_i,            // the core's safe_state_grant_o
    input logic [15:0] port_open_ids_i,    // AXI IDs open at the master port
    input logic [15:0] expect_open_ids_i   // IDs whose response the AXI model still owes
);
  int unsigned num_errors = 0;
  int unsigned grant_cycles = 0;  // grant cycles checked
  bit          fatal_in_stop = 1'b0;  // fault_fatal_o rose while the core clock was stopped
  bit          need_fatal_in_stop = 1'b0;
  bit          open_none = 1'b0;
  bit          owed = 1'b0;  // the output is high and not yet acknowledged
  bit          acked = 1'b0;  // an acknowledge rose since the output rose
  longint      rise_time = 0;
  bit          grant_seen = 1'b0;

  initial begin
    string v;
    need_fatal_in_stop = $test$plusargs("fatal_in_stop");
    if ($value$plusargs("safe_open=%s", v)) begin
      if (v == "none") open_none = 1'b1;
      else if (v != "dropped") $fatal(1, "elm_tb_safe_check: +safe_open=%s: none or dropped", v);
    end
  end

  function automatic void error(string msg);
    num_errors++;
    if (num_errors <= 4) $display("tb: %s", msg);
  endfunction

  always @(posedge fault_fatal_ack_i) acked = 1'b1;

  always @(fault_fatal_i) begin
    if (rst_ni === 1'b1) begin
      if (fault_fatal_i === 1'b1) begin
        if (!owed) begin
          rise_time = $time;
          acked     = 1'b0;
        end
        owed = 1'b1;
        if (clk_stopped_i) begin
          if (!fatal_in_stop)
            $display("safety check: fault_fatal_o rose with the core clock stopped");
          fatal_in_stop = 1'b1;
        end
      end else if (owed) begin
        owed = 1'b0;
        if (!acked) begin
          error($sformatf(
                "fault_fatal_o fell %0d ps after it rose, before its acknowledge%s",
                $time - rise_time,
                clk_stopped_i ? " (core clock stopped)" : ""
                ));
        end
      end
    end
  end

  function automatic string ids(logic [15:0] m);
    string s = "";
    for (int i = 0; i < 16; i++) if (m[i]) s = {s, (s == "") ? "" : " ", $sformatf("%0d", i)};
    return (s == "") ? "none" : s;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && grant_i) begin
      automatic logic [15:0] expect_ids = open_none ? 16'h0 : expect_open_ids_i;
      grant_cycles++;
      if (!grant_seen) begin
        grant_seen = 1'b1;
        $display("safety check: safe state granted with AXI IDs open at the ports: %s (%s: %s)",
                 ids(port_open_ids_i), open_none ? "required" : "dropped and not answered", ids(
                 expect_ids));
      end
      if (port_open_ids_i !== expect_ids) begin
        error($sformatf(
              "safe state granted with AXI IDs %s open at the ports, expected %s",
              ids(
                  port_open_ids_i
              ),
              ids(
                  expect_ids
              )
              ));
      end
    end
  end

  // End of test: the required rise with the core clock stopped happened.
  function automatic int unsigned final_check();
    if (need_fatal_in_stop && !fatal_in_stop) begin
      error(
          "+fatal_in_stop given, but fault_fatal_o did not rise while the core clock was stopped");
    end
    return num_errors;
  endfunction
endmodule : elm_tb_safe_check
