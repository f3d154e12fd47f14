// elm_dcache_arb: shared-resource arbiters of the L1 data cache: the line readout into the
// write-back buffer, the write-back buffer's reservation, the error-event port and the bus-error
// interrupt.
//
// Function: line readout: an MSHR's dirty victim, then the clean sweep, then a snoop; a victim or
//   sweep line only when no write that might still change its way is in DC1..DC3, none while a
//   DC3 write or a refill beat uses the way's macros. Write-back buffer reservation: an MSHR's
//   dirty victim, then the sweep, then a snoop. Error events, one per cycle: the write-back
//   buffer's (always taken: an error in data leaving the core is never dropped), then the pipes
//   (a pipe whose event is not taken replays and reports again), then the snoop, then the sweep
//   (they retry the step). The bus-error interrupt pulses for a write-back error and for a
//   write dropped because its line is poisoned.
// Latency: grants combinational; the readout's buffer entry, err_o and bus_err_irq_o registered
//   (one cycle after the grant, the event or the drop).
// Handshakes: request/grant levels in the same cycle; err_o and bus_err_irq_o one-cycle pulses.
module elm_dcache_arb
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned NumWbb = Cfg.wbb_entries,
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned WbbW = elm_cfg_pkg::idx_width(NumWbb),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Writes and refill beats that use a way's macros ----------------------------------------
    input logic drain_busy_i,  // a write in DC1..DC3
    input logic dc3_valid_i,  // a DC3 write this cycle
    input logic [WayW-1:0] dc3_way_i,  // its way
    input logic fill_valid_i,  // a refill beat this cycle
    input logic [WayW-1:0] fill_way_i,  // its way
    // ---- Line readout requests ------------------------------------------------------------------
    input logic evict_req_i,  // an MSHR's dirty victim
    input logic [SetW-1:0] evict_set_i,  // its set
    input logic [WayW-1:0] evict_way_i,  // its way
    input logic [WbbW-1:0] evict_wbb_i,  // its WBB entry
    output logic evict_gnt_o,  // read out this cycle
    input logic cln_rd_req_i,  // the sweep's dirty line
    input logic [SetW-1:0] cln_set_i,  // its set
    input logic [WayW-1:0] cln_rd_way_i,  // its way
    input logic [WbbW-1:0] cln_rd_wbb_i,  // its WBB entry
    output logic cln_gnt_o,  // read out this cycle
    input logic snp_rd_req_i,  // a snoop's dirty line
    input logic [SetW-1:0] snp_set_i,  // its set
    input logic [WayW-1:0] snp_rd_way_i,  // its way
    input logic [WbbW-1:0] snp_rd_wbb_i,  // its WBB entry
    output logic snp_gnt_o,  // read out this cycle
    // ---- Line readout (data arrays, write-back buffer) ------------------------------------------
    output logic rd_gnt_o,  // a line is read out this cycle
    output logic [SetW-1:0] rd_set_o,  // its set
    output logic [WayW-1:0] rd_way_o,  // its way
    output logic rd_fill_o,  // the words read reach the WBB (cycle after the grant)
    output logic [WbbW-1:0] rd_fill_wbb_o,  // into this entry
    // ---- Write-back buffer reservation ----------------------------------------------------------
    input logic wbb_free_i,  // an entry is free
    input logic alloc_evict_i,  // an allocation with a dirty victim
    input logic [LineW-1:0] alloc_vic_line_i,  // the victim's line
    input logic cln_reserve_i,  // the sweep reserves an entry
    input logic [LineW-1:0] cln_reserve_line_i,  // its line
    input logic snp_rsv_req_i,  // a snoop asks for an entry
    input logic [LineW-1:0] snp_line_i,  // its line
    output logic snp_rsv_gnt_o,  // the snoop's entry is reserved
    output logic wbb_reserve_o,  // reserve an entry this cycle
    output logic [LineW-1:0] wbb_reserve_line_o,  // for this line
    // ---- Error events ---------------------------------------------------------------------------
    input array_err_t wbb_err_i,  // write-back buffer's event (always taken)
    input logic [NumAgus-1:0] pipe_ev_want_i,  // a pipe has an event
    input elm_safety_pkg::err_event_t [NumAgus-1:0] pipe_ev_i,  // valid when granted
    input logic snp_ev_want_i,  // the snoop has an event
    input elm_safety_pkg::err_event_t snp_ev_i,  // the snoop's event
    output logic snp_ev_grant_o,  // taken this cycle
    input logic cln_ev_want_i,  // the sweep has an event
    input elm_safety_pkg::err_event_t cln_ev_i,  // the sweep's event
    output logic cln_ev_grant_o,  // taken this cycle
    output elm_safety_pkg::err_event_t err_o,  // registered event (to the safety unit)
    // ---- Bus-error interrupt --------------------------------------------------------------------
    input logic wbb_bus_err_i,  // a write-back got SLVERR/DECERR (pulse)
    input logic poison_drop_i,  // DC2 dropped a write into a poisoned line
    output logic bus_err_irq_o  // imprecise bus-error interrupt (pulse)
);

  // ---------------------------------------------------------------------------------------------
  // Line readout
  // ---------------------------------------------------------------------------------------------
  assign evict_gnt_o = evict_req_i && !drain_busy_i &&
                       !(fill_valid_i && (fill_way_i == evict_way_i));
  assign cln_gnt_o = cln_rd_req_i && !evict_req_i && !drain_busy_i &&
                     !(fill_valid_i && (fill_way_i == cln_rd_way_i));
  // Every write into the snooped line was done before the snoop's ordering point and later ones
  // replay, so the snoop's readout waits only for the ports of its way.
  assign snp_gnt_o = snp_rd_req_i && !evict_req_i && !cln_rd_req_i &&
                     !(dc3_valid_i && (dc3_way_i == snp_rd_way_i)) &&
                     !(fill_valid_i && (fill_way_i == snp_rd_way_i));
  assign rd_gnt_o = evict_gnt_o || cln_gnt_o || snp_gnt_o;

  logic [WbbW-1:0] rd_wbb;

  always_comb begin : readout_sel
    if (evict_gnt_o) begin
      rd_set_o = evict_set_i;
      rd_way_o = evict_way_i;
      rd_wbb   = evict_wbb_i;
    end else if (cln_gnt_o) begin
      rd_set_o = cln_set_i;
      rd_way_o = cln_rd_way_i;
      rd_wbb   = cln_rd_wbb_i;
    end else begin
      rd_set_o = snp_set_i;
      rd_way_o = snp_rd_way_i;
      rd_wbb   = snp_rd_wbb_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back buffer reservation: an MSHR's dirty victim, else the sweep, else a snoop
  // ---------------------------------------------------------------------------------------------
  assign snp_rsv_gnt_o = snp_rsv_req_i && wbb_free_i && !alloc_evict_i && !cln_reserve_i;
  assign wbb_reserve_o = alloc_evict_i || cln_reserve_i || snp_rsv_gnt_o;

  always_comb begin : reserve_line
    if (alloc_evict_i) wbb_reserve_line_o = alloc_vic_line_i;
    else if (cln_reserve_i) wbb_reserve_line_o = cln_reserve_line_i;
    else wbb_reserve_line_o = snp_line_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  elm_safety_pkg::err_event_t err_q, err_d;

  assign snp_ev_grant_o = snp_ev_want_i && !wbb_err_i.valid && !(|pipe_ev_want_i);
  assign cln_ev_grant_o = cln_ev_want_i && !wbb_err_i.valid && !(|pipe_ev_want_i) && !snp_ev_want_i;

  always_comb begin : err_next
    err_d = '0;
    if (wbb_err_i.valid) begin
      // A double-bit word has left the core in a write-back: uncontained.
      err_d.err         = wbb_err_i;
      err_d.src         = elm_safety_pkg::SrcDcData;
      err_d.uncontained = wbb_err_i.uncorrectable;
    end else if (snp_ev_grant_o) begin
      err_d = snp_ev_i;
    end else if (cln_ev_grant_o) begin
      err_d = cln_ev_i;
    end
    for (int p = NumAgus - 1; p >= 0; p--) begin
      if (pipe_ev_i[p].err.valid) err_d = pipe_ev_i[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic rd_fill_q;
  logic [WbbW-1:0] rd_fill_wbb_q;
  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      rd_fill_q <= 1'b0;
      err_q     <= '0;
      drop_q    <= 1'b0;
    end else begin
      rd_fill_q <= rd_gnt_o;
      err_q     <= err_d;
      drop_q    <= poison_drop_i;
    end
  end

  always_ff @(posedge clk_i) begin : readout_regs
    if (rd_gnt_o) rd_fill_wbb_q <= rd_wbb;
  end

  assign rd_fill_o     = rd_fill_q;
  assign rd_fill_wbb_o = rd_fill_wbb_q;
  assign err_o         = err_q;
  // Device-store errors are precise store access faults (elm_lsu); write-back errors and
  // stores that memory never received (their line's refill failed) interrupt.
  assign bus_err_irq_o = wbb_bus_err_i || drop_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_dcache_arb: Cfg.num_agus must be in 1..MaxAgus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_one_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_evict_i, cln_reserve_i, snp_rsv_gnt_o}
  ))
  else $error("elm_dcache_arb: two write-back buffer reservations in a cycle");
  a_one_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {evict_gnt_o, cln_gnt_o, snp_gnt_o}
  ))
  else $error("elm_dcache_arb: two line readouts in a cycle");
  a_wbb_event_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbb_err_i.valid |-> (err_d.err == wbb_err_i))
  else $error("elm_dcache_arb: the write-back buffer's error event was dropped");
  a_one_pipe_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wbb_err_i.valid, snp_ev_grant_o, cln_ev_grant_o}
  ))
  else $error("elm_dcache_arb: two non-pipe error events granted in a cycle");
  a_err_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {err_o.err.valid, bus_err_irq_o}
  ))
  else $error("elm_dcache_arb: unknown error event valid or interrupt");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_arb
