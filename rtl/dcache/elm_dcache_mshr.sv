// elm_dcache_mshr: miss status holding registers of the L1 data cache and its refill AXI port.
//
// Function: one MSHR per outstanding line. An allocation (DC2 of a missing lookup) records the
//   line, the way it refills (the victim, already invalidated), the critical 16-byte chunk and,
//   for a dirty victim, the reserved write-back buffer entry. A dirty victim is first read out
//   (evict_req_o/evict_gnt_i); the AR (ID = MSHR index, WRAP, 4 x 16 bytes, critical chunk
//   first) waits while the write-back buffer still holds the same line. Each R beat is sent to
//   the arrays (fill_*_o) in the cycle it is accepted and sets its chunk bit; the last beat also
//   writes the tag and frees the MSHR. A refill that had a bus error before the core took an
//   exception (trap_i) is discarded: from the cycle after the trap its chunks read as not
//   written (lookups wait for the MSHR to finish) and its last beat leaves the line invalid, so
//   the access retried after the trap refetches (one exception per failed refill).
// Latency: allocation visible in busy_o the cycle after alloc_valid_i; AR valid at the earliest
//   two cycles after allocation; a beat is written in its handshake cycle.
// Handshakes: AXI4 AR/R valid/ready on axi_*; R ready is low while the beat's victim is not read
//   out, or a drain writes the same way and bank in that cycle.
module elm_dcache_mshr
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI4 response channels
    localparam int unsigned NumMshrs = Cfg.mshr_entries,
    localparam int unsigned NumWbb = Cfg.wbb_entries,
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(Cfg.dcache_ways),
    localparam int unsigned WbbW = elm_cfg_pkg::idx_width(Cfg.wbb_entries),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Exception ------------------------------------------------------------------------------
    input logic trap_i,  // commit took an exception: discard the refills that failed before it
    // ---- Allocation (DC2) -----------------------------------------------------------------------
    input logic alloc_valid_i,  // allocate alloc_idx_o
    /* verilator lint_off UNUSEDSIGNAL */  // bits below the critical chunk are not needed
    input paddr_t alloc_pa_i,  // address of the missing access
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WayW-1:0] alloc_way_i,  // way to refill (victim)
    input logic alloc_evict_i,  // victim is dirty: read it out
    input logic [WbbW-1:0] alloc_wbb_i,  // WBB entry for the victim
    output logic free_o,  // an MSHR is free
    output mshr_idx_t alloc_idx_o,  // lowest free MSHR
    // ---- State of every MSHR --------------------------------------------------------------------
    output logic [NumMshrs-1:0] busy_o,  // MSHR holds a line
    output logic [NumMshrs-1:0][LineW-1:0] line_o,  // line address (PA[55:6])
    output logic [NumMshrs-1:0][WayW-1:0] way_o,  // way being refilled
    output logic [NumMshrs-1:0][LineBeats-1:0] chunk_done_o,  // chunks written to the array
    output logic [NumMshrs-1:0] err_o,  // a beat had a bus error
    // ---- Victim readout -------------------------------------------------------------------------
    output logic evict_req_o,  // a dirty victim waits
    output logic [SetIdxLsb-1:0] evict_set_o,  // its set
    output logic [WayW-1:0] evict_way_o,  // its way
    output logic [WbbW-1:0] evict_wbb_o,  // WBB entry receiving it
    input logic evict_gnt_i,  // read out this cycle
    // ---- Write-back buffer lines (refill of the same line waits) ------------------------------
    input logic [NumWbb-1:0] wbb_busy_i,  // WBB entry holds a line
    input logic [NumWbb-1:0][LineW-1:0] wbb_line_i,  // its line address
    // ---- Drain write of this cycle --------------------------------------------------------------
    input logic dc3_valid_i,  // a drain writes this cycle
    input logic [WayW-1:0] dc3_way_i,  // its way
    input chunk_t dc3_chunk_i,  // its chunk (bank pair)
    // ---- Fill to the arrays ---------------------------------------------------------------------
    output logic fill_valid_o,  // write a beat this cycle
    output logic [SetIdxLsb-1:0] fill_set_o,  // set
    output logic [WayW-1:0] fill_way_o,  // way
    output chunk_t fill_chunk_o,  // chunk (banks 2c, 2c+1)
    output logic [8*BeatBytes-1:0] fill_data_o,  // beat data
    output logic fill_last_o,  // last beat: tag, valid
    output logic fill_err_o,  // line had a bus error
    output logic fill_drop_o,  // last beat of a discarded refill: the line stays invalid
    output logic [TagWidth-1:0] fill_tag_o,  // tag of the line
    // ---- Refill AXI4 port -----------------------------------------------------------------------
    output axi_req_t axi_req_o,  // AR and R ready
    /* verilator lint_off UNUSEDSIGNAL */  // the refill port uses only AR and R
    input axi_rsp_t axi_rsp_i  // R and AR ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    MshrIdle   = 2'd0,  // free
    MshrAr     = 2'd1,  // AR not yet accepted
    MshrRefill = 2'd2   // waiting for R beats
  } mshr_state_e;

  localparam int unsigned IdxW = elm_cfg_pkg::idx_width(NumMshrs);

  mshr_state_e [NumMshrs-1:0] state_q, state_d;
  logic [NumMshrs-1:0][LineW-1:0] line_q, line_d;
  logic [NumMshrs-1:0][WayW-1:0] way_q, way_d;
  chunk_t [NumMshrs-1:0] crit_q, crit_d;
  chunk_t [NumMshrs-1:0] cnt_q, cnt_d;
  logic [NumMshrs-1:0][LineBeats-1:0] done_q, done_d;
  logic [NumMshrs-1:0] evict_q, evict_d;
  logic [NumMshrs-1:0][WbbW-1:0] wbb_q, wbb_d;
  logic [NumMshrs-1:0] err_q, err_d;
  logic [NumMshrs-1:0] drop_q, drop_d;  // bus error before an exception: discard the refill
  logic ar_sel_valid_q, ar_sel_valid_d;
  logic [IdxW-1:0] ar_sel_q, ar_sel_d;

  logic   [NumMshrs-1:0] free_vec;
  logic   [NumMshrs-1:0] ar_cand;
  logic   [NumMshrs-1:0] evict_cand;
  logic   [    IdxW-1:0] free_idx;
  logic   [    IdxW-1:0] ar_idx;
  logic   [    IdxW-1:0] evict_idx;
  logic                  ar_any;
  logic                  evict_any;
  logic   [    IdxW-1:0] r_idx;
  chunk_t                r_chunk;
  logic                  r_ready;
  logic                  r_fire;
  logic                  ar_fire;

  // ---------------------------------------------------------------------------------------------
  // Selection of a free MSHR, the next AR and the next victim readout
  // ---------------------------------------------------------------------------------------------
  always_comb begin : candidates
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      logic wbb_hold;
      wbb_hold = 1'b0;
      for (int unsigned e = 0; e < NumWbb; e++) begin
        wbb_hold |= wbb_busy_i[e] && (wbb_line_i[e] == line_q[m]);
      end
      free_vec[m]   = (state_q[m] == MshrIdle);
      ar_cand[m]    = (state_q[m] == MshrAr) && !wbb_hold;
      evict_cand[m] = (state_q[m] != MshrIdle) && evict_q[m];
    end
  end

  elm_prio_enc #(
      .N(NumMshrs)
  ) u_free_enc (
      .in_i   (free_vec),
      .idx_o  (free_idx),
      .valid_o(free_o)
  );

  elm_prio_enc #(
      .N(NumMshrs)
  ) u_ar_enc (
      .in_i   (ar_cand),
      .idx_o  (ar_idx),
      .valid_o(ar_any)
  );

  elm_prio_enc #(
      .N(NumMshrs)
  ) u_evict_enc (
      .in_i   (evict_cand),
      .idx_o  (evict_idx),
      .valid_o(evict_any)
  );

  assign alloc_idx_o = mshr_idx_t'(free_idx);

  assign evict_req_o = evict_any;
  assign evict_set_o = line_q[evict_idx][SetIdxLsb-1:0];
  assign evict_way_o = way_q[evict_idx];
  assign evict_wbb_o = wbb_q[evict_idx];

  // ---------------------------------------------------------------------------------------------
  // R channel: the beat's chunk follows the critical chunk (WRAP order)
  // ---------------------------------------------------------------------------------------------
  assign r_idx = axi_rsp_i.r.id[IdxW-1:0];
  assign r_chunk = crit_q[r_idx] + cnt_q[r_idx];

  always_comb begin : r_ready_logic
    r_ready = (state_q[r_idx] == MshrRefill) && !evict_q[r_idx];
    // A drain writing the same way and one of the beat's two banks owns that macro port.
    if (dc3_valid_i && (dc3_way_i == way_q[r_idx]) && (dc3_chunk_i == r_chunk)) begin
      r_ready = 1'b0;
    end
  end

  assign r_fire = axi_rsp_i.r_valid && r_ready;
  assign ar_fire = ar_sel_valid_q && axi_rsp_i.ar_ready;

  assign fill_valid_o = r_fire;
  assign fill_set_o = line_q[r_idx][SetIdxLsb-1:0];
  assign fill_way_o = way_q[r_idx];
  assign fill_chunk_o = r_chunk;
  assign fill_data_o = axi_rsp_i.r.data;
  assign fill_last_o = r_fire && (cnt_q[r_idx] == chunk_t'(LineBeats - 1));
  assign fill_err_o = err_q[r_idx] || axi_rsp_i.r.resp[1];
  // An error registered before the trap's cycle; an error in the beat of that cycle is not yet
  // known to any lookup, so that refill is not covered by the exception and stays poisoned.
  assign fill_drop_o = fill_last_o && (drop_q[r_idx] || (trap_i && err_q[r_idx]));
  assign fill_tag_o = line_q[r_idx][LineW-1:TagLsb-SetIdxLsb];

  // ---------------------------------------------------------------------------------------------
  // AXI request
  // ---------------------------------------------------------------------------------------------
  always_comb begin : axi_out
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_sel_valid_q;
    axi_req_o.ar.id    = elm_bus_pkg::axi_id_t'(ar_sel_q);
    axi_req_o.ar.addr  = {line_q[ar_sel_q], crit_q[ar_sel_q], 4'b0000};
    axi_req_o.ar.len   = 8'(LineBeats - 1);
    axi_req_o.ar.size  = 3'($clog2(BeatBytes));
    axi_req_o.ar.burst = elm_bus_pkg::AxiBurstWrap;
    axi_req_o.ar.cache = elm_bus_pkg::AxiCacheWriteBack;
    axi_req_o.ar.prot  = 3'b010;  // unprivileged, non-secure, data
    axi_req_o.r_ready  = r_ready;
    axi_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : ar_select
    ar_sel_valid_d = ar_sel_valid_q;
    ar_sel_d       = ar_sel_q;
    if (ar_fire) begin
      ar_sel_valid_d = 1'b0;
    end else if (!ar_sel_valid_q && ar_any) begin
      ar_sel_valid_d = 1'b1;
      ar_sel_d       = ar_idx;
    end
  end

  always_comb begin : mshr_next
    state_d = state_q;
    line_d  = line_q;
    way_d   = way_q;
    crit_d  = crit_q;
    cnt_d   = cnt_q;
    done_d  = done_q;
    evict_d = evict_q;
    wbb_d   = wbb_q;
    err_d   = err_q;
    drop_d  = drop_q;
    // The exception covers every refill whose error a lookup may have seen before it.
    if (trap_i) begin
      drop_d = drop_q | err_q;
    end
    if (alloc_valid_i) begin
      state_d[free_idx] = MshrAr;
      line_d[free_idx]  = alloc_pa_i[PAddrWidth-1:SetIdxLsb];
      way_d[free_idx]   = alloc_way_i;
      crit_d[free_idx]  = alloc_pa_i[SetIdxLsb-1:$clog2(BeatBytes)];
      cnt_d[free_idx]   = '0;
      done_d[free_idx]  = '0;
      evict_d[free_idx] = alloc_evict_i;
      wbb_d[free_idx]   = alloc_wbb_i;
      err_d[free_idx]   = 1'b0;
      drop_d[free_idx]  = 1'b0;
    end
    if (evict_gnt_i) begin
      evict_d[evict_idx] = 1'b0;
    end
    if (ar_fire) begin
      state_d[ar_sel_q] = MshrRefill;
    end
    if (r_fire) begin
      cnt_d[r_idx]           = cnt_q[r_idx] + 1'b1;
      done_d[r_idx][r_chunk] = 1'b1;
      err_d[r_idx]           = fill_err_o;
      if (fill_last_o) begin
        state_d[r_idx] = MshrIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q        <= {NumMshrs{MshrIdle}};
      cnt_q          <= '0;
      done_q         <= '0;
      evict_q        <= '0;
      err_q          <= '0;
      drop_q         <= '0;
      ar_sel_valid_q <= 1'b0;
      ar_sel_q       <= '0;
    end else begin
      state_q        <= state_d;
      cnt_q          <= cnt_d;
      done_q         <= done_d;
      evict_q        <= evict_d;
      err_q          <= err_d;
      drop_q         <= drop_d;
      ar_sel_valid_q <= ar_sel_valid_d;
      ar_sel_q       <= ar_sel_d;
    end
  end

  // Line, way, critical chunk and WBB entry load only at allocation.
  always_ff @(posedge clk_i) begin : data_regs
    if (alloc_valid_i) begin
      line_q[free_idx] <= line_d[free_idx];
      way_q[free_idx]  <= way_d[free_idx];
      crit_q[free_idx] <= crit_d[free_idx];
      wbb_q[free_idx]  <= wbb_d[free_idx];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status_out
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      busy_o[m] = (state_q[m] != MshrIdle);
    end
  end

  assign line_o = line_q;
  assign way_o  = way_q;
  // A discarded refill shows no chunk: its lookups and waiting loads wait for it to finish.
  always_comb begin : chunk_out
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      chunk_done_o[m] = drop_q[m] ? '0 : done_q[m];
    end
  end
  assign err_o = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumMshrs < 1 || NumMshrs > MaxMshrs) begin : gen_chk_mshrs
    $fatal(1, "elm_dcache_mshr: Cfg.mshr_entries must be in 1..MaxMshrs");
  end
  if (NumWbb < 1 || NumWbb > MaxWbbEntries) begin : gen_chk_wbb
    $fatal(1, "elm_dcache_mshr: Cfg.wbb_entries must be in 1..MaxWbbEntries");
  end
  if (NumMshrs > Cfg.axi_ids) begin : gen_chk_ids
    $fatal(1, "elm_dcache_mshr: Cfg.mshr_entries must not exceed Cfg.axi_ids");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_o)
  else $error("elm_dcache_mshr: allocation without a free MSHR");
  a_r_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> (32'(r_idx) < NumMshrs) && (state_q[r_idx] == MshrRefill))
  else $error("elm_dcache_mshr: R beat for an MSHR that is not refilling");
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> (axi_rsp_i.r.last == (cnt_q[r_idx] == chunk_t'(LineBeats - 1))))
  else $error("elm_dcache_mshr: RLAST does not match the beat count");
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("elm_dcache_mshr: AR payload changed before ready");
  a_evict_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_gnt_i |-> evict_req_o)
  else $error("elm_dcache_mshr: victim readout granted without a request");
  for (genvar gm = 0; gm < NumMshrs; gm++) begin : gen_chk_line
    for (genvar gn = gm + 1; gn < NumMshrs; gn++) begin : gen_pair
      a_line_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(busy_o[gm] && busy_o[gn] && (line_q[gm] == line_q[gn])))
      else $error("elm_dcache_mshr: two MSHRs hold the same line");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_mshr
