// elm_safety_wdt: commit watchdog on the safety reference clock.
//
// Function: the core domain counts cycles with a retirement (8 bits) and sends the count to the
//   reference domain through elm_gray_sync; the pause level (WFI or halt) crosses through
//   elm_sync and the timeout value through elm_handshake_sync after every write. In the
//   reference domain a counter of cycles without progress (the synchronized count unchanged) is
//   cleared by progress, pause or a zero timeout; when it reaches the timeout the watchdog
//   raises one pulse, which returns to the core domain through elm_pulse_sync, and holds until
//   progress, pause or disable re-arms it. The core domain returns each expiry it received
//   (elm_pulse_sync); an expiry not returned within CoreLossCycles reference cycles (core clock
//   stopped) sets fatal_ref_o, a reference-clock flop, until the return arrives or reset.
// Latency: retirement to reference domain 1 core + 2 reference cycles; expiry to expired_o
//   1 reference + 3 core cycles; to fatal_ref_o CoreLossCycles + 1 reference cycles when the
//   core clock is stopped; a timeout write reaches the reference domain after about 1 core +
//   3 reference cycles.
// Handshakes: timeout_we_i is a one-cycle strobe in the cycle before timeout_i takes the new
//   value; expired_o is a one-cycle event. The reference side is reset by rst_ref_ni and also by
//   the core reset (synchronized to clk_ref_i), so a reset of the core alone never expires it.
module elm_safety_wdt
  import elm_safety_pkg::*;
