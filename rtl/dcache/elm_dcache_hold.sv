// elm_dcache_hold: snoop holds of the L1 data cache: the AMO read-write window of the LSU's head
// sequencer and the walker port's A/D-update lock, each taken with a grant that the open snoop
// respects.
//
// Function: a hold is granted only while no snoop is open (accepted and not yet answered). The
//   AMO window is a level request: granted, it stays open while the request stays high and
//   closes in the cycle the request falls. The walker port takes its lock only in a cycle with
//   lock_gnt_o and reports it held on lock_valid_i. While a hold is active, the open snoop waits
//   before its tag read (held_o) and the snoop freeze of writes and allocations on its line is
//   lifted, so the hold's own read and write are performed: the snoop's ordering point comes
//   after the hold ends. A snoop accepted in the grant cycle is open one cycle later and waits.
// Latency: grants and held_o combinational from registers; the window register follows the
//   grant by one cycle.
// Handshakes: amo_window_i/amo_window_gnt_o request/grant levels (the read pass is sent only
//   with the grant); lock_gnt_o a same-cycle permission for the walker port's lock register.
module elm_dcache_hold (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic clk_i,             // clock
    input  logic rst_ni,            // asynchronous reset, active low
    // ---- Snoop ----------------------------------------------------------------------------------
    input  logic snp_open_i,        // a snoop is open (registered state)
    input  logic snp_waiting_i,     // ... and waits before its tag read (SnpWait)
    output logic held_o,            // a hold is active: the open snoop waits, no freeze
    // ---- AMO window (LSU head sequencer) --------------------------------------------------------
    input  logic amo_window_i,      // an AMO asks for its read-write window
    output logic amo_window_gnt_o,  // the window is open
    // ---- A/D-update lock (walker port) ---------------------------------------------------------
    output logic ptw_lock_gnt_o,    // the lock may be taken in this cycle
    input  logic ptw_lock_valid_i   // the lock is held (until its write has left DC3)
);

  logic win_q;

  // The window wins the cycle in which a snoop is accepted (the snoop is open from the next
  // cycle and waits); it waits for a snoop that is already open.
  assign amo_window_gnt_o = amo_window_i && (win_q || !snp_open_i);
  assign ptw_lock_gnt_o   = !snp_open_i;
  assign held_o           = amo_window_gnt_o || ptw_lock_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : win_reg
    if (!rst_ni) win_q <= 1'b0;
    else win_q <= amo_window_gnt_o;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // A hold is active only with no snoop past its wait: the snoop's ordering point never falls
  // inside a read-modify-write.
  a_held_snoop_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_o && snp_open_i |-> snp_waiting_i)
  else $error("elm_dcache_hold: a snoop acts while a hold is active");
  a_lock_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptw_lock_valid_i && !$past(
      ptw_lock_valid_i
  ) |-> $past(
      ptw_lock_gnt_o
  ))
  else $error("elm_dcache_hold: lock taken without the grant");
  a_window_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    win_q && amo_window_i |-> amo_window_gnt_o)
  else $error("elm_dcache_hold: an open window closed under its request");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {amo_window_i, ptw_lock_valid_i, held_o}
  ))
  else $error("elm_dcache_hold: unknown hold request or state");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_hold
