// elm_safety: safety unit: error records, fault outputs, injection, watchdog, safe state.
//
// Function: normalizes the array error events, bus timeouts, write-back bus errors and the
//   watchdog into severity-tagged events for the eight sticky records (elm_safety_records);
//   holds the fault outputs until their acknowledge edge; requests a precise hardware-error
//   exception from commit for uncorrectable errors with no trapping instruction; serves the
//   custom CSRs 0x7C0-0x7CA (elm_safety_csr), which program injection, the bus response timeout
//   and the watchdog (elm_safety_wdt, reference clock); sequences the safe state (halt and
//   quiesce, wait for the bus interface to be idle, grant).
// Latency: event in cycle d: hw_err_req_o in d + 1 (a register read's: once its reader is under
//   no unresolved branch); record written and fault output high in d + 3 (up to d + 2 + NumSrc
//   with every source waiting). Safe state: halt and quiesce one cycle after the request, grant
//   two cycles after bus_idle_i rises in the quiesce state.
// Handshakes: fault outputs are levels cleared by the rising edge of their acknowledge;
//   hw_err_req_o is held until hw_err_ack_i (a register read's ends when flush_i or a
//   mispredict squashes its reader); safe_state_grant_o is held while requested.
//   csr_view_o shows every CSR's value from registers. Specified in doc/units/safety.rst.
module elm_safety
  import elm_safety_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned NumErrPorts = 2,  // array error event ports, 1..MaxErrPorts
    parameter type csr_req_t = elm_pkg::csr_req_t  // CSR access from the CSR file
) (
    // ---- Clocks and resets --------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // core reset, active low, asynchronous
    input logic clk_ref_i,  // safety reference clock (watchdog)
    input logic rst_ref_ni,  // reference reset, active low, asynchronous
    // ---- CSR access (forwarded by the CSR file) -----------------------------------------------
    input csr_req_t csr_req_i,  // access in 0x7C0-0x7FF
    output safety_csr_t csr_view_o,  // value of each CSR, selected by the CSR file
    // ---- Error events -------------------------------------------------------------------------
    input err_event_t [NumErrPorts-1:0] arr_err_i,  // protected-array check results
    input elm_pkg::br_mask_t [NumErrPorts-1:0] err_br_mask_i,  // register read's reader mask
    input elm_biu_pkg::biu_timeout_t bus_timeout_i,  // bus response timeout event
    input logic wb_err_i,  // SLVERR/DECERR on a write-back (one-cycle event)
    input logic [elm_pkg::PAddrWidth-1:0] wb_err_addr_i,  // its line address, 0 if unknown
    // ---- Bus interface ------------------------------------------------------------------------
    output logic [BusTimeoutWidth-1:0] bus_timeout_o,  // response timeout, 0 = timers off
    output logic bus_quiesce_o,  // grant no new AR or AW
    input logic bus_idle_i,  // no transaction open, nothing held
    // ---- Fault injection ----------------------------------------------------------------------
    output inj_req_t [NumInjArrays-1:0] inj_o,  // injection request per array ID
    input logic [NumInjArrays-1:0] inj_fire_i,  // the array wrote the corrupted word
    output rf_inj_req_t [NumRfInj-1:0] rf_inj_o,  // register-file injection, 0 int, 1 FP
    input logic [NumRfInj-1:0] rf_inj_fire_i,  // the file wrote the corrupted register
    // ---- Commit -------------------------------------------------------------------------------
    input logic retire_i,  // at least one instruction retired this cycle
    input logic wfi_i,  // commit waits in WFI
    output hw_err_req_t hw_err_req_o,  // take ExcHardwareError before the head instruction
    input logic hw_err_ack_i,  // commit decided that trap (one cycle)
    input logic flush_i,  // commit flush: every micro-op in flight is squashed
    input elm_pkg::br_update_t br_update_i,  // branch resolution (from elm_exec)
    output logic core_halt_o,  // stop fetch, retirement and traps
    // ---- Fault reporting and safe state -------------------------------------------------------
    output logic fault_corrected_o,  // a corrected error was recorded (level until ack)
    input logic fault_corrected_ack_i,  // acknowledge (rising edge)
    output logic fault_uncorrected_o,  // an uncorrected, contained error was recorded
    input logic fault_uncorrected_ack_i,  // acknowledge (rising edge)
    output logic fault_fatal_o,  // a fatal error was recorded
    input logic fault_fatal_ack_i,  // acknowledge (rising edge)
    input logic safe_state_req_i,  // safety manager requests the safe state (level)
    output logic safe_state_grant_o  // core halted, bus quiesced and idle
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumSrc = NumErrPorts + 3;  // array ports, timeout, write-back, watchdog
  localparam int unsigned SrcTimeout = NumErrPorts;
  localparam int unsigned SrcWbErr = NumErrPorts + 1;
  localparam int unsigned SrcWdt = NumErrPorts + 2;
  localparam int unsigned PortIdxWidth = elm_cfg_pkg::idx_width(NumErrPorts);
  localparam int unsigned CfgError = elm_cfg_pkg::cfg_error(Cfg);

  // ---------------------------------------------------------------------------------------------
  // Event normalization
  // ---------------------------------------------------------------------------------------------
  logic        [NumSrc-1:0] ev_valid;
  safe_event_t [NumSrc-1:0] ev;
  logic                     wdt_expired;

  always_comb begin : normalize
    for (int p = 0; p < NumErrPorts; p++) begin
      ev_valid[p]    = arr_err_i[p].err.valid;
      ev[p].src      = arr_err_i[p].src;
      ev[p].addr     = arr_err_i[p].err.addr;
      ev[p].syndrome = arr_err_i[p].err.syndrome;
      if (!arr_err_i[p].err.uncorrectable) begin
        ev[p].sev = SevCorrected;
      end else if (arr_err_i[p].uncontained) begin
        ev[p].sev = SevFatal;
      end else begin
        ev[p].sev = SevUncorrected;
      end
    end
    // Bus timeout: the requester was answered with SLVERR (contained).
    ev_valid[SrcTimeout] = bus_timeout_i.valid;
    ev[SrcTimeout].sev = SevUncorrected;
    ev[SrcTimeout].src = SrcBusTimeout;
    ev[SrcTimeout].addr = elm_pkg::PAddrWidth'(bus_timeout_i.addr);
    ev[SrcTimeout].syndrome = 8'({bus_timeout_i.write, bus_timeout_i.port, bus_timeout_i.id});
    // Write-back bus error: software gets the imprecise bus-error interrupt.
    ev_valid[SrcWbErr] = wb_err_i;
    ev[SrcWbErr].sev = SevUncorrected;
    ev[SrcWbErr].src = SrcBusWrErr;
    ev[SrcWbErr].addr = wb_err_addr_i;
    ev[SrcWbErr].syndrome = '0;
    // Watchdog: fatal.
    ev_valid[SrcWdt] = wdt_expired;
    ev[SrcWdt].sev = SevFatal;
    ev[SrcWdt].src = SrcWatchdog;
    ev[SrcWdt].addr = '0;
    ev[SrcWdt].syndrome = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Records and CSRs
  // ---------------------------------------------------------------------------------------------
  err_record_t  [NumRecords-1:0] rec;
  logic                          overflow;
  logic                          merged;
  logic         [           2:0] fault_set;  // {fatal, uncorrected, corrected}
  logic         [    NumSrc-1:0] src_raise;  // the source's event is in this cycle's fault_set
  logic         [NumRecords-1:0] clr_rec;
  logic                          clr_overflow;
  logic                          clr_merged;
  logic                          clr_wdt;
  logic         [  WdtWidth-1:0] wdt_timeout;
  logic                          wdt_timeout_we;
  logic                          fatal_safe;
  safe_status_t                  status;

  elm_safety_records #(
      .NumSrc(NumSrc)
  ) u_records (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ev_valid_i    (ev_valid),
      .ev_i          (ev),
      .clr_rec_i     (clr_rec),
      .clr_overflow_i(clr_overflow),
      .clr_merged_i  (clr_merged),
      .rec_o         (rec),
      .overflow_o    (overflow),
      .merged_o      (merged),
      .fault_set_o   (fault_set),
      .src_raise_o   (src_raise)
  );

  elm_safety_csr #(
      .csr_req_t(csr_req_t)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .csr_req_i       (csr_req_i),
      .csr_view_o      (csr_view_o),
      .rec_i           (rec),
      .status_i        (status),
      .clr_rec_o       (clr_rec),
      .clr_overflow_o  (clr_overflow),
      .clr_merged_o    (clr_merged),
      .clr_wdt_o       (clr_wdt),
      .inj_o           (inj_o),
      .inj_fire_i      (inj_fire_i),
      .rf_inj_o        (rf_inj_o),
      .rf_inj_fire_i   (rf_inj_fire_i),
      .bus_timeout_o   (bus_timeout_o),
      .wdt_timeout_o   (wdt_timeout),
      .wdt_timeout_we_o(wdt_timeout_we),
      .fatal_safe_o    (fatal_safe)
  );

  // ---------------------------------------------------------------------------------------------
  // Commit watchdog
  // ---------------------------------------------------------------------------------------------
  logic halt_q;
  logic wdt_fatal_ref;  // expiry the core domain did not take (reference-clock flop)

  elm_safety_wdt u_wdt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .retire_i    (retire_i),
      .pause_i     (wfi_i || halt_q),
      .timeout_i   (wdt_timeout),
      .timeout_we_i(wdt_timeout_we),
      .expired_o   (wdt_expired),
      .recorded_i  (src_raise[SrcWdt]),
      .clk_ref_i   (clk_ref_i),
      .rst_ref_ni  (rst_ref_ni),
      .fatal_ref_o (wdt_fatal_ref)
  );

  logic wdt_flag_q;
  logic wdt_flag_d;

  assign wdt_flag_d = wdt_expired || (wdt_flag_q && !clr_wdt);

  // ---------------------------------------------------------------------------------------------
  // Fault outputs: set by an event, cleared by the rising edge of the acknowledge
  // ---------------------------------------------------------------------------------------------
  logic [2:0] fault_q;
  logic [2:0] fault_d;
  logic [2:0] ack;
  logic [2:0] ack_q;
  logic [2:0] ack_rise;

  assign ack                 = {fault_fatal_ack_i, fault_uncorrected_ack_i, fault_corrected_ack_i};
  assign ack_rise            = ack & ~ack_q;
  assign fault_d             = fault_set | (fault_q & ~ack_rise);

  assign fault_corrected_o   = fault_q[0];
  assign fault_uncorrected_o = fault_q[1];
  // The fatal output also rises from the watchdog's reference-clock flop, without a core-clock
  // edge, when the core domain does not record an expiry (core clock stopped). Both are flops;
  // the reference flop falls only after the watchdog's record has set fault_q[2], so the OR has
  // no gap before the acknowledge.
  assign fault_fatal_o       = fault_q[2] | wdt_fatal_ref;

  // ---------------------------------------------------------------------------------------------
  // Precise hardware-error request
  // ---------------------------------------------------------------------------------------------
  logic              [ NumErrPorts-1:0] trap_ev;
  logic              [ NumErrPorts-1:0] trap_uop;  // the event is a micro-op's register read
  logic              [ NumErrPorts-1:0] trap_squashed;  // ... whose reader is squashed now
  logic                                 trap_kept_any;  // an event that belongs to no micro-op
  logic                                 trap_uop_any;  // a live register read's event
  elm_pkg::br_mask_t                    trap_mask;  // the oldest such reader's branch mask
  logic              [PortIdxWidth-1:0] trap_idx;
  logic                                 trap_any;
  logic                                 hw_err_vld_q;  // a request is held
  logic                                 hw_err_vld_d;
  logic                                 hw_err_uop_q;  // the request is a micro-op's register read
  logic                                 hw_err_uop_d;
  elm_pkg::br_mask_t                    hw_err_mask_q;  // its oldest reader's unresolved branches
  elm_pkg::br_mask_t                    hw_err_mask_d;
  logic                                 hw_err_take_q;  // held, no reader branch unresolved
  logic                                 hw_err_take_d;
  logic                                 hw_err_kill;  // a mispredict squashes the oldest reader
  logic                                 hw_err_drop;  // the request's micro-op is squashed
  logic                                 hw_err_load;
  elm_pkg::xlen_t                       hw_err_tval_q;

  // A register-file event belongs to the micro-op that read the register and follows its fate.
  // Its port carries the reader's branch mask after the register-read cycle's resolution; this
  // cycle's resolution is applied here. A commit flush squashes every micro-op in flight (the
  // reader, executed again, reads the register again); a mispredict squashes the readers whose
  // mask has the branch. The issue unit registers its event (read in RF, event one cycle later)
  // and performs no register read in a flush cycle, so an event in the flush cycle comes from a
  // squashed read and sets no request, and none comes in the cycle after it. Other trapping
  // events (dirty data lost) belong to no instruction and are kept until their own trap.
  always_comb begin : trap_events
    trap_mask = '1;
    for (int p = 0; p < NumErrPorts; p++) begin
      trap_uop[p] = (arr_err_i[p].src == SrcIntPrf) || (arr_err_i[p].src == SrcFpPrf);
      trap_squashed[p] = trap_uop[p] &&
          (flush_i || elm_pkg::br_killed(err_br_mask_i[p], br_update_i));
      trap_ev[p] = arr_err_i[p].err.valid && arr_err_i[p].err.uncorrectable && arr_err_i[p].trap
                   && !trap_squashed[p];
      if (trap_ev[p] && trap_uop[p]) begin
        trap_mask &= elm_pkg::br_mask_update(err_br_mask_i[p], br_update_i);
      end
    end
    trap_kept_any = |(trap_ev & ~trap_uop);
    trap_uop_any  = |(trap_ev & trap_uop);
  end

  elm_prio_enc #(
      .N(NumErrPorts)
  ) u_trap_sel (
      .in_i   (trap_ev),
      .idx_o  (trap_idx),
      .valid_o(trap_any)
  );

  // A request waiting for commit is not replaced (the later error is recorded); an event in
  // the acknowledge cycle, or in the cycle that drops a register read's request, is a new
  // request. An event of no instruction makes a waiting register read's request one that no
  // squash ends, so that its trap is still taken.
  //
  // Several register reads: the masks of micro-ops in flight nest (an older one's unresolved
  // branches are among a younger one's), so the AND of the readers' masks is the oldest
  // reader's. A mispredict with a bit of it squashes every reader; with every bit resolved the
  // oldest reader is on the correct path and the trap is requested (hw_err_take_q). A later
  // read event while the request waits is merged the same way.
  assign hw_err_kill = hw_err_vld_q && hw_err_uop_q && elm_pkg::br_killed(
      hw_err_mask_q, br_update_i
  );
  assign hw_err_drop = hw_err_vld_q && hw_err_uop_q && (flush_i || hw_err_kill);
  assign hw_err_load = trap_any && (!hw_err_vld_q || hw_err_ack_i || hw_err_drop);
  assign hw_err_vld_d = hw_err_load || (hw_err_vld_q && !hw_err_ack_i && !hw_err_drop);

  always_comb begin : hw_err_uop_next
    hw_err_uop_d = hw_err_uop_q && !trap_kept_any;
    if (hw_err_load) begin
      hw_err_uop_d = !trap_kept_any;
    end
  end

  always_comb begin : hw_err_mask_next
    if (!hw_err_vld_d || trap_kept_any) begin
      hw_err_mask_d = '0;
    end else if (hw_err_load) begin
      hw_err_mask_d = trap_mask;
    end else begin
      hw_err_mask_d = elm_pkg::br_mask_update(hw_err_mask_q, br_update_i);
      if (trap_uop_any) begin
        hw_err_mask_d &= trap_mask;
      end
    end
    hw_err_take_d = hw_err_vld_d && (hw_err_mask_d == '0);
  end

  always_ff @(posedge clk_i) begin : hw_err_data_regs
    if (hw_err_load) begin
      hw_err_tval_q <= elm_pkg::xlen_t'(arr_err_i[trap_idx].err.addr);
    end
  end

  assign hw_err_req_o.valid = hw_err_take_q;
  assign hw_err_req_o.tval  = hw_err_tval_q;

  // ---------------------------------------------------------------------------------------------
  // Safe-state sequencing
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SafeRun     = 2'd0,  // normal operation
    SafeQuiesce = 2'd1,  // halted and quiesced, waiting for the bus interface to be idle
    SafeGranted = 2'd2   // safe state granted
  } safe_state_e;

  safe_state_e state_q;
  safe_state_e state_d;
  logic        fatal_req_q;  // a fatal event requested the safe state (held until reset)
  logic        fatal_req_d;
  logic        safe_req;
  logic        idle_seen_q;  // bus_idle_i was high in the previous cycle of SafeQuiesce
  logic        idle_seen_d;
  logic        quiesce_q;  // the previous cycle was in SafeQuiesce
  logic        quiesce_first;  // first cycle of SafeQuiesce
  logic        halt_d;
  logic        grant_q;
  logic        grant_d;

  assign fatal_req_d   = fatal_req_q || (fault_set[2] && fatal_safe);
  assign safe_req      = safe_state_req_i || fatal_req_q;
  assign quiesce_first = (state_q == SafeQuiesce) && !quiesce_q;

  always_comb begin : safe_next
    state_d     = state_q;
    idle_seen_d = 1'b0;
    unique case (state_q)
      SafeRun: begin
        if (safe_req) begin
          state_d = SafeQuiesce;
        end
      end
      SafeQuiesce: begin
        // The first cycle of the state is not counted (a bus interface that registers
        // quiesce once may still grant in it): bus_idle_i must then hold for two cycles.
        idle_seen_d = bus_idle_i && !quiesce_first;
        if (!safe_req) begin
          state_d = SafeRun;
        end else if (bus_idle_i && idle_seen_q) begin
          state_d = SafeGranted;
        end
      end
      SafeGranted: begin
        if (!safe_req) begin
          state_d = SafeRun;
        end else if (!bus_idle_i) begin
          state_d = SafeQuiesce;
        end
      end
      default: state_d = SafeRun;
    endcase
  end

  assign halt_d             = (state_d != SafeRun);
  assign grant_d            = (state_d == SafeGranted);

  assign core_halt_o        = halt_q;
  assign bus_quiesce_o      = halt_q;
  assign safe_state_grant_o = grant_q;

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status_view
    status.fatal_latched  = fatal_req_q;
    status.grant          = grant_q;
    status.safe_req       = safe_req;
    status.fault_fatal    = fault_q[2];
    status.fault_uncorr   = fault_q[1];
    status.fault_corr     = fault_q[0];
    status.hw_err_pending = hw_err_vld_q;
    status.wdt_expired    = wdt_flag_q;
    status.merged         = merged;
    status.overflow       = overflow;
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : regs
    if (!rst_ni) begin
      fault_q       <= '0;
      ack_q         <= '0;
      hw_err_vld_q  <= 1'b0;
      hw_err_uop_q  <= 1'b0;
      hw_err_mask_q <= '0;
      hw_err_take_q <= 1'b0;
      wdt_flag_q    <= 1'b0;
      state_q       <= SafeRun;
      fatal_req_q   <= 1'b0;
      idle_seen_q   <= 1'b0;
      quiesce_q     <= 1'b0;
      halt_q        <= 1'b0;
      grant_q       <= 1'b0;
    end else begin
      fault_q       <= fault_d;
      ack_q         <= ack;
      hw_err_vld_q  <= hw_err_vld_d;
      hw_err_uop_q  <= hw_err_uop_d;
      hw_err_mask_q <= hw_err_mask_d;
      hw_err_take_q <= hw_err_take_d;
      wdt_flag_q    <= wdt_flag_d;
      state_q       <= state_d;
      fatal_req_q   <= fatal_req_d;
      idle_seen_q   <= idle_seen_d;
      quiesce_q     <= (state_q == SafeQuiesce);
      halt_q        <= halt_d;
      grant_q       <= grant_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (CfgError != 0) begin : gen_chk_cfg
    $fatal(1, "elm_safety: configuration rule %0d of elm_cfg_pkg::cfg_error is broken", CfgError);
  end
  if (NumErrPorts < 1 || NumErrPorts > MaxErrPorts) begin : gen_chk_ports
    $fatal(1, "elm_safety: NumErrPorts must be in 1..11 (recording within 16 cycles)");
  end
  if (8 < 1 + elm_biu_pkg::BiuPortWidth + elm_bus_pkg::AxiIdWidth) begin : gen_chk_timeout_syn
    $fatal(1, "elm_safety: write, port and ID of the timeout event do not fit the syndrome");
  end
  if (elm_pkg::PAddrWidth != elm_bus_pkg::AxiAddrWidth) begin : gen_chk_timeout_addr
    $fatal(1, "elm_safety: the bus address width differs from the record address width");
  end

