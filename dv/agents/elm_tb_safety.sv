// elm_tb_safety: safety-manager model.
//
// Function: acknowledges each fault output (corrected, uncorrected, fatal) AckDelay cycles
//   after it rises, holding the acknowledge until the output falls, and counts the faults.
//   Requests the safe state at the cycle given by +safe_state_at=<cycle> (never by default) and
//   checks that, while safe_state_grant_i is high, no AXI transaction is open (open_i).
// Latency: acknowledge AckDelay cycles after the fault output.
module elm_tb_safety #(
    parameter int unsigned AckDelay = 4  // cycles from fault to acknowledge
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
    input  int unsigned open_i                    // open AXI transactions
);
  int unsigned num_corrected = 0;
  int unsigned num_uncorrected = 0;
  int unsigned num_fatal = 0;
  int unsigned num_errors = 0;
  longint unsigned cycle = 0;
  longint unsigned safe_at = '1;
  int unsigned cnt_c;
  int unsigned cnt_u;
  int unsigned cnt_f;

  initial begin
    if (!$value$plusargs("safe_state_at=%d", safe_at)) safe_at = '1;
  end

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
      fault_corrected_ack_o <= fault_corrected_i && cnt_c >= AckDelay;
      fault_uncorrected_ack_o <= fault_uncorrected_i && cnt_u >= AckDelay;
      fault_fatal_ack_o <= fault_fatal_i && cnt_f >= AckDelay;
      if (cycle >= safe_at) safe_state_req_o <= 1'b1;
      if (safe_state_grant_i && open_i != 0) begin
        num_errors++;
        $display("SAFETY: safe state granted with %0d AXI transactions open", open_i);
      end
    end
  end
endmodule : elm_tb_safety