(
    // ---- Core domain --------------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low, asynchronous
    input logic retire_i,  // at least one instruction retired this cycle
    input logic pause_i,  // core in WFI or halted: no retirement expected
    input logic [WdtWidth-1:0] timeout_i,  // timeout in reference cycles, 0 = off (a flop)
    input logic timeout_we_i,  // timeout_i changes at the next edge
    output logic expired_o,  // one-cycle event: the watchdog expired
    // ---- Reference domain ---------------------------------------------------------------------
    input logic clk_ref_i,  // safety reference clock
    input logic rst_ref_ni,  // reference reset, active low, asynchronous
    output logic fatal_ref_o  // expiry not taken by the core domain (clk_ref_i flop)
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RetireCntWidth = 8;  // heartbeat counter (see the crossing limits)
  // Reference cycles within which the core domain returns an expiry: 1 reference + 3 core cycles
  // there, 1 core + 3 reference cycles back, 24 reference cycles with the slowest core clock the
  // crossings are specified for (a fifth of the reference clock); 32 leaves a margin.
  localparam int unsigned CoreLossCycles = 32;
  localparam int unsigned LossCntWidth = 6;

  // ---------------------------------------------------------------------------------------------
  // Reference-side reset: the reference reset or the core reset, released on clk_ref_i
  // ---------------------------------------------------------------------------------------------
  logic rst_ref_any_n;  // either reset asserted (asynchronous)
  logic rst_wdt_ref_n;  // reset of every reference-domain flop of the watchdog

  assign rst_ref_any_n = rst_ni & rst_ref_ni;

  elm_rst_sync u_ref_rst_sync (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_any_n),
      .rst_no(rst_wdt_ref_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Core domain: heartbeat, pause and the timeout value
  // ---------------------------------------------------------------------------------------------
  logic [RetireCntWidth-1:0] retire_cnt_q;
  logic [RetireCntWidth-1:0] retire_cnt_d;
  logic                      pause_q;
  logic                      send_pend_q;
  logic                      send_pend_d;
  logic                      send_ready;
  logic                      send_valid;

  assign retire_cnt_d = retire_cnt_q + RetireCntWidth'(retire_i);

  // The value is offered only while the crossing is ready, so it is taken in the cycle it is
  // offered and never changes while pending; a write during a transfer is sent again after it.
  assign send_valid   = send_pend_q && send_ready;

  always_comb begin : send_next
    send_pend_d = send_pend_q;
    if (timeout_we_i) begin
      send_pend_d = 1'b1;
    end else if (send_valid) begin
      send_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : core_regs
    if (!rst_ni) begin
      retire_cnt_q <= '0;
      pause_q      <= 1'b0;
      send_pend_q  <= 1'b0;
    end else begin
      retire_cnt_q <= retire_cnt_d;
      pause_q      <= pause_i;
      send_pend_q  <= send_pend_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Crossings (common cells only)
  // ---------------------------------------------------------------------------------------------
  logic [RetireCntWidth-1:0] retire_cnt_ref;
  logic                      pause_ref;
  logic                      limit_valid_ref;
  logic [      WdtWidth-1:0] limit_ref;
  logic                      fire_ref;
  logic                      taken_ref;  // the core domain received an expiry

  elm_gray_sync #(
      .Width(RetireCntWidth)
  ) u_retire_sync (
      .clk_src_i (clk_i),
      .rst_src_ni(rst_ni),
      .bin_i     (retire_cnt_q),
      .clk_dst_i (clk_ref_i),
      .rst_dst_ni(rst_wdt_ref_n),
      .bin_o     (retire_cnt_ref)
  );

  elm_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_pause_sync (
      .clk_i (clk_ref_i),
      .rst_ni(rst_wdt_ref_n),
      .d_i   (pause_q),
      .q_o   (pause_ref)
  );

  elm_handshake_sync #(
      .T(logic [WdtWidth-1:0])
  ) u_limit_sync (
      .clk_src_i  (clk_i),
      .rst_src_ni (rst_ni),
      .src_valid_i(send_valid),
      .src_ready_o(send_ready),
      .src_data_i (timeout_i),
      .clk_dst_i  (clk_ref_i),
      .rst_dst_ni (rst_wdt_ref_n),
      .dst_valid_o(limit_valid_ref),
      .dst_data_o (limit_ref)
  );

  elm_pulse_sync u_expired_sync (
      .clk_src_i (clk_ref_i),
      .rst_src_ni(rst_wdt_ref_n),
      .pulse_i   (fire_ref),
      .clk_dst_i (clk_i),
      .rst_dst_ni(rst_ni),
      .pulse_o   (expired_o)
  );

  // The core domain returns every expiry it received.
  elm_pulse_sync u_taken_sync (
      .clk_src_i (clk_i),
      .rst_src_ni(rst_ni),
      .pulse_i   (expired_o),
      .clk_dst_i (clk_ref_i),
      .rst_dst_ni(rst_wdt_ref_n),
      .pulse_o   (taken_ref)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference domain: the watchdog counter
  // ---------------------------------------------------------------------------------------------
  logic [RetireCntWidth-1:0] seen_cnt_q;
  logic                      limit_known_q;  // a timeout value has arrived since reset
  logic                      enabled;
  logic                      progress;
  logic [      WdtWidth-1:0] count_q;
  logic [      WdtWidth-1:0] count_d;
  logic                      fired_q;
  logic                      fired_d;

  assign enabled  = limit_known_q && (limit_ref != '0);
  assign progress = (retire_cnt_ref != seen_cnt_q);

  always_comb begin : count_next
    count_d  = count_q;
    fired_d  = fired_q;
    fire_ref = 1'b0;
    if (!enabled || pause_ref || progress) begin
      count_d = '0;
      fired_d = 1'b0;
    end else if (!fired_q) begin
      if (count_q >= limit_ref) begin
        fire_ref = 1'b1;
        fired_d  = 1'b1;
      end else begin
        count_d = count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_ref_i or negedge rst_wdt_ref_n) begin : ref_regs
    if (!rst_wdt_ref_n) begin
      seen_cnt_q    <= '0;
      limit_known_q <= 1'b0;
      count_q       <= '0;
      fired_q       <= 1'b0;
    end else begin
      seen_cnt_q <= retire_cnt_ref;
      if (limit_valid_ref) begin
        limit_known_q <= 1'b1;
      end
      count_q <= count_d;
      fired_q <= fired_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference domain: expiry not taken by the core domain (stopped core clock)
  // ---------------------------------------------------------------------------------------------
  // After each expiry the counter runs until the core domain returns it; at CoreLossCycles the
  // fatal flop sets. The fault output therefore rises without any core-clock edge, and with a
  // running core clock the return always comes first, so the output is then the core-domain
  // record's alone.
  logic                    wait_taken_q;
  logic                    wait_taken_d;
  logic [LossCntWidth-1:0] loss_cnt_q;
  logic [LossCntWidth-1:0] loss_cnt_d;
  logic                    fatal_ref_q;
  logic                    fatal_ref_d;

  always_comb begin : loss_next
    wait_taken_d = wait_taken_q;
    loss_cnt_d   = loss_cnt_q;
    fatal_ref_d  = fatal_ref_q;
    if (taken_ref) begin
      wait_taken_d = 1'b0;
      fatal_ref_d  = 1'b0;
    end else if (fire_ref) begin
      wait_taken_d = 1'b1;
      loss_cnt_d   = '0;
    end else if (wait_taken_q) begin
      if (loss_cnt_q == LossCntWidth'(CoreLossCycles)) begin
        fatal_ref_d = 1'b1;
      end else begin
        loss_cnt_d = loss_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_ref_i or negedge rst_wdt_ref_n) begin : loss_regs
    if (!rst_wdt_ref_n) begin
      wait_taken_q <= 1'b0;
      loss_cnt_q   <= '0;
      fatal_ref_q  <= 1'b0;
    end else begin
      wait_taken_q <= wait_taken_d;
      loss_cnt_q   <= loss_cnt_d;
      fatal_ref_q  <= fatal_ref_d;
    end
  end

  assign fatal_ref_o = fatal_ref_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_send_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_valid |-> send_ready)
  else $error("elm_safety_wdt: timeout offered to a busy crossing");
  a_fire_enabled :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n)
    fire_ref |-> (enabled && !pause_ref && !progress))
  else $error("elm_safety_wdt: fired while disabled, paused or progressing");
  a_fire_spacing :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n)
    fire_ref |=> !fire_ref [* (WdtMinTimeout)])
  else $error("elm_safety_wdt: expiry pulses closer than the minimum timeout");
  a_limit_known :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n) limit_known_q |-> !$isunknown(
      limit_ref
  ))
  else $error("elm_safety_wdt: timeout value unknown after its transfer");
  a_loss_bound :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n)
    loss_cnt_q <= LossCntWidth'(CoreLossCycles))
  else $error("elm_safety_wdt: loss counter beyond its bound");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_safety_wdt
