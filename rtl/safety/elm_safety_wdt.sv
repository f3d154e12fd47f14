// elm_safety_wdt: commit watchdog on the safety reference clock.
//
// Function: the core domain counts cycles with a retirement (8 bits) and sends the count to the
//   reference domain through elm_gray_sync; the pause level (WFI or halt) crosses through
//   elm_sync and the timeout value through elm_handshake_sync after every write. In the
//   reference domain a counter of cycles without progress (the synchronized count unchanged) is
//   cleared by progress, pause or a zero timeout; when it reaches the timeout the watchdog
//   raises one pulse, which crosses to the core domain through elm_pulse_sync, and holds until
//   progress, pause or disable re-arms it. The core domain counts the cycles in which a
//   watchdog event set its fatal flop (recorded_i) and returns that count (elm_gray_sync); an
//   expiry not recorded within CoreLossCycles reference cycles (core clock stopped) sets
//   fatal_ref_o, a reference-clock flop, which clears only once every expiry is recorded.
// Latency: retirement to reference domain 1 core + 2 reference cycles; expiry to expired_o
//   1 reference + 3 core cycles; to fatal_ref_o CoreLossCycles + 1 reference cycles when not
//   recorded; record to fatal_ref_o low 2 to 3 reference cycles.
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
    input logic recorded_i,  // a watchdog event sets the core-domain fatal flop at this edge
    // ---- Reference domain ---------------------------------------------------------------------
    input logic clk_ref_i,  // safety reference clock
    input logic rst_ref_ni,  // reference reset, active low, asynchronous
    output logic fatal_ref_o  // expiry not recorded by the core domain (clk_ref_i flop)
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RetireCntWidth = 8;  // heartbeat counter (see the crossing limits)
  // Reference cycles within which the core domain records an expiry: 1 reference + 3 core
  // cycles there, at most MaxErrPorts + 5 core cycles to the record, 3 reference cycles back:
  // 4 reference + 19 core cycles, 99 reference cycles with the slowest core clock the crossings
  // are specified for (a fifth of the reference clock); 112 leaves a margin.
  localparam int unsigned CoreLossCycles = 112;
  localparam int unsigned LossCntWidth = 7;
  // Expiries and records in flight: at most two (doc/units/safety.rst), so 3 bits never wrap.
  localparam int unsigned RecCntWidth = 3;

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

  logic [   RecCntWidth-1:0] rec_cnt_q;  // watchdog events that set the core fatal flop
  logic [   RecCntWidth-1:0] rec_cnt_d;

  assign retire_cnt_d = retire_cnt_q + RetireCntWidth'(retire_i);
  assign rec_cnt_d    = rec_cnt_q + RecCntWidth'(recorded_i);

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
      rec_cnt_q    <= '0;
      pause_q      <= 1'b0;
      send_pend_q  <= 1'b0;
    end else begin
      retire_cnt_q <= retire_cnt_d;
      rec_cnt_q    <= rec_cnt_d;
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
  logic [   RecCntWidth-1:0] rec_cnt_ref;  // records of the core domain, synchronized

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

  // The record count's next value enters the Gray register, which therefore steps at the edge
  // at which the core-domain fatal flop sets: a step seen here means that flop holds the fault.
  elm_gray_sync #(
      .Width(RecCntWidth)
  ) u_record_sync (
      .clk_src_i (clk_i),
      .rst_src_ni(rst_ni),
      .bin_i     (rec_cnt_d),
      .clk_dst_i (clk_ref_i),
      .rst_dst_ni(rst_wdt_ref_n),
      .bin_o     (rec_cnt_ref)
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
  // Reference domain: expiry not recorded by the core domain (stopped core clock)
  // ---------------------------------------------------------------------------------------------
  // An expiry is outstanding until the core domain's record count has caught up with the expiry
  // count. While one is outstanding the loss counter runs; at CoreLossCycles the fatal flop
  // sets, so the fault output rises without any core-clock edge. The flop clears only when no
  // expiry is outstanding, i.e. after the core-domain fatal flop has taken the watchdog's
  // fault: the output has no gap. With a running core clock the record always comes first.
  logic [ RecCntWidth-1:0] fire_cnt_q;  // expiries since reset
  logic [ RecCntWidth-1:0] fire_cnt_d;
  logic                    outstanding;
  logic [LossCntWidth-1:0] loss_cnt_q;
  logic [LossCntWidth-1:0] loss_cnt_d;
  logic                    fatal_ref_q;
  logic                    fatal_ref_d;

  assign fire_cnt_d  = fire_cnt_q + RecCntWidth'(fire_ref);
  assign outstanding = (fire_cnt_q != rec_cnt_ref);

  always_comb begin : loss_next
    loss_cnt_d  = loss_cnt_q;
    fatal_ref_d = fatal_ref_q;
    if (!outstanding) begin
      loss_cnt_d  = '0;
      fatal_ref_d = 1'b0;
    end else if (loss_cnt_q == LossCntWidth'(CoreLossCycles)) begin
      fatal_ref_d = 1'b1;
    end else begin
      loss_cnt_d = loss_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_ref_i or negedge rst_wdt_ref_n) begin : loss_regs
    if (!rst_wdt_ref_n) begin
      fire_cnt_q  <= '0;
      loss_cnt_q  <= '0;
      fatal_ref_q <= 1'b0;
    end else begin
      fire_cnt_q  <= fire_cnt_d;
      loss_cnt_q  <= loss_cnt_d;
      fatal_ref_q <= fatal_ref_d;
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
  // Every expiry gives one record: the core domain never records more than it was sent, and at
  // most two expiries are outstanding (the count width).
  a_outstanding_bound :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n)
    RecCntWidth'(fire_cnt_q - rec_cnt_ref) <= RecCntWidth'(2))
  else $error("elm_safety_wdt: more records than expiries, or more than two outstanding");
  // The reference flop is released only by a record, never while an expiry is outstanding.
  a_ref_release :
  assert property (@(posedge clk_ref_i) disable iff (!rst_wdt_ref_n)
    (fatal_ref_q && !fatal_ref_d) |-> !outstanding)
  else $error("elm_safety_wdt: reference fatal flop released before the record");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_safety_wdt
