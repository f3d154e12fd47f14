// elm_dcache: L1 data cache, non-blocking, write-back and write-allocate, virtually indexed and
// physically tagged with each way equal to the 4 KiB page (no synonyms: the index lies in the
// page offset).
//
// Function: one lookup port per address pipe, store drains as read-modify-write lookups that
//   write in DC3, MSHRs with same-line merging and early restart, a write-back buffer, the device
//   port, data and tag arrays, the FENCE.I clean sweep, the snoop channel with its holds for AMO
//   windows and A/D locks, the line state and LR/SC reservation, and the readout, reservation and
//   error-event arbiters, one submodule each (doc/units/dcache.rst, "Files"). Here: connections
//   only, and the snoop freeze lifted under a hold. SECDED errors are corrected and scrubbed,
//   double-bit errors in clean lines refetched and in dirty data reported on the load; tag-parity
//   errors invalidate; no write merges into a poisoned line.
// Latency: dc_req_i in AG (cycle t, its page offset drives the arrays), the physical page dc_ppn_i
//   in DC1 (t + 1, tag compare), dc_rsp_o in DC2 (t + 2), drain write in DC3 (t + 3); error
//   events on err_o one cycle after detection.
// Handshakes: the lookup ports have no back-pressure (a lost port is DcConflict); dc_kill_i in
//   DC2 cancels allocation and drain write; device port valid/ready; clean_req_i is a level held
//   until clean_done_o (no lookup meanwhile); snoop request and response valid/ready; AMO window
//   request/grant levels, A/D lock grant in the cycle of the take; AXI4 on the three AXI ports;
//   snoop_inv_o, bus_err_irq_o and the injection fire outputs are one-cycle pulses.
module elm_dcache
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI4 response channels
    parameter type snoop_req_t = elm_bus_pkg::elm_snoop_req_t,  // snoop request (from L2)
    parameter type snoop_rsp_t = elm_bus_pkg::elm_snoop_rsp_t  // snoop response (to L2)
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Lookup ports from the LSU --------------------------------------------------------------
    input dc_req_t [Cfg.num_agus-1:0] dc_req_i,  // AG: lookup request per pipe (PA[11:0])
    input logic [Cfg.num_agus-1:0][TagWidth-1:0] dc_ppn_i,  // DC1: its PA[55:12]
    input logic [Cfg.num_agus-1:0] dc_kill_i,  // DC2: no allocation, no write
    output dc_rsp_t [Cfg.num_agus-1:0] dc_rsp_o,  // DC2: outcome per pipe
    output dc_status_t dc_status_o,  // MSHR state (levels)
    input logic clean_req_i,  // write back every dirty line
    output logic clean_done_o,  // no dirty line, WBB empty
    output dc_snoop_inv_t snoop_inv_o,  // line invalidated by a snoop
    // ---- Snoop holds: AMO window (LSU head sequencer) and A/D lock (walker port) ---------------
    input logic amo_window_i,  // an AMO asks for its read-write window
    output logic amo_window_gnt_o,  // the window is open: snoops wait
    input logic ptw_lock_valid_i,  // the walker port holds its A/D lock
    output logic ptw_lock_gnt_o,  // the lock may be taken now (no snoop open)
    // ---- Device port from the LSU ---------------------------------------------------------------
    input dc_dev_req_t dev_req_i,  // device access (until ready)
    output logic dev_ready_o,  // device port idle
    output dc_dev_rsp_t dev_rsp_o,  // device response (one cycle)
    // ---- AXI4 ports to the bus interface (local IDs from 0) -------------------------------------
    output axi_req_t refill_axi_req_o,  // line refills (AR, R)
    input axi_rsp_t refill_axi_rsp_i,
    output axi_req_t wb_axi_req_o,  // write-backs (AW, W, B)
    input axi_rsp_t wb_axi_rsp_i,
    output axi_req_t dev_axi_req_o,  // device loads and stores
    input axi_rsp_t dev_axi_rsp_i,
    // ---- Snoop channel from the cluster L2 ------------------------------------------------------
    input snoop_req_t snoop_req_i,  // snoop request, rsp ready
    output snoop_rsp_t snoop_rsp_o,  // request ready and response
    // ---- Events and fault injection -------------------------------------------------------------
    output logic bus_err_irq_o,  // write-back error, store into a failed line (imprecise)
    input logic trap_i,  // commit took an exception: drop the refills that failed before it
    output elm_safety_pkg::err_event_t err_o,  // SECDED or tag parity event
    input elm_safety_pkg::inj_req_t inj_tag_i,  // corrupt the next tag written
    input elm_safety_pkg::inj_req_t inj_data_i,  // ... the next data word
    output logic inj_tag_fire_o,  // corrupted tag written now
    output logic inj_data_fire_o  // corrupted word written now
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg);
  localparam int unsigned NumMshrs = Cfg.mshr_entries;
  localparam int unsigned NumWbb = Cfg.wbb_entries;
  localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays);
  localparam int unsigned WbbW = elm_cfg_pkg::idx_width(NumWbb);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned BankW = $clog2(LineWords);
  localparam int unsigned LineW = PAddrWidth - SetIdxLsb;
  localparam int unsigned TagEntryW = TagWidth + 1;  // tag and even parity
  localparam int unsigned PlruW = (NumWays > 1) ? NumWays - 1 : 1;
  localparam int unsigned Last = NumAgus - 1;  // the pipe whose tag copy snoops read

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [NumWays-1:0] way_vec_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [PlruW-1:0] plru_t;

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Line state (elm_dcache_lstate)
  logic [NumSets-1:0][NumWays-1:0] valid;
  logic [NumSets-1:0][NumWays-1:0] dirty;
  logic [NumSets-1:0][NumWays-1:0] poison;
  plru_t [NumSets-1:0] plru;
  logic res_valid;  // LR reservation held
  paddr_t res_addr;  // its address

  // Arrays
  logic [NumAgus-1:0][NumWays-1:0] tag_blk;
  logic stolen;
  logic [NumAgus-1:0][NumWays-1:0][TagEntryW-1:0] tm_rdata;
  logic [NumAgus-1:0][NumWays-1:0] dm_blocked;
  logic [LineWords-1:0][NumWays-1:0][CodeWidth-1:0] dm_rdata;
  code_t [LineWords-1:0] rd_code;

  // MSHR file
  logic mshr_free;
  mshr_idx_t mshr_alloc_idx;
  logic [NumMshrs-1:0] mshr_busy;
  logic [NumMshrs-1:0][LineW-1:0] mshr_line;
  logic [NumMshrs-1:0][WayW-1:0] mshr_way;
  logic [NumMshrs-1:0][LineBeats-1:0] mshr_chunk_done;
  logic [NumMshrs-1:0] mshr_err;
  logic evict_req;
  set_t evict_set;
  way_t evict_way;
  logic [WbbW-1:0] evict_wbb;
  logic evict_gnt;
  logic fill_valid;
  set_t fill_set;
  way_t fill_way;
  chunk_t fill_chunk;
  logic [8*BeatBytes-1:0] fill_data;
  logic fill_last;
  logic fill_err;
  logic fill_drop;
  tag_t fill_tag;

  // Write-back buffer
  logic wbb_free;
  logic [WbbW-1:0] wbb_free_idx;
  logic [NumWbb-1:0] wbb_busy;
  logic [NumWbb-1:0][LineW-1:0] wbb_line;
  logic [NumWbb-1:0] wbb_done;
  logic wbb_done_err;
  logic wbb_bus_err;
  array_err_t wbb_err;
  logic wbb_reserve;
  logic [LineW-1:0] wbb_reserve_line;

  // Line readout (victim, clean sweep, snoop) in flight
  logic rd_gnt;
  set_t rd_set;
  way_t rd_way;
  logic rd_fill;
  logic [WbbW-1:0] rd_fill_wbb;

  // Lookup pipes
  logic [NumAgus-1:0] d1_vld;
  dc_req_t [NumAgus-1:0] d1_req;
  logic [NumAgus-1:0] d1_hit;
  logic [NumAgus-1:0] d1_tag_hit;
  logic [NumAgus-1:0] d1_mshr_only;
  logic [NumAgus-1:0][WayW-1:0] d1_way;
  logic [NumAgus-1:0][CodeWidth-1:0] d1_code;
  logic [NumAgus-1:0] d1_conflict;
  logic [NumAgus-1:0][NumMshrs-1:0] d1_mshr_match;
  logic [NumAgus-1:0] d1_vic_valid;
  logic [NumAgus-1:0][WayW-1:0] d1_vic_way;
  logic [NumAgus-1:0][TagWidth-1:0] d1_vic_tag;
  logic [NumAgus-1:0] d1_poisoned;
  logic [NumAgus-1:0][NumWays-1:0] d1_perr;
  logic [NumAgus-1:0] d1_perr_dirty;
  logic alloc_valid;
  paddr_t alloc_pa;
  way_t alloc_way;
  set_t alloc_set;
  logic alloc_evict;
  tag_t alloc_vic_tag;
  logic [NumAgus-1:0] hit_ok;
  logic [NumAgus-1:0] s2_tag_hit;
  logic [NumAgus-1:0][WayW-1:0] s2_way;
  dc_op_e [NumAgus-1:0] s2_op;
  paddr_t [NumAgus-1:0] s2_pa;
  logic [NumAgus-1:0] sc_clear;
  logic [NumAgus-1:0] inv_valid;
  logic [NumAgus-1:0][SetW-1:0] inv_set;
  logic [NumAgus-1:0][NumWays-1:0] inv_ways;
  logic drain_busy;
  logic poison_drop;
  logic [NumAgus-1:0] pipe_ev_want;
  elm_safety_pkg::err_event_t [NumAgus-1:0] pipe_ev;
  logic dc3_valid;
  logic dc3_scrub;
  set_t dc3_set;
  way_t dc3_way;
  logic [BankW-1:0] dc3_bank;
  code_t dc3_code;
  logic [NumAgus-1:0] ag_fill_hit;

  // Clean sweep
  logic cln_active;
  logic cln_step;
  logic cln_tag_rd;
  set_t cln_set;
  logic cln_reserve;
  way_t cln_reserve_way;
  logic [LineW-1:0] cln_reserve_line;
  logic cln_inv_valid;
  way_vec_t cln_inv_ways;
  logic cln_rd_req;
  way_t cln_rd_way;
  logic [WbbW-1:0] cln_rd_wbb;
  logic cln_gnt;
  logic cln_ev_want;
  elm_safety_pkg::err_event_t cln_ev;
  logic cln_ev_grant;
  logic pipes_idle;

  // Snoop
  logic snp_busy;
  logic snp_tag_req;
  logic snp_tag_steal;
  set_t snp_tag_set;
  logic snp_tag_gnt;
  logic snp_upd_valid;
  set_t snp_upd_set;
  way_vec_t snp_upd_inv;
  way_vec_t snp_upd_clean;
  logic snp_open;
  logic snp_waiting;
  logic snp_held;
  logic snp_frz_open;
  logic [LineW-1:0] snp_line;
  logic snp_resv;
  set_t snp_resv_set;
  way_t snp_resv_way;
  logic snp_rsv_req;
  logic snp_rsv_gnt;
  logic snp_rd_req;
  way_t snp_rd_way;
  logic [WbbW-1:0] snp_rd_wbb;
  logic snp_gnt;
  logic snp_ev_want;
  elm_safety_pkg::err_event_t snp_ev;
  logic snp_ev_grant;
  way_vec_t snp_drop;
  logic snp_wbb_prio;
  logic wbb_free_victim;

  // ---------------------------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------------------------
  elm_dcache_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (dc_req_i),
      .tag_blk_o  (tag_blk),
      .stolen_o   (stolen),
      .fill_last_i(fill_last),
      .fill_set_i (fill_set),
      .fill_way_i (fill_way),
      .fill_tag_i (fill_tag),
      .cln_rd_i   (cln_tag_rd),
      .cln_set_i  (cln_set),
      .snp_req_i  (snp_tag_req),
      .snp_steal_i(snp_tag_steal),
      .snp_set_i  (snp_tag_set),
      .snp_gnt_o  (snp_tag_gnt),
      .rdata_o    (tm_rdata),
      .inj_i      (inj_tag_i),
      .inj_fire_o (inj_tag_fire_o)
  );

  elm_dcache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (dc_req_i),
      .blocked_o   (dm_blocked),
      .dc3_valid_i (dc3_valid),
      .dc3_set_i   (dc3_set),
      .dc3_way_i   (dc3_way),
      .dc3_bank_i  (dc3_bank),
      .dc3_code_i  (dc3_code),
      .fill_valid_i(fill_valid),
      .fill_set_i  (fill_set),
      .fill_way_i  (fill_way),
      .fill_chunk_i(fill_chunk),
      .fill_data_i (fill_data),
      .rd_valid_i  (rd_gnt),
      .rd_set_i    (rd_set),
      .rd_way_i    (rd_way),
      .rd_code_o   (rd_code),
      .rdata_o     (dm_rdata),
      .inj_i       (inj_data_i),
      .inj_fire_o  (inj_data_fire_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Lookup pipes: DC1 per pipe, DC2 and DC3 for all
  // ---------------------------------------------------------------------------------------------
  // A refill completing in AG on the request's set: its tag port was written, so DC1 compares
  // the refill's tag with the page instead (only the page offset is known in AG). A discarded
  // refill leaves its way invalid: no hit.
  always_comb begin : ag_fill_hit_logic
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ag_fill_hit[p] = fill_last && !fill_drop && (fill_set == dc_req_i[p].pa[SetIdxLsb+:SetW]);
    end
  end

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_dc1
    elm_dcache_dc1 #(
        .Cfg(Cfg)
    ) u_dc1 (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (dc_req_i[gp]),
        .blocked_i   (dm_blocked[gp]),
        .tag_blk_i   (tag_blk[gp]),
        .stolen_i    ((gp == Last) && stolen),
        .fill_hit_i  (ag_fill_hit[gp]),
        .fill_way_i  (fill_way),
        .fill_tag_i  (fill_tag),
        .ppn_i       (dc_ppn_i[gp]),
        .tag_rdata_i (tm_rdata[gp]),
        .data_rdata_i(dm_rdata),
        .valid_i     (valid),
        .dirty_i     (dirty),
        .poison_i    (poison),
        .plru_i      (plru),
        .mshr_busy_i (mshr_busy),
        .mshr_line_i (mshr_line),
        .mshr_way_i  (mshr_way),
        .mshr_chunk_i(mshr_chunk_done),
        .mshr_err_i  (mshr_err),
        .snp_resv_i  (snp_resv),
        .snp_set_i   (snp_resv_set),
        .snp_way_i   (snp_resv_way),
        .vld_o       (d1_vld[gp]),
        .req_o       (d1_req[gp]),
        .hit_o       (d1_hit[gp]),
        .tag_hit_o   (d1_tag_hit[gp]),
        .mshr_only_o (d1_mshr_only[gp]),
        .way_o       (d1_way[gp]),
        .code_o      (d1_code[gp]),
        .conflict_o  (d1_conflict[gp]),
        .mshr_match_o(d1_mshr_match[gp]),
        .vic_valid_o (d1_vic_valid[gp]),
        .vic_way_o   (d1_vic_way[gp]),
        .vic_tag_o   (d1_vic_tag[gp]),
        .poisoned_o  (d1_poisoned[gp]),
        .perr_o      (d1_perr[gp]),
        .perr_dirty_o(d1_perr_dirty[gp])
    );
  end

  elm_dcache_dc2 #(
      .Cfg(Cfg)
  ) u_dc2 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .d1_vld_i        (d1_vld),
      .d1_req_i        (d1_req),
      .d1_hit_i        (d1_hit),
      .d1_tag_hit_i    (d1_tag_hit),
      .d1_mshr_only_i  (d1_mshr_only),
      .d1_way_i        (d1_way),
      .d1_code_i       (d1_code),
      .d1_conflict_i   (d1_conflict),
      .d1_mshr_match_i (d1_mshr_match),
      .d1_vic_valid_i  (d1_vic_valid),
      .d1_vic_way_i    (d1_vic_way),
      .d1_vic_tag_i    (d1_vic_tag),
      .d1_poisoned_i   (d1_poisoned),
      .d1_perr_i       (d1_perr),
      .d1_perr_dirty_i (d1_perr_dirty),
      .dc_kill_i       (dc_kill_i),
      .dc_rsp_o        (dc_rsp_o),
      .valid_i         (valid),
      .dirty_i         (dirty),
      .mshr_busy_i     (mshr_busy),
      .mshr_line_i     (mshr_line),
      .mshr_way_i      (mshr_way),
      .mshr_free_i     (mshr_free),
      .mshr_alloc_idx_i(mshr_alloc_idx),
      .wbb_free_i      (wbb_free_victim),
      .res_valid_i     (res_valid),
      .res_addr_i      (res_addr),
      .snp_open_i      (snp_frz_open),
      .snp_line_i      (snp_line),
      .snp_resv_i      (snp_resv),
      .snp_set_i       (snp_resv_set),
      .snp_way_i       (snp_resv_way),
      .snp_drop_i      (snp_drop),
      .ev_busy_i       (wbb_err.valid),
      .alloc_valid_o   (alloc_valid),
      .alloc_pa_o      (alloc_pa),
      .alloc_way_o     (alloc_way),
      .alloc_set_o     (alloc_set),
      .alloc_evict_o   (alloc_evict),
      .alloc_vic_tag_o (alloc_vic_tag),
      .hit_ok_o        (hit_ok),
      .s2_tag_hit_o    (s2_tag_hit),
      .s2_way_o        (s2_way),
      .s2_op_o         (s2_op),
      .s2_pa_o         (s2_pa),
      .sc_clear_o      (sc_clear),
      .inv_valid_o     (inv_valid),
      .inv_set_o       (inv_set),
      .inv_ways_o      (inv_ways),
      .drain_busy_o    (drain_busy),
      .poison_drop_o   (poison_drop),
      .ev_want_o       (pipe_ev_want),
      .ev_o            (pipe_ev),
      .dc3_valid_o     (dc3_valid),
      .dc3_scrub_o     (dc3_scrub),
      .dc3_set_o       (dc3_set),
      .dc3_way_o       (dc3_way),
      .dc3_bank_o      (dc3_bank),
      .dc3_code_o      (dc3_code)
  );

  // ---------------------------------------------------------------------------------------------
  // Line readout, write-back buffer reservation, error events, bus-error interrupt
  // ---------------------------------------------------------------------------------------------
  elm_dcache_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .drain_busy_i      (drain_busy),
      .dc3_valid_i       (dc3_valid),
      .dc3_way_i         (dc3_way),
      .fill_valid_i      (fill_valid),
      .fill_way_i        (fill_way),
      .evict_req_i       (evict_req),
      .evict_set_i       (evict_set),
      .evict_way_i       (evict_way),
      .evict_wbb_i       (evict_wbb),
      .evict_gnt_o       (evict_gnt),
      .cln_rd_req_i      (cln_rd_req),
      .cln_set_i         (cln_set),
      .cln_rd_way_i      (cln_rd_way),
      .cln_rd_wbb_i      (cln_rd_wbb),
      .cln_gnt_o         (cln_gnt),
      .snp_rd_req_i      (snp_rd_req),
      .snp_set_i         (snp_upd_set),
      .snp_rd_way_i      (snp_rd_way),
      .snp_rd_wbb_i      (snp_rd_wbb),
      .snp_gnt_o         (snp_gnt),
      .rd_gnt_o          (rd_gnt),
      .rd_set_o          (rd_set),
      .rd_way_o          (rd_way),
      .rd_fill_o         (rd_fill),
      .rd_fill_wbb_o     (rd_fill_wbb),
      .wbb_free_i        (wbb_free),
      .alloc_evict_i     (alloc_valid && alloc_evict),
      .alloc_vic_line_i  ({alloc_vic_tag, alloc_set}),
      .cln_reserve_i     (cln_reserve),
      .cln_reserve_line_i(cln_reserve_line),
      .snp_rsv_req_i     (snp_rsv_req),
      .snp_line_i        (snp_line),
      .snp_rsv_gnt_o     (snp_rsv_gnt),
      .wbb_reserve_o     (wbb_reserve),
      .wbb_reserve_line_o(wbb_reserve_line),
      .wbb_err_i         (wbb_err),
      .pipe_ev_want_i    (pipe_ev_want),
      .pipe_ev_i         (pipe_ev),
      .snp_ev_want_i     (snp_ev_want),
      .snp_ev_i          (snp_ev),
      .snp_ev_grant_o    (snp_ev_grant),
      .cln_ev_want_i     (cln_ev_want),
      .cln_ev_i          (cln_ev),
      .cln_ev_grant_o    (cln_ev_grant),
      .err_o             (err_o),
      .wbb_bus_err_i     (wbb_bus_err),
      .poison_drop_i     (poison_drop),
      .bus_err_irq_o     (bus_err_irq_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Clean sweep and snoop
  // ---------------------------------------------------------------------------------------------
  always_comb begin : idle_check
    pipes_idle = !dc3_valid && !drain_busy;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      pipes_idle &= !d1_vld[p] && !dc_req_i[p].valid && !dc_rsp_o[p].valid;
    end
  end

  elm_dcache_clean #(
      .Cfg(Cfg)
  ) u_clean (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clean_req_i   (clean_req_i),
      .clean_done_o  (clean_done_o),
      .pipes_idle_i  (pipes_idle),
      .snp_busy_i    (snp_busy),
      .active_o      (cln_active),
      .step_o        (cln_step),
      .look0_i       (dc_req_i[0].valid),
      .fill_last_i   (fill_last),
      .tag_rd_o      (cln_tag_rd),
      .set_o         (cln_set),
      .tag_rdata_i   (tm_rdata[0]),
      .valid_i       (valid),
      .dirty_i       (dirty),
      .reserve_o     (cln_reserve),
      .reserve_way_o (cln_reserve_way),
      .reserve_line_o(cln_reserve_line),
      .inv_valid_o   (cln_inv_valid),
      .inv_ways_o    (cln_inv_ways),
      .wbb_free_i    (wbb_free),
      .wbb_free_idx_i(wbb_free_idx),
      .alloc_evict_i (alloc_valid && alloc_evict),
      .wbb_empty_i   ((wbb_busy == '0) && !evict_req),
      .rd_req_o      (cln_rd_req),
      .rd_way_o      (cln_rd_way),
      .rd_wbb_o      (cln_rd_wbb),
      .rd_gnt_i      (cln_gnt),
      .ev_want_o     (cln_ev_want),
      .ev_o          (cln_ev),
      .ev_grant_i    (cln_ev_grant)
  );

  elm_dcache_snoop #(
      .Cfg        (Cfg),
      .snoop_req_t(snoop_req_t),
      .snoop_rsp_t(snoop_rsp_t)
  ) u_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snoop_req_i   (snoop_req_i),
      .snoop_rsp_o   (snoop_rsp_o),
      .held_i        (snp_held),
      .cln_step_i    (cln_step),
      .mshr_busy_i   (mshr_busy),
      .mshr_line_i   (mshr_line),
      .busy_o        (snp_busy),
      .waiting_o     (snp_waiting),
      .tag_req_o     (snp_tag_req),
      .tag_steal_o   (snp_tag_steal),
      .tag_set_o     (snp_tag_set),
      .tag_gnt_i     (snp_tag_gnt),
      .tag_rdata_i   (tm_rdata[Last]),
      .valid_i       (valid),
      .dirty_i       (dirty),
      .dc3_valid_i   (dc3_valid),
      .dc3_scrub_i   (dc3_scrub),
      .dc3_set_i     (dc3_set),
      .dc3_way_i     (dc3_way),
      .drop_o        (snp_drop),
      .upd_valid_o   (snp_upd_valid),
      .upd_set_o     (snp_upd_set),
      .upd_inv_o     (snp_upd_inv),
      .upd_clean_o   (snp_upd_clean),
      .open_o        (snp_open),
      .line_o        (snp_line),
      .resv_o        (snp_resv),
      .resv_set_o    (snp_resv_set),
      .resv_way_o    (snp_resv_way),
      .snoop_inv_o   (snoop_inv_o),
      .wbb_busy_i    (wbb_busy),
      .wbb_line_i    (wbb_line),
      .wbb_done_i    (wbb_done),
      .wbb_done_err_i(wbb_done_err),
      .wbb_free_idx_i(wbb_free_idx),
      .wbb_prio_o    (snp_wbb_prio),
      .rsv_req_o     (snp_rsv_req),
      .rsv_gnt_i     (snp_rsv_gnt),
      .rd_req_o      (snp_rd_req),
      .rd_way_o      (snp_rd_way),
      .rd_wbb_o      (snp_rd_wbb),
      .rd_gnt_i      (snp_gnt),
      .ev_want_o     (snp_ev_want),
      .ev_o          (snp_ev),
      .ev_grant_i    (snp_ev_grant)
  );

  // Snoop holds: while an AMO window is open or the walker port holds its A/D lock, the open
  // snoop waits before its tag read, and its freeze of writes and allocations is lifted so that
  // the hold's own write is performed (the snoop's ordering point comes after the hold).
  elm_dcache_hold u_hold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .snp_open_i      (snp_open),
      .snp_waiting_i   (snp_waiting),
      .held_o          (snp_held),
      .amo_window_i    (amo_window_i),
      .amo_window_gnt_o(amo_window_gnt_o),
      .ptw_lock_gnt_o  (ptw_lock_gnt_o),
      .ptw_lock_valid_i(ptw_lock_valid_i)
  );

  assign snp_frz_open = snp_open && !snp_held;

  // ---------------------------------------------------------------------------------------------
  // Valid, dirty, poison and pseudo-LRU bits, LR/SC reservation
  // ---------------------------------------------------------------------------------------------
  elm_dcache_lstate #(
      .Cfg(Cfg)
  ) u_lstate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .trap_i           (trap_i),
      .alloc_valid_i    (alloc_valid),
      .alloc_set_i      (alloc_set),
      .alloc_way_i      (alloc_way),
      .fill_last_i      (fill_last),
      .fill_set_i       (fill_set),
      .fill_way_i       (fill_way),
      .fill_err_i       (fill_err),
      .fill_drop_i      (fill_drop),
      .mshr_busy_i      (mshr_busy),
      .mshr_line_i      (mshr_line),
      .hit_ok_i         (hit_ok),
      .s2_tag_hit_i     (s2_tag_hit),
      .s2_way_i         (s2_way),
      .s2_op_i          (s2_op),
      .s2_pa_i          (s2_pa),
      .sc_clear_i       (sc_clear),
      .inv_valid_i      (inv_valid),
      .inv_set_i        (inv_set),
      .inv_ways_i       (inv_ways),
      .dc3_valid_i      (dc3_valid),
      .dc3_scrub_i      (dc3_scrub),
      .dc3_set_i        (dc3_set),
      .dc3_way_i        (dc3_way),
      .cln_reserve_i    (cln_reserve),
      .cln_set_i        (cln_set),
      .cln_reserve_way_i(cln_reserve_way),
      .cln_inv_valid_i  (cln_inv_valid),
      .cln_inv_ways_i   (cln_inv_ways),
      .snp_upd_valid_i  (snp_upd_valid),
      .snp_upd_set_i    (snp_upd_set),
      .snp_upd_inv_i    (snp_upd_inv),
      .snp_upd_clean_i  (snp_upd_clean),
      .valid_o          (valid),
      .dirty_o          (dirty),
      .poison_o         (poison),
      .plru_o           (plru),
      .res_valid_o      (res_valid),
      .res_addr_o       (res_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Miss handling, write-back buffer and device port
  // ---------------------------------------------------------------------------------------------
  elm_dcache_mshr #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mshr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .trap_i       (trap_i),
      .alloc_valid_i(alloc_valid),
      .alloc_pa_i   (alloc_pa),
      .alloc_way_i  (alloc_way),
      .alloc_evict_i(alloc_evict),
      .alloc_wbb_i  (wbb_free_idx),
      .free_o       (mshr_free),
      .alloc_idx_o  (mshr_alloc_idx),
      .busy_o       (mshr_busy),
      .line_o       (mshr_line),
      .way_o        (mshr_way),
      .chunk_done_o (mshr_chunk_done),
      .err_o        (mshr_err),
      .evict_req_o  (evict_req),
      .evict_set_o  (evict_set),
      .evict_way_o  (evict_way),
      .evict_wbb_o  (evict_wbb),
      .evict_gnt_i  (evict_gnt),
      .wbb_busy_i   (wbb_busy),
      .wbb_line_i   (wbb_line),
      .dc3_valid_i  (dc3_valid),
      .dc3_way_i    (dc3_way),
      .dc3_chunk_i  (chunk_t'(dc3_bank[BankW-1:1])),
      .fill_valid_o (fill_valid),
      .fill_set_o   (fill_set),
      .fill_way_o   (fill_way),
      .fill_chunk_o (fill_chunk),
      .fill_data_o  (fill_data),
      .fill_last_o  (fill_last),
      .fill_err_o   (fill_err),
      .fill_drop_o  (fill_drop),
      .fill_tag_o   (fill_tag),
      .axi_req_o    (refill_axi_req_o),
      .axi_rsp_i    (refill_axi_rsp_i)
  );

  elm_dcache_wbb #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(wbb_reserve),
      .reserve_line_i (wbb_reserve_line),
      .free_o         (wbb_free),
      .free_idx_o     (wbb_free_idx),
      .fill_valid_i   (rd_fill),
      .fill_idx_i     (rd_fill_wbb),
      .fill_code_i    (rd_code),
      .busy_o         (wbb_busy),
      .line_o         (wbb_line),
      .done_o         (wbb_done),
      .done_err_o     (wbb_done_err),
      .bus_err_o      (wbb_bus_err),
      .err_o          (wbb_err),
      .axi_req_o      (wb_axi_req_o),
      .axi_rsp_i      (wb_axi_rsp_i)
  );

  elm_dcache_dev #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dev (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dev_req_i),
      .ready_o  (dev_ready_o),
      .rsp_o    (dev_rsp_o),
      .axi_req_o(dev_axi_req_o),
      .axi_rsp_i(dev_axi_rsp_i)
  );

  // A snoop that has asked for a write-back buffer entry for SnpWbbPrio cycles gets the next
  // free one: misses with a dirty victim see no free entry meanwhile (DcNoMshr). From registers.
  assign wbb_free_victim        = wbb_free && !snp_wbb_prio;

  assign dc_status_o.busy       = MaxMshrs'(mshr_busy);
  assign dc_status_o.mshr_avail = mshr_free && wbb_free_victim;

  always_comb begin : status_chunks
    dc_status_o.chunk_done = '0;
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      dc_status_o.chunk_done[m] = mshr_chunk_done[m];
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWays * 4096 != Cfg.dcache_bytes) begin : gen_chk_way_size
    $fatal(1, "elm_dcache: each way must be 4 KiB (rule against synonyms)");
  end
  if (NumSets != 64 || Cfg.line_bytes != LineBytes) begin : gen_chk_geometry
    $fatal(1, "elm_dcache: 64 sets of 64-byte lines are required");
  end
  if (NumWays < 2 || !elm_cfg_pkg::is_pow2(NumWays)) begin : gen_chk_ways
    $fatal(1, "elm_dcache: Cfg.dcache_ways must be a power of two, at least 2");
  end
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_dcache: Cfg.num_agus must be in 1..MaxAgus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid |-> !(fill_valid && (fill_set == alloc_set) && (fill_way == alloc_way)))
  else $error("elm_dcache: victim chosen in a way being refilled");
  a_fill_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid |-> !valid[fill_set][fill_way])
  else $error("elm_dcache: refill into a valid way");
  a_snoop_clean_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((cln_step || cln_tag_rd) && snp_busy))
  else $error("elm_dcache: clean sweep and snoop act on lines at once");
  a_no_lookup_in_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cln_active && clean_req_i |-> !(|d1_vld))
  else $error("elm_dcache: lookup during the clean sweep");
  // One exception per failed refill: from the cycle after an exception, no lookup is answered
  // poisoned for a refill whose bus error came before it, neither through the chunks of the
  // refilling MSHR nor through the line it completes. Model of the rule: chk_failed_q marks the
  // MSHRs whose error was registered in the trap's cycle, chk_line_q the ways poisoned then and
  // the ways those MSHRs complete; a new allocation of a way clears its mark.
  logic [NumMshrs-1:0] chk_failed_q, chk_failed_d;
  logic [NumSets-1:0][NumWays-1:0] chk_line_q, chk_line_d;

  always_comb begin : chk_failed_next
    chk_line_d = chk_line_q;
    if (trap_i) chk_line_d = chk_line_d | (valid & poison);
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      logic failed;
      failed = chk_failed_q[m] || (trap_i && mshr_err[m]);
      chk_failed_d[m] = mshr_busy[m] && failed;
      // The MSHR of this cycle's last beat: the one refilling that set and way.
      if (fill_last && mshr_busy[m] && (mshr_line[m][SetW-1:0] == fill_set) &&
          (mshr_way[m] == fill_way) && failed) begin
        chk_line_d[fill_set][fill_way] = 1'b1;
      end
    end
    if (alloc_valid) chk_line_d[alloc_set][alloc_way] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_failed_regs
    if (!rst_ni) begin
      chk_failed_q <= '0;
      chk_line_q   <= '0;
    end else begin
      chk_failed_q <= chk_failed_d;
      chk_line_q   <= chk_line_d;
    end
  end

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_poison_trap
    a_no_poison_after_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      d1_vld[gp] && d1_poisoned[gp] |->
        !chk_line_q[d1_req[gp].pa[SetIdxLsb+:SetW]][d1_way[gp]] &&
        ((d1_mshr_match[gp] & chk_failed_q) == '0))
    else
      $error("elm_dcache: poisoned answer after the exception for a refill that failed before it");
  end

  a_snoop_inv_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(snoop_inv_o.valid))
  else $error("elm_dcache: unknown snoop invalidation valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache
