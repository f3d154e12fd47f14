// elm_dcache_snoop: snoop channel of the L1 data cache (invalidate, clean, clean-and-invalidate
// from the inclusive cluster L2), one snoop at a time, one response per request, in order.
// Function: an accepted snoop first waits (SnpWait) while a hold is active (AMO window or A/D
//   lock, elm_dcache_hold), a step of the clean sweep runs (one set's check and readout; the
//   sweep lets a waiting snoop go first at its next step), or an MSHR refills its line (then the
//   snoop finds the line valid); from acceptance on, while no hold is active, the lookups give
//   no allocation and no write on its line (they replay). It reads the tags of its set from the
//   last pipe's copy (SnpTag: a free slot, or taken from the lookup after SnpSlotWait cycles),
//   compares them (SnpCmp), and acts (SnpAct, the ordering point): ways with a tag-parity error
//   are invalidated in the cycle of their one event, the line is invalidated or cleaned, a dirty
//   line to be cleaned gets a write-back buffer entry (after SnpWbbPrio cycles of asking, before
//   dirty victims) and is read out into it (SnpRead), and an invalidating snoop pulses
//   snoop_inv_o. The response waits until no write-back buffer entry holds the line (SnpWbb: its
//   own write-back, one found there, a sweep's write-back of a line still valid), so it follows
//   every such B. A line that an entry held at any time from the cycle after the acceptance
//   answers dirty, also when that entry got its B while the snoop waited; SLVERR or DECERR on
//   one of them gives SnoopRespError. The response is held until the L2 takes it (SnpRsp).
// Latency: with no wait, response valid 5 cycles after the request handshake for a line that
//   needs no write-back (accept, wait, tag, compare, act), plus SnpSlotWait under a busy pipe.
// Handshakes: snoop request and response valid/ready; req_ready low during and right after reset.
module elm_dcache_snoop
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type snoop_req_t = elm_bus_pkg::elm_snoop_req_t,  // snoop request (from L2)
    parameter type snoop_rsp_t = elm_bus_pkg::elm_snoop_rsp_t,  // snoop response (to L2)
    parameter int unsigned SnpSlotWait = 2,  // cycles before a snoop takes a lookup's tag port
    parameter int unsigned SnpWbbPrio = 4,  // cycles of asking before the snoop's WBB priority
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned NumMshrs = Cfg.mshr_entries,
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
    // ---- Snoop channel --------------------------------------------------------------------------
    input snoop_req_t snoop_req_i,  // request, response ready
    output snoop_rsp_t snoop_rsp_o,  // request ready, response
    // ---- Conditions to start --------------------------------------------------------------------
    input logic held_i,  // a hold is active: wait
    input logic cln_step_i,  // a step of the clean sweep runs (not its whole duration)
    input logic [NumMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic [NumMshrs-1:0][LineW-1:0] mshr_line_i,  // its line
    output logic busy_o,  // line-state phase
    output logic waiting_o,  // in SnpWait
    // ---- Tag read (the last pipe's copy) --------------------------------------------------------
    output logic tag_req_o,  // read the set's tags
    output logic tag_steal_o,  // take the lookup's port
    output logic [SetW-1:0] tag_set_o,  // set
    input logic tag_gnt_i,  // read this cycle
    input logic [NumWays-1:0][TagEntryW-1:0] tag_rdata_i,  // tags (cycle after)
    // ---- Line state -----------------------------------------------------------------------------
    input logic [NumSets-1:0][NumWays-1:0] valid_i,  // valid bits
    input logic [NumSets-1:0][NumWays-1:0] dirty_i,  // dirty bits
    input logic dc3_valid_i,  // a DC3 write this cycle
    input logic dc3_scrub_i,  // ... by a scrub
    input logic [SetW-1:0] dc3_set_i,  // its set
    input logic [WayW-1:0] dc3_way_i,  // its way
    output logic [NumWays-1:0] drop_o,  // ways a parity drop may clear now (set resv_set_o)
    output logic upd_valid_o,  // update a set
    output logic [SetW-1:0] upd_set_o,  // the set
    output logic [NumWays-1:0] upd_inv_o,  // ways invalidated
    output logic [NumWays-1:0] upd_clean_o,  // ways marked clean
    output logic open_o,  // a snoop is open
    output logic [LineW-1:0] line_o,  // its line
    output logic resv_o,  // it holds a way
    output logic [SetW-1:0] resv_set_o,  // that set
    output logic [WayW-1:0] resv_way_o,  // that way
    output dc_snoop_inv_t snoop_inv_o,  // line invalidated
    // ---- Write-back buffer ----------------------------------------------------------------------
    input logic [NumWbb-1:0] wbb_busy_i,  // entry holds a line
    input logic [NumWbb-1:0][LineW-1:0] wbb_line_i,  // its line
    input logic [NumWbb-1:0] wbb_done_i,  // B received now
    input logic wbb_done_err_i,  // ... SLVERR/DECERR
    input logic [WbbW-1:0] wbb_free_idx_i,  // entry reserved on grant
    output logic wbb_prio_o,  // no dirty victim may take an entry before the snoop
    output logic rsv_req_o,  // reserve an entry
    input logic rsv_gnt_i,  // reserved this cycle
    output logic rd_req_o,  // read the line out
    output logic [WayW-1:0] rd_way_o,  // its way (set: upd_set_o)
    output logic [WbbW-1:0] rd_wbb_o,  // into this entry
    input logic rd_gnt_i,  // read out this cycle
    // ---- Error event ----------------------------------------------------------------------------
    output logic ev_want_o,  // tag-parity event
    output elm_safety_pkg::err_event_t ev_o,  // the event
    input logic ev_grant_i  // taken this cycle
);

  typedef enum logic [2:0] {
    SnpIdle = 3'd0,  // request ready
    SnpWait = 3'd1,  // hold, clean sweep or refill of the line
    SnpTag  = 3'd2,  // tag read of the set
    SnpCmp  = 3'd3,  // tag compare
    SnpAct  = 3'd4,  // ordering point: invalidate, clean, reserve a WBB entry
    SnpRead = 3'd5,  // read the dirty line out into its WBB entry
    SnpWbb  = 3'd6,  // wait until no write-back of the line is in the buffer
    SnpRsp  = 3'd7   // response valid
  } snp_state_e;

  localparam int unsigned WaitW = $clog2(SnpSlotWait + 1);
  localparam int unsigned AskW = $clog2(SnpWbbPrio + 1);

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [NumWays-1:0] way_vec_t;

  snp_state_e state_q, state_d;
  logic ready_q;
  elm_bus_pkg::snoop_op_e op_q;
  logic [LineW-1:0] line_q;
  logic [WaitW-1:0] wait_q, wait_d;
  logic hit_q, hit_d;
  way_t way_q, way_d;
  way_vec_t perr_q, perr_d;
  logic [WbbW-1:0] wbb_q, wbb_d;
  logic rsp_hit_q, rsp_hit_d;
  logic rsp_dirty_q, rsp_dirty_d;
  logic rsp_err_q, rsp_err_d;
  logic wb_seen_q, wb_seen_d;  // an entry held the line since the acceptance (before SnpAct)
  logic wb_err_q, wb_err_d;  // ... and got SLVERR/DECERR
  logic acc_q;  // the cycle after the acceptance
  logic [AskW-1:0] ask_q, ask_d;  // SnpAct cycles spent asking for a write-back buffer entry

  set_t set;
  logic req_fire;
  logic rsp_fire;
  logic invalidating;

  assign set          = line_q[SetW-1:0];
  assign req_fire     = snoop_req_i.req_valid && snoop_rsp_o.req_ready;
  assign rsp_fire     = snoop_rsp_o.rsp_valid && snoop_req_i.rsp_ready;
  assign invalidating = (op_q != elm_bus_pkg::SnoopClean);

  // ---------------------------------------------------------------------------------------------
  // Start conditions and tag compare
  // ---------------------------------------------------------------------------------------------
  logic                  refilling;
  logic                  go;
  way_vec_t              cmp_hit;
  way_vec_t              cmp_perr;
  logic     [NumWbb-1:0] wbb_match;  // entries that hold the snooped line
  logic     [NumWbb-1:0] wbb_left;  // ... and stay after this cycle's B

  always_comb begin : start
    refilling = 1'b0;
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      refilling |= mshr_busy_i[m] && (mshr_line_i[m] == line_q);
    end
    go = (state_q == SnpWait) && !held_i && !cln_step_i && !refilling;
    for (int unsigned e = 0; e < NumWbb; e++) begin
      wbb_match[e] = wbb_busy_i[e] && (wbb_line_i[e] == line_q);
    end
    wbb_left = wbb_match & ~wbb_done_i;
  end

  always_comb begin : compare
    for (int unsigned w = 0; w < NumWays; w++) begin
      logic par_ok;
      par_ok = ~^tag_rdata_i[w];
      cmp_hit[w]  = valid_i[set][w] && par_ok &&
                    (tag_rdata_i[w][TagWidth-1:0] == line_q[LineW-1:SetW]);
      cmp_perr[w] = valid_i[set][w] && !par_ok;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ordering point (SnpAct)
  // ---------------------------------------------------------------------------------------------
  logic     hv;  // the hit way still holds the line
  logic     dirty;
  logic     need_wb;
  logic     need_ev;
  logic     ev_fire;
  logic     commit;
  logic     wbb_hit;  // an entry of the write-back buffer holds the line
  way_vec_t perr_now;
  way_vec_t dirty_now;  // dirty, or written by the DC3 write of this cycle

  always_comb begin : act
    hv        = hit_q && valid_i[set][way_q];
    dirty     = dirty_i[set][way_q];
    perr_now  = perr_q & valid_i[set];
    dirty_now = dirty_i[set];
    if (dc3_valid_i && !dc3_scrub_i && (dc3_set_i == set)) dirty_now[dc3_way_i] = 1'b1;
    need_ev = |perr_now;
    need_wb = hv && dirty && (op_q != elm_bus_pkg::SnoopInvalidate);
    wbb_hit = |wbb_match;
    commit  = (state_q == SnpAct) && (!need_ev || ev_grant_i) && (!need_wb || rsv_gnt_i);
  end

  assign ev_want_o = (state_q == SnpAct) && need_ev;
  assign ev_fire   = ev_want_o && ev_grant_i;
  assign rsv_req_o = (state_q == SnpAct) && need_wb && (!need_ev || ev_grant_i);

  // A failed way whose DC3 write of this cycle was answered DcHit one cycle ago loses that
  // write's data: it counts as dirty.
  always_comb begin : event_out
    ev_o                   = '0;
    ev_o.err.valid         = ev_fire;
    ev_o.err.uncorrectable = |(perr_now & dirty_now);
    ev_o.err.addr          = {line_q, 6'b000000};
    ev_o.err.syndrome      = 8'h01;
    ev_o.src               = elm_safety_pkg::SrcDcTag;
    ev_o.trap              = |(perr_now & dirty_now);
  end

  // The failed ways are dropped in the cycle of their event, also when the step repeats for a
  // write-back buffer entry: the repeated step finds them invalid and has no second event.
  always_comb begin : line_update
    upd_valid_o = commit || ev_fire;
    upd_set_o   = set;
    upd_inv_o   = ev_fire ? perr_now : '0;
    upd_clean_o = '0;
    if (commit && hv && invalidating) upd_inv_o[way_q] = 1'b1;
    if (commit && hv && !invalidating && dirty) upd_clean_o[way_q] = 1'b1;
  end

  // Ways a parity drop may clear in this cycle (from registers): a write hit into one of them
  // in DC2 replays (elm_dcache_dc2).
  assign drop_o = (state_q == SnpAct) ? perr_q : '0;

  // Write-back buffer priority: after SnpWbbPrio cycles of asking, dirty victims wait.
  always_comb begin : ask_next
    ask_d = '0;
    if ((state_q == SnpAct) && !commit) begin
      ask_d = ask_q;
      if (need_wb && (ask_q != AskW'(SnpWbbPrio))) ask_d = ask_q + 1'b1;
    end
  end

  assign wbb_prio_o        = (state_q == SnpAct) && (ask_q == AskW'(SnpWbbPrio));

  assign snoop_inv_o.valid = commit && invalidating;
  assign snoop_inv_o.line  = {line_q, 6'b000000};

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : next
    state_d     = state_q;
    wait_d      = wait_q;
    hit_d       = hit_q;
    way_d       = way_q;
    perr_d      = perr_q;
    wbb_d       = wbb_q;
    rsp_hit_d   = rsp_hit_q;
    rsp_dirty_d = rsp_dirty_q;
    rsp_err_d   = rsp_err_q;
    wb_seen_d   = wb_seen_q;
    wb_err_d    = wb_err_q;
    // From the cycle after the acceptance up to the ordering point, the write-backs of the line
    // in the buffer are noted with their B errors: such an entry may get its B and leave while
    // the snoop waits (SnpWait for a refill that waits for that B, SnpTag, SnpAct for an entry).
    // A B in the cycle after the acceptance was on AXI in the request's cycle: not counted.
    if (state_q inside {SnpWait, SnpTag, SnpCmp, SnpAct}) begin
      wb_seen_d = wb_seen_q || (|(wbb_match & ~(wbb_done_i &{NumWbb{acc_q}})));
      wb_err_d  = wb_err_q || (!acc_q && (|(wbb_match & wbb_done_i)) && wbb_done_err_i);
    end
    unique case (state_q)
      SnpIdle: begin
        wb_seen_d = 1'b0;
        wb_err_d  = 1'b0;
        if (req_fire) state_d = SnpWait;
      end
      SnpWait: begin
        wait_d = '0;
        if (go) state_d = SnpTag;
      end
      SnpTag: begin
        if (wait_q != WaitW'(SnpSlotWait)) wait_d = wait_q + 1'b1;
        if (tag_gnt_i) state_d = SnpCmp;
      end
      SnpCmp: begin
        hit_d  = |cmp_hit;
        perr_d = cmp_perr;
        way_d  = '0;
        for (int unsigned w = 0; w < NumWays; w++) begin
          if (cmp_hit[w]) way_d = way_t'(w);
        end
        state_d = SnpAct;
      end
      SnpAct: begin
        if (commit) begin
          // hit: the line is in the tags, or a write-back of it was in the buffer since the
          // cycle after the acceptance. dirty: the tags hold it dirty (written back now by a
          // Clean or CleanInvalidate, discarded by an Invalidate), or such a write-back, waited
          // for up to its B. The bus interface passes a B on one cycle after AXI, so an entry
          // that stays past the cycle after the acceptance had its AXI B after the request.
          rsp_hit_d   = hv || wbb_hit || wb_seen_q;
          rsp_dirty_d = (hv && dirty) || wbb_hit || wb_seen_q;
          rsp_err_d   = ((|(wbb_match & wbb_done_i)) && wbb_done_err_i) || wb_err_q;
          if (need_wb) begin
            wbb_d   = wbb_free_idx_i;
            state_d = SnpRead;
          end else if (|wbb_left) begin
            state_d = SnpWbb;
          end else begin
            state_d = SnpRsp;
          end
        end
      end
      SnpRead: begin
        if ((|(wbb_match & wbb_done_i)) && wbb_done_err_i) rsp_err_d = 1'b1;
        if (rd_gnt_i) state_d = SnpWbb;
      end
      // Every write-back of the line in the buffer (its own, one found there, an older one of a
      // sweep) reaches its B before the response; no new one can enter while the snoop is open.
      SnpWbb: begin
        if ((|(wbb_match & wbb_done_i)) && wbb_done_err_i) rsp_err_d = 1'b1;
        if (wbb_left == '0) state_d = SnpRsp;
      end
      SnpRsp:  if (rsp_fire) state_d = SnpIdle;
      default: state_d = SnpIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q     <= SnpIdle;
      ready_q     <= 1'b0;
      acc_q       <= 1'b0;
      wait_q      <= '0;
      hit_q       <= 1'b0;
      perr_q      <= '0;
      rsp_hit_q   <= 1'b0;
      rsp_dirty_q <= 1'b0;
      rsp_err_q   <= 1'b0;
      wb_seen_q   <= 1'b0;
      wb_err_q    <= 1'b0;
      ask_q       <= '0;
    end else begin
      state_q     <= state_d;
      ready_q     <= 1'b1;
      acc_q       <= req_fire;
      wait_q      <= wait_d;
      hit_q       <= hit_d;
      perr_q      <= perr_d;
      rsp_hit_q   <= rsp_hit_d;
      rsp_dirty_q <= rsp_dirty_d;
      rsp_err_q   <= rsp_err_d;
      wb_seen_q   <= wb_seen_d;
      wb_err_q    <= wb_err_d;
      ask_q       <= ask_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (req_fire) begin
      op_q   <= snoop_req_i.op;
      line_q <= snoop_req_i.addr[PAddrWidth-1:SetIdxLsb];
    end
    way_q <= way_d;
    wbb_q <= wbb_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : rsp_out
    snoop_rsp_o           = '0;
    snoop_rsp_o.req_ready = ready_q && (state_q == SnpIdle);
    snoop_rsp_o.rsp_valid = (state_q == SnpRsp);
    snoop_rsp_o.resp      = rsp_err_q ? elm_bus_pkg::SnoopRespError : elm_bus_pkg::SnoopRespOkay;
    snoop_rsp_o.hit       = rsp_hit_q;
    snoop_rsp_o.dirty     = rsp_dirty_q;
  end

  assign busy_o      = go || (state_q inside {SnpTag, SnpCmp, SnpAct, SnpRead});
  assign waiting_o   = (state_q == SnpWait);
  assign tag_req_o   = (state_q == SnpTag);
  assign tag_steal_o = (wait_q == WaitW'(SnpSlotWait));
  assign tag_set_o   = set;
  assign open_o      = (state_q != SnpIdle);
  assign line_o      = line_q;
  assign resv_o      = (state_q == SnpAct) || (state_q == SnpRead);
  assign resv_set_o  = set;
  assign resv_way_o  = way_q;
  assign rd_req_o    = (state_q == SnpRead);
  assign rd_way_o    = way_q;
  assign rd_wbb_o    = wbb_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (SnpSlotWait < 1) begin : gen_chk_wait
    $fatal(1, "elm_dcache_snoop: SnpSlotWait must be at least 1");
  end
  if (SnpWbbPrio < 1) begin : gen_chk_prio
    $fatal(1, "elm_dcache_snoop: SnpWbbPrio must be at least 1");
  end
  if ($bits(snoop_req_i.addr) < PAddrWidth) begin : gen_chk_addr
    $fatal(1, "elm_dcache_snoop: snoop_req_t.addr must hold a physical address");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_rsp_o.rsp_valid && !snoop_req_i.rsp_ready |=> snoop_rsp_o.rsp_valid && $stable(
      {snoop_rsp_o.resp, snoop_rsp_o.hit, snoop_rsp_o.dirty}
  ))
  else $error("elm_dcache_snoop: response changed or dropped before rsp_ready");
  a_one_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> (state_q == SnpIdle))
  else $error("elm_dcache_snoop: request accepted while a snoop is open");
  a_cmp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == SnpCmp) |-> $onehot0(cmp_hit))
  else $error("elm_dcache_snoop: a snoop hits two ways");
  a_dirty_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_rsp_o.rsp_valid |-> !(snoop_rsp_o.dirty && !snoop_rsp_o.hit))
  else $error("elm_dcache_snoop: dirty response without a hit");
  // The response follows the B of every write-back of its line in the buffer.
  a_snoop_after_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == SnpRsp) |-> (wbb_match == '0))
  else $error("elm_dcache_snoop: response while a write-back of the line is in the buffer");
  // One tag-parity event per error: the failed ways are dropped with the event.
  a_snoop_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_fire |=> !ev_want_o)
  else $error("elm_dcache_snoop: tag-parity event logged twice");
  // Bound on the write-back buffer wait: after SnpWbbPrio cycles of asking the snoop has
  // priority over dirty victims until it leaves SnpAct.
  a_prio_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_prio_o && !commit |=> wbb_prio_o)
  else $error("elm_dcache_snoop: write-back buffer priority dropped before the entry");
  // A write-back of the line in the buffer at the request (no B in the acceptance cycle or the
  // next, whose B was on AXI by the request's cycle) makes the response hit and dirty, and its
  // SLVERR/DECERR makes it an error, whenever its B comes.
  // Model of the rule: chk_ent_q holds those entries until their B, chk_seen_q and chk_err_q
  // what the response must then say.
  logic [NumWbb-1:0] chk_ent_q, chk_ent_d;
  logic chk_seen_q, chk_seen_d;
  logic chk_err_q, chk_err_d;
  logic chk_acc_q;

  always_comb begin : chk_wb_next
    chk_ent_d  = chk_ent_q & ~wbb_done_i;
    chk_seen_d = chk_acc_q ? (|chk_ent_d) : chk_seen_q;
    chk_err_d  = chk_err_q || (!chk_acc_q && (|(chk_ent_q & wbb_done_i)) && wbb_done_err_i);
    if (req_fire) begin
      for (int unsigned e = 0; e < NumWbb; e++) begin
        chk_ent_d[e] = wbb_busy_i[e] && !wbb_done_i[e] &&
                       (wbb_line_i[e] == snoop_req_i.addr[PAddrWidth-1:SetIdxLsb]);
      end
      chk_seen_d = 1'b0;
      chk_err_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_wb_regs
    if (!rst_ni) begin
      chk_ent_q  <= '0;
      chk_seen_q <= 1'b0;
      chk_err_q  <= 1'b0;
      chk_acc_q  <= 1'b0;
    end else begin
      chk_ent_q  <= chk_ent_d;
      chk_seen_q <= chk_seen_d;
      chk_err_q  <= chk_err_d;
      chk_acc_q  <= req_fire;
    end
  end

  a_wb_at_req_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_rsp_o.rsp_valid && chk_seen_q |-> snoop_rsp_o.hit && snoop_rsp_o.dirty)
  else $error("elm_dcache_snoop: a line in the write-back buffer at the request answered clean");
  a_wb_at_req_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_rsp_o.rsp_valid && chk_err_q |-> (snoop_rsp_o.resp == elm_bus_pkg::SnoopRespError))
  else $error("elm_dcache_snoop: a write-back error of the line at the request answered OKAY");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(snoop_req_i.req_valid))
  else $error("elm_dcache_snoop: unknown request valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_snoop
