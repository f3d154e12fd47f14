// elm_dcache_clean: clean sweep of the L1 data cache (FENCE.I): every dirty line is written back
// through the write-back buffer and stays valid and clean.
//
// Function: clean_req_i (a level, raised with no lookup in flight and held until clean_done_o)
//   starts the sweep once no snoop is in its line-state phase. Set by set, the tags are read
//   from pipe 0's copy; ways whose tag fails parity are invalidated first (an event; a dirty one
//   is lost, never written back through the bad tag) and the set is read again; then the lowest
//   dirty valid way gets a write-back buffer entry (its line address from the tag), is marked
//   clean and is read out into the entry like a victim, and the set is looked at again until no
//   dirty way is left. Snoops interleave at step boundaries: a step (tag read, ClnCheck, and
//   ClnEvict up to the readout) starts only while no snoop is in its line-state phase, and a
//   snoop waits only while a step runs (step_o), never for a B response. After the last set the
//   sweep waits for the write-back buffer to empty (every B response received) and raises
//   clean_done_o until the request drops. A request that drops earlier ends the sweep, after
//   the readout of a line whose entry is reserved.
// Latency: at least two cycles per set; one readout per dirty line. A step lasts at most
//   StepBound cycles while the request is held (assertion a_step_bound).
// Handshakes: clean_req_i/clean_done_o level handshake; a tag read is taken when no lookup on
//   pipe 0, no refill tag write and no snoop use the port; the readout waits for rd_gnt_i.
module elm_dcache_clean
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned NumWbb = Cfg.wbb_entries,
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned WbbW = elm_cfg_pkg::idx_width(NumWbb),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb,
    localparam int unsigned TagEntryW = TagWidth + 1
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // ---- Request --------------------------------------------------------------------------------
    input logic clean_req_i,  // write back every dirty line
    output logic clean_done_o,  // no dirty line, WBB empty
    input logic pipes_idle_i,  // no lookup in AG..DC3
    input logic snp_busy_i,  // a snoop acts on lines
    output logic active_o,  // sweep under way
    output logic step_o,  // a step on a set's lines runs (ClnCheck, ClnEvict): snoops wait
    // ---- Tag read (pipe 0's copy) ---------------------------------------------------------------
    input logic look0_i,  // pipe 0 reads its tags
    input logic fill_last_i,  // a refill writes a tag
    output logic tag_rd_o,  // read set set_o
    output logic [SetW-1:0] set_o,  // the set of the sweep
    input logic [NumWays-1:0][TagEntryW-1:0] tag_rdata_i,  // pipe 0's tags
    // ---- Line state -----------------------------------------------------------------------------
    input logic [NumSets-1:0][NumWays-1:0] valid_i,  // valid bits
    input logic [NumSets-1:0][NumWays-1:0] dirty_i,  // dirty bits
    output logic reserve_o,  // WBB entry, way cleaned
    output logic [WayW-1:0] reserve_way_o,  // that way
    output logic [LineW-1:0] reserve_line_o,  // its line
    output logic inv_valid_o,  // invalidate ways of set_o
    output logic [NumWays-1:0] inv_ways_o,  // those ways
    // ---- Write-back buffer and readout ----------------------------------------------------------
    input logic wbb_free_i,  // an entry is free
    input logic [WbbW-1:0] wbb_free_idx_i,  // the one reserved
    input logic alloc_evict_i,  // an MSHR reserves one now
    input logic wbb_empty_i,  // no entry, no victim waits
    output logic rd_req_o,  // read the line out
    output logic [WayW-1:0] rd_way_o,  // its way
    output logic [WbbW-1:0] rd_wbb_o,  // into this entry
    input logic rd_gnt_i,  // read out this cycle
    // ---- Error event ----------------------------------------------------------------------------
    output logic ev_want_o,  // tag-parity event
    output elm_safety_pkg::err_event_t ev_o,  // the event
    input logic ev_grant_i  // taken this cycle
);

  typedef enum logic [2:0] {
    ClnIdle  = 3'd0,  // no request
    ClnRead  = 3'd1,  // read the tags of set set_q (pipe 0's copy, port free)
    ClnCheck = 3'd2,  // tags valid: parity, pick a dirty way and reserve a WBB entry
    ClnEvict = 3'd3,  // read the dirty line out into its WBB entry
    ClnWait  = 3'd4,  // every set done: wait for the write-back buffer to empty
    ClnDone  = 3'd5   // clean_done_o until the request drops
  } cln_state_e;

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;

  cln_state_e state_q, state_d;
  set_t set_q, set_d;
  way_t way_q, way_d;
  logic [WbbW-1:0] wbb_q, wbb_d;

  logic [NumWays-1:0] perr_vec;
  logic [NumWays-1:0] dirty_vec;

  always_comb begin : vectors
    for (int unsigned w = 0; w < NumWays; w++) begin
      perr_vec[w] = valid_i[set_q][w] && ^tag_rdata_i[w];
    end
    dirty_vec = valid_i[set_q] & dirty_i[set_q] & ~perr_vec;
  end

  assign ev_want_o = (state_q == ClnCheck) && (|perr_vec);

  always_comb begin : event_out
    ev_o                   = '0;
    ev_o.err.valid         = ev_want_o && ev_grant_i;
    ev_o.err.uncorrectable = |(perr_vec & dirty_i[set_q]);
    ev_o.err.addr          = {{(LineW - SetW) {1'b0}}, set_q, 6'b000000};
    ev_o.err.syndrome      = 8'h01;
    ev_o.src               = elm_safety_pkg::SrcDcTag;
    ev_o.trap              = |(perr_vec & dirty_i[set_q]);
  end

  always_comb begin : next
    state_d     = state_q;
    set_d       = set_q;
    way_d       = way_q;
    wbb_d       = wbb_q;
    tag_rd_o    = 1'b0;
    reserve_o   = 1'b0;
    inv_valid_o = 1'b0;
    inv_ways_o  = perr_vec;
    unique case (state_q)
      ClnIdle: begin
        if (clean_req_i && pipes_idle_i && !snp_busy_i) begin
          state_d = ClnRead;
          set_d   = '0;
        end
      end
      ClnRead: begin
        // A refill's tag write takes the port of its way in every copy. A snoop that starts or
        // acts on lines goes first: the next step waits for the end of its line-state phase.
        if (!look0_i && !fill_last_i && !snp_busy_i) begin
          tag_rd_o = 1'b1;
          state_d  = ClnCheck;
        end
      end
      ClnCheck: begin
        if (|perr_vec) begin
          // Never write back through a bad tag: drop the ways, then read the set again.
          inv_valid_o = ev_grant_i;
          state_d     = ClnRead;
        end else if (dirty_vec == '0) begin
          set_d   = set_q + 1'b1;
          state_d = (set_q == set_t'(NumSets - 1)) ? ClnWait : ClnRead;
        end else begin
          for (int w = NumWays - 1; w >= 0; w--) begin
            if (dirty_vec[w]) way_d = way_t'(w);
          end
          if (wbb_free_i && !alloc_evict_i) begin
            reserve_o = 1'b1;
            wbb_d     = wbb_free_idx_i;
            state_d   = ClnEvict;
          end else begin
            state_d = ClnRead;
          end
        end
      end
      ClnEvict: if (rd_gnt_i) state_d = ClnRead;  // look at the same set again
      ClnWait:  if (wbb_empty_i) state_d = ClnDone;
      ClnDone:  ;
      default:  state_d = ClnIdle;
    endcase
    // A dropped request ends the sweep, except from a reservation to its readout: the entry is
    // reserved and the way marked clean in the ClnCheck cycle that reserves, so that cycle goes
    // on to ClnEvict and the line is read out into the entry, whatever the request does.
    if (!clean_req_i && (state_q != ClnEvict) && !reserve_o) state_d = ClnIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q <= ClnIdle;
      set_q   <= '0;
      way_q   <= '0;
      wbb_q   <= '0;
    end else begin
      state_q <= state_d;
      set_q   <= set_d;
      way_q   <= way_d;
      wbb_q   <= wbb_d;
    end
  end

  assign clean_done_o   = (state_q == ClnDone);
  assign active_o       = (state_q != ClnIdle) && (state_q != ClnDone);
  assign step_o         = (state_q == ClnCheck) || (state_q == ClnEvict);
  assign set_o          = set_q;
  assign reserve_way_o  = way_d;
  assign reserve_line_o = {tag_rdata_i[way_d][TagWidth-1:0], set_q};
  assign rd_req_o       = (state_q == ClnEvict);
  assign rd_way_o       = way_q;
  assign rd_wbb_o       = wbb_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_o |-> wbb_free_i)
  else $error("elm_dcache_clean: entry reserved without a free one");
  a_no_bad_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_o |-> !perr_vec[way_d])
  else $error("elm_dcache_clean: write-back through a tag with a parity error");
  // A reserved entry always gets its line: the reservation goes to ClnEvict, which holds until
  // the readout (a dropped request does not end the sweep there).
  a_reserve_readout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_o |=> (state_q == ClnEvict))
  else $error("elm_dcache_clean: write-back buffer entry reserved without its readout");
  a_evict_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ClnEvict) && !rd_gnt_i |=> (state_q == ClnEvict))
  else $error("elm_dcache_clean: sweep left ClnEvict before its readout");
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("elm_dcache_clean: unknown state");
  // A snoop waits for the sweep only while a step runs, so a step is bounded: ClnCheck is one
  // cycle, and the readout in ClnEvict waits only for victim readouts of MSHRs and refill beats
  // into their ways or its own (with the request held the pipes are idle and no MSHR is
  // allocated): each waiting cycle is a readout or a refill beat of a refill already in flight,
  // at most NumMshrs x (LineBeats + 1), then the readout itself. Never a B response.
  localparam int unsigned StepBound = 2 + Cfg.mshr_entries * (LineBeats + 1);
  localparam int unsigned StepCntW = $clog2(StepBound + 2);
  logic [StepCntW-1:0] step_cnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : step_count
    if (!rst_ni) begin
      step_cnt_q <= '0;
    end else if (step_o && clean_req_i) begin
      if (step_cnt_q != StepCntW'(StepBound + 1)) step_cnt_q <= step_cnt_q + 1'b1;
    end else begin
      step_cnt_q <= '0;
    end
  end
  a_step_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_cnt_q <= StepCntW'(StepBound))
  else $error("elm_dcache_clean: a sweep step lasted more than %0d cycles", StepBound);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_clean