`ifndef SYNTHESIS
  // The event port carries NumErrPorts events. A simulator that sized the port from another
  // parameterization of this module (Verilator did, when a testbench parameter took $bits of
  // this port by hierarchical reference) would drop the upper ports' events without a sign.
  localparam int unsigned ErrPortBits = NumErrPorts * $bits(err_event_t);
  int unsigned err_port_bits;  // the event port's width as simulated
  initial begin : chk_err_port_width
    err_port_bits = $bits(arr_err_i);
    a_err_port_width :
    assert (err_port_bits == ErrPortBits)
    else $fatal(1, "elm_safety: arr_err_i holds %0d bits, not %0d", err_port_bits, ErrPortBits);
  end

  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar p = 0; p < NumErrPorts; p++) begin : gen_chk_events
    a_flags_uncorrectable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (arr_err_i[p].err.valid && (arr_err_i[p].uncontained || arr_err_i[p].trap))
      |-> arr_err_i[p].err.uncorrectable)
    else $error("elm_safety: uncontained or trap set on a correctable event");
    a_event_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(arr_err_i[p].err.valid))
    else $error("elm_safety: array event valid unknown");
  end

  for (genvar f = 0; f < 3; f++) begin : gen_chk_faults
    a_fault_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fault_q[f] && !ack_rise[f]) |=> fault_q[f])
    else $error("elm_safety: fault output fell without an acknowledge");
    a_fault_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault_set[f] |=> fault_q[f])
    else $error("elm_safety: fault event did not raise its output");
  end

  a_hw_err_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hw_err_vld_q && !hw_err_ack_i && !hw_err_drop) |=> (hw_err_vld_q && $stable(
      hw_err_tval_q
  )))
  else $error("elm_safety: hardware-error request changed before its acknowledge");
  // No request of a register read outlives the flush that squashes the reader, nor comes from
  // an event in the flush cycle or the cycle after it (the issue unit reads no register in a
  // flush cycle).
  a_hw_err_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |=> !(hw_err_vld_q && hw_err_uop_q) ##1 !(hw_err_vld_q && hw_err_uop_q))
  else $error("elm_safety: hardware-error request of a flushed register read left");
  a_hw_err_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hw_err_ack_i |-> hw_err_take_q)
  else $error("elm_safety: hardware-error acknowledge without a request");
  // No register read's request outlives the mispredict that squashes its oldest reader, and
  // commit sees a request only while no reader branch is unresolved.
  a_hw_err_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hw_err_kill && !trap_any) |=> !hw_err_vld_q)
  else $error("elm_safety: hardware-error request of a squashed register read left");
  a_hw_err_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hw_err_take_q == (hw_err_vld_q && (hw_err_mask_q == '0)))
  else $error("elm_safety: hardware-error request shown with an unresolved reader branch");
  a_hw_err_kept_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hw_err_vld_q && !hw_err_uop_q) |-> (hw_err_mask_q == '0))
  else $error("elm_safety: a request of no instruction waits for a branch");
  a_grant_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |-> bus_idle_i)
  else $error("elm_safety: bus interface not idle while the safe state is granted");
  a_grant_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_q |-> halt_q)
  else $error("elm_safety: grant without halt");
  // The request may fall in any cycle; grant, halt and quiesce fall at the next edge.
  a_grant_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !safe_req |=> !(grant_q || halt_q))
  else $error("elm_safety: grant or halt held after the request fell");
  a_grant_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      grant_q
  ) |-> $past(
      bus_idle_i && halt_q
  ))
  else $error("elm_safety: grant without two idle cycles under quiesce");
  a_grant_two_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      grant_q
  ) |-> ($past(
      bus_idle_i
  ) && $past(
      bus_idle_i, 2
  ) && $past(
      quiesce_q
  )))
  else $error("elm_safety: grant without two idle cycles after the first quiesce cycle");
  a_fatal_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_req_q |=> fatal_req_q)
  else $error("elm_safety: fatal safe-state request released before reset");
  // Every event raises the output of its severity within the recording bound ("The 16-cycle
  // bound per path": e + 2 + NumSrc).
  localparam int unsigned RecordBound = NumSrc + 2;
  for (genvar s = 0; s < NumSrc; s++) begin : gen_chk_bound
    a_corr_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ev_valid[s] && (ev[s].sev == SevCorrected)) |-> ##[1:RecordBound] fault_q[0])
    else $error("elm_safety: corrected output not raised within the recording bound");
    a_uncorr_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ev_valid[s] && (ev[s].sev == SevUncorrected)) |-> ##[1:RecordBound] fault_q[1])
    else $error("elm_safety: uncorrected output not raised within the recording bound");
    a_fatal_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ev_valid[s] && (ev[s].sev == SevFatal)) |-> ##[1:RecordBound] fault_q[2])
    else $error("elm_safety: fatal output not raised within the recording bound");
  end
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fault_q, hw_err_vld_q, hw_err_uop_q, hw_err_take_q, halt_q, grant_q, bus_timeout_o}
  ))
  else $error("elm_safety: control output unknown");
  /* verilator lint_on SYNCASYNCNET */

  // fault_fatal_o is the OR of a core-clock and a reference-clock flop, so it is checked at its
  // own edges: it falls only after an acknowledge edge that came after its last set (a set by
  // an event in the core domain, or the reference flop rising). An event in the cycle of the
  // acknowledge keeps it high, so that edge does not count.
  // Simulation-only event counters: blocking updates at the clock edge, before the flops
  // change, so the fall check below sees the acknowledge of the same edge.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  int unsigned fatal_core_sets = 0;  // core-domain fatal sets (simulation only)
  int unsigned fatal_ref_sets = 0;  // rises of the reference-clock flop
  int unsigned acked_core_sets = 0;  // fatal_core_sets at the last acknowledge edge
  int unsigned acked_ref_sets = 0;  // fatal_ref_sets at the last acknowledge edge

  always @(posedge clk_i) begin : fatal_core_track
    if (fault_set[2]) begin
      fatal_core_sets = fatal_core_sets + 1;
    end else if (ack_rise[2]) begin
      acked_core_sets = fatal_core_sets;
      acked_ref_sets  = fatal_ref_sets;
    end
  end

  always @(posedge wdt_fatal_ref) begin : fatal_ref_track
    fatal_ref_sets = fatal_ref_sets + 1;
  end

  always @(negedge fault_fatal_o) begin : fatal_fall_check
    if (rst_ni && rst_ref_ni) begin
      a_fatal_held_until_ack :
      assert ((acked_core_sets == fatal_core_sets) && (acked_ref_sets == fatal_ref_sets))
      else $error("elm_safety: fault_fatal_o fell without an acknowledge after its last set");
    end
  end
  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on BLKSEQ */
`endif

endmodule : elm_safety
