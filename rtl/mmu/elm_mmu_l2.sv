// elm_mmu_l2: shared second level of address translation: L2 TLB, walk cache and walkers.
//
// Function: accepts the miss requests of the instruction and data micro-TLBs (round robin),
//   one per cycle when a walker is idle and the L2 TLB probe sequence is free, starts the
//   probe and hands the request to the lowest idle walker (elm_mmu_walker). Arbitrates the
//   walkers on the walker port (round robin, held until taken), the L2 TLB fill and the walk
//   cache insert (lowest walker first) and the refill of each side (lowest walker first).
//   SFENCE.VMA: flash-clears the L2 TLB (all, or every non-global entry) or runs an
//   invalidating probe of the address, clears the walk cache and marks every walk stale; no
//   request is accepted until the invalidation is done. A request accepted while translation
//   is off, or queued across a change of satp, answers Retry without a PTE read.
// Latency: L2 hit: refill 6 cycles after acceptance; miss: plus the walk.
// Handshakes: itlb_req_i/dtlb_req_i valid/ready; one refill per accepted request on the side's
//   refill port (one cycle); ptw_req_o valid/ready with the payload held; ptw_rsp_i one cycle,
//   any order, tagged by walker.
module elm_mmu_l2
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic           clk_i,          // core clock
    input  logic           rst_ni,         // asynchronous reset, active low
    // ---- Control -------------------------------------------------------------------------------
    input  mmu_ctrl_t      ctrl_i,         // privilege, satp, mstatus, PMP
    input  logic           satp_change_i,  // satp differs from the last cycle's (elm_mmu)
    input  sfence_req_t    sfence_i,       // SFENCE.VMA retires
    // ---- Instruction micro-TLB -----------------------------------------------------------------
    input  utlb_miss_req_t itlb_req_i,     // walk request
    output logic           itlb_ready_o,   // request accepted
    output utlb_refill_t   itlb_refill_o,  // answer
    // ---- Data micro-TLB ------------------------------------------------------------------------
    input  utlb_miss_req_t dtlb_req_i,     // walk request
    output logic           dtlb_ready_o,   // request accepted
    output utlb_refill_t   dtlb_refill_o,  // answer
    // ---- Walker port (D-cache) -----------------------------------------------------------------
    output ptw_req_t       ptw_req_o,      // PTE read or A/D compare-and-set
    input  logic           ptw_ready_i,    // request taken
    input  ptw_rsp_t       ptw_rsp_i,      // response
    // ---- Fault injection and errors ------------------------------------------------------------
    input  mmu_inj_t       l2tlb_inj_i,    // injection into the next L2 TLB fill
    output logic           l2tlb_fire_o,   // that fill is stored corrupted
    input  mmu_inj_t       wc_inj_i,       // injection into the next walk cache insert
    output logic           wc_fire_o,      // that insert is stored corrupted
    output array_err_t     err_o,          // L2 TLB way found in error
    output array_err_t     wc_err_o,       // walk cache entry found in error
    // ---- Status --------------------------------------------------------------------------------
    output logic           busy_o          // a walk or an invalidation is in progress
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumWalkers = Cfg.num_walkers;
  localparam int unsigned WkIdxWidth = elm_cfg_pkg::idx_width(NumWalkers);
  localparam int unsigned WayIdxWidth = elm_cfg_pkg::idx_width(Cfg.l2tlb_ways);
  localparam int unsigned NumSides = 2;  // instruction, data

  typedef logic [WkIdxWidth-1:0] wk_idx_t;
  typedef logic [WayIdxWidth-1:0] way_t;
  typedef logic [NumWalkers-1:0] wk_vec_t;

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Walkers
  wk_vec_t                            wk_idle;
  wk_vec_t                            wk_start;
  wk_vec_t                            wk_probe_done;
  vpn_t         [NumWalkers-1:0]      wk_wc_vpn;
  asid_t        [NumWalkers-1:0]      wk_wc_asid;
  logic         [NumWalkers-1:0]      wc_hit;
  logic         [NumWalkers-1:0][1:0] wc_level;
  ppn_t         [NumWalkers-1:0]      wc_ppn;
  logic         [NumWalkers-1:0]      wc_g;
  wk_vec_t                            wk_wc_insert;
  wk_vec_t                            wk_wc_to_l0;
  wk_vec_t                            wk_wc_g;
  ppn_t         [NumWalkers-1:0]      wk_wc_ppn;
  ptw_req_t     [NumWalkers-1:0]      wk_ptw_req;
  wk_vec_t                            wk_ptw_ready;
  wk_vec_t                            wk_fill_valid;
  tlb_entry_t   [NumWalkers-1:0]      wk_fill_entry;
  wk_vec_t                            wk_fill_way_valid;
  way_t         [NumWalkers-1:0]      wk_fill_way;
  wk_vec_t                            wk_fill_ready;
  utlb_refill_t [NumWalkers-1:0]      wk_refill;
  wk_vec_t                            wk_refill_side;
  wk_vec_t                            wk_refill_ready;

  // L2 TLB
  logic                               l2_start;
  logic                               l2_inval;
  vpn_t                               l2_vpn;
  asid_t                              l2_asid;
  logic                               l2_busy;
  logic                               l2_done;
  logic                               l2_hit;
  tlb_entry_t                         l2_entry;
  way_t                               l2_way;
  logic                               l2_fill_valid;
  tlb_entry_t                         l2_fill_entry;
  logic                               l2_fill_way_valid;
  way_t                               l2_fill_way;
  logic                               l2_fill_ready;
  logic                               l2_flush_all;
  logic                               l2_flush_nonglobal;

  // ---------------------------------------------------------------------------------------------
  // SFENCE.VMA with an address: invalidating probe when the sequence is free
  // ---------------------------------------------------------------------------------------------
  logic                               sf_pend_q;
  logic                               sf_pend_d;
  vpn_t                               sf_vpn_q;
  asid_t                              sf_asid_q;
  logic                               sf_asid_only_q;
  logic                               sf_start;
  logic                               sf_load;

  assign sf_start = sf_pend_q && !l2_busy && !l2_fill_valid;
  assign sf_load  = sfence_i.valid && sfence_i.rs1_nz && !sf_pend_q;

  always_comb begin : sfence_next
    sf_pend_d = sf_pend_q;
    if (sf_start) sf_pend_d = 1'b0;
    if (sf_load) sf_pend_d = 1'b1;
  end

  // A second address fence while one waits clears the whole L2 TLB instead.
  assign l2_flush_all = sfence_i.valid && ((!sfence_i.rs1_nz && !sfence_i.rs2_nz) ||
                                           (sfence_i.rs1_nz && sf_pend_q));
  assign l2_flush_nonglobal = sfence_i.valid && !sfence_i.rs1_nz && sfence_i.rs2_nz;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sfence_ctrl_regs
    if (!rst_ni) sf_pend_q <= 1'b0;
    else sf_pend_q <= sf_pend_d;
  end

  always_ff @(posedge clk_i) begin : sfence_data_regs
    if (sf_load) begin
      sf_vpn_q       <= sfence_i.vaddr[PageOffsetWidth+:VpnWidth];
      sf_asid_q      <= sfence_i.asid;
      sf_asid_only_q <= sfence_i.rs2_nz;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request acceptance
  // ---------------------------------------------------------------------------------------------
  logic           [NumSides-1:0] side_req;
  logic           [NumSides-1:0] side_gnt;
  logic                          side_idx;
  logic                          side_any;
  logic                          can_accept;
  logic                          accept;
  wk_idx_t                       free_wk;
  logic                          free_any;
  utlb_miss_req_t                acc_req;

  assign side_req = {dtlb_req_i.valid, itlb_req_i.valid};

  elm_rr_arb #(
      .N(NumSides)
  ) u_side_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (side_req),
      .advance_i(accept),
      .gnt_o    (side_gnt),
      .gnt_idx_o(side_idx),
      .valid_o  (side_any)
  );

  always_comb begin : free_walker
    free_any = 1'b0;
    free_wk  = '0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      if (wk_idle[w] && !free_any) begin
        free_any = 1'b1;
        free_wk  = wk_idx_t'(w);
      end
    end
  end

  assign can_accept   = free_any && !l2_busy && !l2_fill_valid && !sf_pend_q && !sfence_i.valid;
  assign accept       = can_accept && side_any;
  assign itlb_ready_o = can_accept && side_gnt[0];
  assign dtlb_ready_o = can_accept && side_gnt[1];
  assign acc_req      = side_idx ? dtlb_req_i : itlb_req_i;

  always_comb begin : start_walker
    wk_start = '0;
    if (accept) wk_start[free_wk] = 1'b1;
  end

  // Translation context: a request accepted while translation is off for its side (satp.MODE
  // Bare, or the effective privilege M), or queued across a change of satp (mode, ASID, root),
  // is answered Retry without reading a page table and fills nothing; the requester looks up
  // again in the current context. A walk already accepted keeps the context it captured (its
  // entries carry that ASID) and is made stale only by SFENCE.VMA.
  logic                acc_bare;  // translation is off for the side being accepted
  logic                acc_stale;  // the accepted request is answered Retry, reads nothing
  logic [NumSides-1:0] pend_stale_q;  // the side's offered request was there at a change
  logic [NumSides-1:0] pend_stale_d;
  logic                wk_stale;  // every walk in flight becomes stale (SFENCE.VMA)

  assign acc_bare  = !ctrl_i.sv39 || (eff_priv(ctrl_i, !side_idx) == PrivM);
  // Queued across a change: marked in its miss slot (elm_utlb), offered in the cycle of the
  // change (held until ready, so it is the same request later), or accepted in that cycle.
  assign acc_stale = acc_bare || acc_req.stale || pend_stale_q[side_idx] || satp_change_i;
  assign wk_stale  = sfence_i.valid;

  always_comb begin : pend_stale_next
    for (int unsigned s = 0; s < NumSides; s++) begin
      pend_stale_d[s] = side_req[s] && !(accept && (side_idx == 1'(s))) &&
                        (pend_stale_q[s] || satp_change_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pend_stale_regs
    if (!rst_ni) begin
      pend_stale_q <= '0;
    end else begin
      pend_stale_q <= pend_stale_d;
    end
  end

  // Probe owner: the walker whose request started the running probe.
  logic    owner_walk_q;  // the running probe belongs to a walker (not SFENCE.VMA)
  wk_idx_t owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : owner_regs
    if (!rst_ni) begin
      owner_walk_q <= 1'b0;
      owner_q      <= '0;
    end else if (accept || sf_start) begin
      owner_walk_q <= accept;
      owner_q      <= free_wk;
    end
  end

  always_comb begin : probe_route
    wk_probe_done = '0;
    if (l2_done && owner_walk_q) wk_probe_done[owner_q] = 1'b1;
  end

  assign l2_start = accept || sf_start;
  assign l2_inval = sf_start;
  assign l2_vpn   = sf_start ? sf_vpn_q : acc_req.vpn;
  assign l2_asid  = sf_start ? sf_asid_q : ctrl_i.asid;

  // ---------------------------------------------------------------------------------------------
  // L2 TLB and walk cache
  // ---------------------------------------------------------------------------------------------
  elm_mmu_l2tlb #(
      .Cfg(Cfg)
  ) u_l2tlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .probe_start_i    (l2_start),
      .probe_inval_i    (l2_inval),
      .probe_vpn_i      (l2_vpn),
      .probe_asid_i     (l2_asid),
      .probe_asid_only_i(sf_asid_only_q),
      .probe_busy_o     (l2_busy),
      .probe_done_o     (l2_done),
      .probe_hit_o      (l2_hit),
      .probe_entry_o    (l2_entry),
      .probe_way_o      (l2_way),
      .fill_valid_i     (l2_fill_valid),
      .fill_entry_i     (l2_fill_entry),
      .fill_way_valid_i (l2_fill_way_valid),
      .fill_way_i       (l2_fill_way),
      .fill_ready_o     (l2_fill_ready),
      .flush_all_i      (l2_flush_all),
      .flush_nonglobal_i(l2_flush_nonglobal),
      .inj_i            (l2tlb_inj_i),
      .inj_fire_o       (l2tlb_fire_o),
      .err_o            (err_o)
  );

  // Walk cache insert: lowest walker first (a lost insert only costs a later walk).
  logic    wc_ins_valid;
  wk_idx_t wc_ins_idx;

  always_comb begin : wc_insert_select
    wc_ins_valid = 1'b0;
    wc_ins_idx   = '0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      if (wk_wc_insert[w] && !wc_ins_valid) begin
        wc_ins_valid = 1'b1;
        wc_ins_idx   = wk_idx_t'(w);
      end
    end
  end

  elm_mmu_walk_cache #(
      .Cfg       (Cfg),
      .NumLookups(NumWalkers)
  ) u_walk_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_vpn_i  (wk_wc_vpn),
      .lookup_asid_i (wk_wc_asid),
      .lookup_hit_o  (wc_hit),
      .lookup_level_o(wc_level),
      .lookup_ppn_o  (wc_ppn),
      .lookup_g_o    (wc_g),
      .insert_valid_i(wc_ins_valid),
      .insert_to_l0_i(wk_wc_to_l0[wc_ins_idx]),
      .insert_vpn_i  (wk_wc_vpn[wc_ins_idx]),
      .insert_asid_i (wk_wc_asid[wc_ins_idx]),
      .insert_g_i    (wk_wc_g[wc_ins_idx]),
      .insert_ppn_i  (wk_wc_ppn[wc_ins_idx]),
      .sfence_i      (sfence_i),
      .inj_i         (wc_inj_i),
      .inj_fire_o    (wc_fire_o),
      .err_o         (wc_err_o)
  );

  // L2 TLB fill: lowest walker first.
  wk_idx_t fill_idx;

  always_comb begin : fill_select
    fill_idx      = '0;
    l2_fill_valid = 1'b0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      if (wk_fill_valid[w] && !l2_fill_valid) begin
        l2_fill_valid = 1'b1;
        fill_idx      = wk_idx_t'(w);
      end
    end
  end

  assign l2_fill_entry     = wk_fill_entry[fill_idx];
  assign l2_fill_way_valid = wk_fill_way_valid[fill_idx];
  assign l2_fill_way       = wk_fill_way[fill_idx];

  always_comb begin : fill_ready_route
    wk_fill_ready = '0;
    wk_fill_ready[fill_idx] = l2_fill_valid && l2_fill_ready;
  end

  // ---------------------------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------------------------
  for (genvar gw = 0; gw < NumWalkers; gw++) begin : gen_walker
    elm_mmu_walker #(
        .Cfg     (Cfg),
        .WalkerId(gw)
    ) u_walker (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ctrl_i           (ctrl_i),
        .stale_i          (wk_stale),
        .start_stale_i    (acc_stale),
        .start_i          (wk_start[gw]),
        .req_i            (acc_req),
        .side_i           (side_idx),
        .idle_o           (wk_idle[gw]),
        .probe_done_i     (wk_probe_done[gw]),
        .probe_hit_i      (l2_hit),
        .probe_entry_i    (l2_entry),
        .probe_way_i      (l2_way),
        .wc_vpn_o         (wk_wc_vpn[gw]),
        .wc_asid_o        (wk_wc_asid[gw]),
        .wc_hit_i         (wc_hit[gw]),
        .wc_level_i       (wc_level[gw]),
        .wc_ppn_i         (wc_ppn[gw]),
        .wc_g_i           (wc_g[gw]),
        .wc_insert_o      (wk_wc_insert[gw]),
        .wc_insert_to_l0_o(wk_wc_to_l0[gw]),
        .wc_insert_g_o    (wk_wc_g[gw]),
        .wc_insert_ppn_o  (wk_wc_ppn[gw]),
        .ptw_req_o        (wk_ptw_req[gw]),
        .ptw_ready_i      (wk_ptw_ready[gw]),
        .ptw_rsp_i        (ptw_rsp_i),
        .fill_valid_o     (wk_fill_valid[gw]),
        .fill_entry_o     (wk_fill_entry[gw]),
        .fill_way_valid_o (wk_fill_way_valid[gw]),
        .fill_way_o       (wk_fill_way[gw]),
        .fill_ready_i     (wk_fill_ready[gw]),
        .refill_o         (wk_refill[gw]),
        .refill_side_o    (wk_refill_side[gw]),
        .refill_ready_i   (wk_refill_ready[gw])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Walker port: round robin, the granted walker held until its request is taken
  // ---------------------------------------------------------------------------------------------
  wk_vec_t ptw_rq;
  wk_vec_t ptw_gnt;
  wk_idx_t ptw_gnt_idx;
  logic    ptw_any;
  logic    ptw_hold_q;
  wk_idx_t ptw_hold_idx_q;
  wk_idx_t ptw_sel;
  logic    ptw_fire;

  always_comb begin : ptw_requests
    for (int unsigned w = 0; w < NumWalkers; w++) ptw_rq[w] = wk_ptw_req[w].valid;
  end

  elm_rr_arb #(
      .N(NumWalkers)
  ) u_ptw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ptw_rq),
      .advance_i(ptw_fire),
      .gnt_o    (ptw_gnt),
      .gnt_idx_o(ptw_gnt_idx),
      .valid_o  (ptw_any)
  );

  assign ptw_sel   = ptw_hold_q ? ptw_hold_idx_q : ptw_gnt_idx;
  assign ptw_req_o = wk_ptw_req[ptw_sel];
  assign ptw_fire  = ptw_req_o.valid && ptw_ready_i;

  always_comb begin : ptw_ready_route
    wk_ptw_ready = '0;
    wk_ptw_ready[ptw_sel] = ptw_ready_i && ptw_req_o.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ptw_hold_regs
    if (!rst_ni) begin
      ptw_hold_q     <= 1'b0;
      ptw_hold_idx_q <= '0;
    end else begin
      ptw_hold_q     <= ptw_req_o.valid && !ptw_ready_i;
      ptw_hold_idx_q <= ptw_sel;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refill of each side: lowest walker first
  // ---------------------------------------------------------------------------------------------
  always_comb begin : refill_select
    logic    found_i;
    logic    found_d;
    wk_idx_t idx_i;
    wk_idx_t idx_d;
    found_i = 1'b0;
    found_d = 1'b0;
    idx_i   = '0;
    idx_d   = '0;
    for (int unsigned w = 0; w < NumWalkers; w++) begin
      if (wk_refill[w].valid && !wk_refill_side[w] && !found_i) begin
        found_i = 1'b1;
        idx_i   = wk_idx_t'(w);
      end
      if (wk_refill[w].valid && wk_refill_side[w] && !found_d) begin
        found_d = 1'b1;
        idx_d   = wk_idx_t'(w);
      end
    end
    itlb_refill_o       = wk_refill[idx_i];
    itlb_refill_o.valid = found_i;
    dtlb_refill_o       = wk_refill[idx_d];
    dtlb_refill_o.valid = found_d;
    wk_refill_ready     = '0;
    if (found_i) wk_refill_ready[idx_i] = 1'b1;
    if (found_d) wk_refill_ready[idx_d] = 1'b1;
  end

  assign busy_o = !(&wk_idle) || sf_pend_q || l2_busy;

  // The walker-port grant is used through its index; valid_o repeats the OR of the requests.
  logic unused_ptw_any;
  assign unused_ptw_any = ptw_any;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWalkers < 1 || NumWalkers > MaxWalkers) begin : gen_chk_walkers
    $fatal(1, "elm_mmu_l2: Cfg.num_walkers must be 1..2");
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(side_gnt))
  else $error("elm_mmu_l2: side grant not one-hot");
  a_ptw_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ptw_gnt))
  else $error("elm_mmu_l2: walker-port grant not one-hot");
  a_ptw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ptw_req_o.valid && !ptw_ready_i) |=> ($stable(
      ptw_req_o
  ) && ptw_req_o.valid))
  else $error("elm_mmu_l2: walker-port request changed before it was taken");
  a_itlb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (itlb_req_i.valid && !itlb_ready_o) |=> ($stable(
      itlb_req_i
  ) && itlb_req_i.valid))
  else $error("elm_mmu_l2: instruction miss request changed before it was accepted");
  a_dtlb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dtlb_req_i.valid && !dtlb_ready_o) |=> ($stable(
      dtlb_req_i
  ) && dtlb_req_i.valid))
  else $error("elm_mmu_l2: data miss request changed before it was accepted");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        itlb_ready_o,
        dtlb_ready_o,
        ptw_req_o.valid,
        itlb_refill_o.valid,
        dtlb_refill_o.valid,
        sf_pend_q,
        err_o.valid,
        wc_err_o.valid,
        l2tlb_fire_o,
        wc_fire_o
      }
  ))
  else $error("elm_mmu_l2: unknown control output");
`endif

endmodule : elm_mmu_l2
