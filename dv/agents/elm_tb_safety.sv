// elm_tb_safety: safety-manager model.
//
// Function: acknowledges each fault output (corrected, uncorrected, fatal) AckDelay cycles
//   after it rises (+safety_ack_delay=N replaces AckDelay, so that a program can read the
//   output in msafestat), holding the acknowledge until the output falls, and counts the faults.
//   Requests the safe state at the cycle given by +safe_state_at=<cycle> (never by default; held
//   to the end), or at random with +safe_state_random=N: each request comes 1000 to N cycles
//   after the previous release (seed +axi_seed), is held until granted and then for 1 to 200
//   more cycles, and is released. Checks that, while safe_state_grant_i is high, no AXI
//   transaction is open (open_i) and no instruction retires (retire_i), and that every random
//   request is granted within GrantLimit cycles.
// Latency: acknowledge AckDelay cycles after the fault output.
module elm_tb_safety #(
    parameter int unsigned AckDelay   = 4,    // cycles from fault to acknowledge
    parameter int unsigned GrantLimit = 5000  // cycles from a random request to its grant
) (
    input  logic        clk_i,                    // core clock
    input  logic        rst_ni,                   // reset, active low
    input  logic        fault_corrected_i,        // corrected fault
    output logic        fault_corrected_ack_o,    // its acknowledge
    input  logic        fault_uncorrected_i,      // uncorrected fault
    output logic        fault_uncorrected_ack_o,  // its acknowledge
    input  logic        fault_fatal_i,            // fatal fault
    output logic        fault_fatal_ack_o,        // its acknowledge
    output logic        safe_state_req_o,         // safe-state request
    input  logic        safe_state_grant_i,       // safe-state grant
    input  int unsigned open_i,                   // open AXI transactions
    input  logic        retire_i                  // a trace slot is valid (retirement or trap)
);
  import elm_tb_pkg::*;

  int unsigned num_corrected = 0;
  int unsigned num_uncorrected = 0;
  int unsigned num_fatal = 0;
  int unsigned num_errors = 0;
  longint unsigned cycle = 0;
  longint unsigned safe_at = '1;
  int unsigned cnt_c;
  int unsigned cnt_u;
  int unsigned cnt_f;
  int unsigned random_max = 0;
  elm_tb_rng rng;
  longint unsigned next_req = '1;  // cycle of the next random request
  longint unsigned req_since = 0;  // cycle the current random request rose
  int unsigned hold_left = 0;  // cycles the request stays high after the grant
  int unsigned num_requests = 0;
  int unsigned num_grants = 0;
  bit grant_seen = 1'b0;
  int unsigned ack_delay = AckDelay;

  initial begin
    automatic longint unsigned seed = 1;
    if (!$value$plusargs("safe_state_at=%d", safe_at)) safe_at = '1;
    void'($value$plusargs("safety_ack_delay=%d", ack_delay));
    void'($value$plusargs("axi_seed=%d", seed));
    rng = new(seed ^ 64'h5afe);
    if ($value$plusargs("safe_state_random=%d", random_max)) begin
      if (random_max < 1000) random_max = 1000;
      next_req = 64'(rng.range(1000, random_max));
    end
  end

  // Random requests: rise at next_req, fall hold_left cycles after the grant.
  function automatic void random_request();
    if (!safe_state_req_o) begin
      if (cycle >= next_req) begin
        safe_state_req_o <= 1'b1;
        req_since  = cycle;
        grant_seen = 1'b0;
        num_requests++;
      end
    end else if (!grant_seen) begin
      if (safe_state_grant_i) begin
        grant_seen = 1'b1;
        num_grants++;
        hold_left = rng.range(1, 200);
      end else if (cycle - req_since > 64'(GrantLimit)) begin
        num_errors++;
        req_since = cycle;  // reported once per limit
        $display("SAFETY: safe state requested in cycle %0d, not granted after %0d cycles",
                 cycle - 64'(GrantLimit) - 1, GrantLimit);
      end
    end else if (hold_left != 0) begin
      hold_left--;
    end else begin
      safe_state_req_o <= 1'b0;
      next_req = cycle + 64'(rng.range(1000, random_max));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_corrected_ack_o <= 1'b0;
      fault_uncorrected_ack_o <= 1'b0;
      fault_fatal_ack_o <= 1'b0;
      safe_state_req_o <= 1'b0;
      cnt_c <= 0;
      cnt_u <= 0;
      cnt_f <= 0;
    end else begin
      cycle++;
      cnt_c <= fault_corrected_i ? cnt_c + 1 : 0;
      cnt_u <= fault_uncorrected_i ? cnt_u + 1 : 0;
      cnt_f <= fault_fatal_i ? cnt_f + 1 : 0;
      if (fault_corrected_i && cnt_c == 0) num_corrected++;
      if (fault_uncorrected_i && cnt_u == 0) num_uncorrected++;
      if (fault_fatal_i && cnt_f == 0) num_fatal++;
      fault_corrected_ack_o <= fault_corrected_i && cnt_c >= ack_delay;
      fault_uncorrected_ack_o <= fault_uncorrected_i && cnt_u >= ack_delay;
      // The fatal acknowledge falls for one cycle every 64 cycles while the output stays high:
      // an acknowledge edge sampled before the watchdog's record (a fault raised with the core
      // clock stopped) does not clear it (doc/integration.rst), so the manager acknowledges
      // again.
      fault_fatal_ack_o <= fault_fatal_i && cnt_f >= ack_delay && ((cnt_f - ack_delay) % 64) != 63;
      if (cycle >= safe_at) safe_state_req_o <= 1'b1;
      else if (random_max != 0) random_request();
      if (safe_state_grant_i && open_i != 0) begin
        num_errors++;
        $display("SAFETY: safe state granted with %0d AXI transactions open", open_i);
      end
      if (safe_state_grant_i && retire_i) begin
        num_errors++;
        $display("SAFETY: an instruction retired in cycle %0d while the safe state is granted",
                 cycle);
      end
    end
  end
endmodule : elm_tb_safety
