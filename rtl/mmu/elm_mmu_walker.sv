// elm_mmu_walker: one Sv39 page-table walker with atomic A/D update.
//
// Function: takes an accepted miss request, waits for the L2 TLB probe started with it, and
//   either refills from a usable L2 hit or walks: start level and table from the walk cache or
//   satp, then per level PMA and PMP check of the PTE address (read, and write for the A/D
//   update; registered), PTE read through the walker port, decode (faults, pointers into the
//   walk cache, leaf permission and alignment), A/D update by compare-and-set (A may be set
//   speculatively, D only for nonspec stores; a failed compare re-reads the PTE; a PTE that
//   PMP does not let S mode write gives an access fault), L2 TLB fill and micro-TLB refill.
//   stale_i (SFENCE.VMA) or start_stale_i (translation off, or the request queued across a
//   satp change) marks the walk: an access already sent completes, then RefillRetry, no write.
// Latency: L2 hit: refill 6 cycles after acceptance; walk: 4 + per level (2 + D-cache latency).
// Handshakes: start_i only while idle_o; ptw_req_o, fill_valid_o and refill_o valid/ready with
//   the payload held; ptw_rsp_i filtered by id.
module elm_mmu_walker
  import elm_pkg::*;
  import elm_mmu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned WalkerId = 0  // walker number, returned on the walker port
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // reset, active low
    // ---- Control -------------------------------------------------------------------------------
    input mmu_ctrl_t ctrl_i,  // satp, SUM, PMP
    input logic stale_i,  // SFENCE.VMA: the walk in flight must not fill
    input logic start_stale_i,  // translation off or request queued across a satp change
    // ---- Request -------------------------------------------------------------------------------
    input logic start_i,  // accept req_i
    input utlb_miss_req_t req_i,  // miss request
    input logic side_i,  // 0 insn, 1 data
    output logic idle_o,  // can start
    // ---- L2 TLB probe result -------------------------------------------------------------------
    input logic probe_done_i,  // for this walker
    input logic probe_hit_i,  // a page hit
    input tlb_entry_t probe_entry_i,  // the translation
    input logic [elm_cfg_pkg::idx_width(Cfg.l2tlb_ways)-1:0] probe_way_i,  // its way
    // ---- Walk cache ----------------------------------------------------------------------------
    output vpn_t wc_vpn_o,  // lookup and insert
    output asid_t wc_asid_o,  // lookup and insert
    input logic wc_hit_i,  // pointer found
    input logic [1:0] wc_level_i,  // its table level
    input ppn_t wc_ppn_i,  // its table
    input logic wc_g_i,  // global above
    output logic wc_insert_o,  // insert a pointer
    output logic wc_insert_to_l0_o,  // read at level 1
    output logic wc_insert_g_o,  // global so far
    output ppn_t wc_insert_ppn_o,  // next table
    // ---- Walker port ---------------------------------------------------------------------------
    output ptw_req_t ptw_req_o,  // PTE read or CAS
    input logic ptw_ready_i,  // request taken
    input ptw_rsp_t ptw_rsp_i,  // responses
    // ---- L2 TLB fill ---------------------------------------------------------------------------
    output logic fill_valid_o,  // write the page
    output tlb_entry_t fill_entry_o,  // translation
    output logic fill_way_valid_o,  // replace a way
    output logic [elm_cfg_pkg::idx_width(Cfg.l2tlb_ways)-1:0] fill_way_o,  // that way
    input logic fill_ready_i,  // fill taken
    // ---- Refill of the micro-TLB ---------------------------------------------------------------
    output utlb_refill_t refill_o,  // answer
    output logic refill_side_o,  // 0 insn, 1 data
    input logic refill_ready_i  // answer taken
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned WayIdxWidth = elm_cfg_pkg::idx_width(Cfg.l2tlb_ways);

  typedef logic [WayIdxWidth-1:0] way_t;

  typedef enum logic [3:0] {
    WkIdle     = 4'd0,  // free
    WkProbe    = 4'd1,  // waits for the L2 TLB probe
    WkCheck    = 4'd2,  // PMA and PMP check of the PTE address
    WkRead     = 4'd3,  // PTE read offered
    WkReadWait = 4'd4,  // PTE read outstanding
    WkPte      = 4'd5,  // decode the PTE
    WkCas      = 4'd6,  // A/D compare-and-set offered
    WkCasWait  = 4'd7,  // compare-and-set outstanding
    WkFill     = 4'd8,  // L2 TLB write
    WkRespond  = 4'd9   // refill of the micro-TLB
  } wk_state_e;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  wk_state_e            state_q;
  wk_state_e            state_d;
  logic                 stale_q;
  logic                 stale_d;
  // Request and context captured at acceptance
  utlb_miss_req_t       req_q;
  logic                 side_q;
  asid_t                asid_q;
  ppn_t                 root_q;
  logic                 sum_q;
  logic                 mxr_q;
  logic                 adue_q;
  // Walk
  logic           [1:0] level_q;
  logic           [1:0] level_d;
  ppn_t                 table_q;
  ppn_t                 table_d;
  logic                 g_acc_q;
  logic                 g_acc_d;
  pte_t                 pte_q;
  logic                 set_d_q;  // the compare-and-set also sets D
  logic                 set_d_d;
  logic                 l2_hit_q;  // the probe found the page (a way to replace)
  logic           [1:0] l2_level_q;
  way_t                 l2_way_q;
  // Result
  refill_result_e       result_q;
  refill_result_e       result_d;
  exc_cause_e           cause_q;
  exc_cause_e           cause_d;
  tlb_entry_t           entry_q;
  tlb_entry_t           entry_d;
  logic                 fill_l2_q;  // the result is written into the L2 TLB
  logic                 fill_l2_d;
  logic                 load_pte;
  logic                 load_entry;

  logic                 stale;  // the walk must not fill (registered or this cycle)
  logic                 my_rsp;  // a walker-port response for this walker

  assign stale  = stale_q || stale_i;
  assign my_rsp = ptw_rsp_i.valid && (ptw_rsp_i.id == ptw_id_t'(WalkerId));
  assign idle_o = (state_q == WkIdle);

  // ---------------------------------------------------------------------------------------------
  // PTE address check (registered in the state change)
  // ---------------------------------------------------------------------------------------------
  pa_t  pte_pa;
  logic pmp_ok;
  logic pmp_wr_ok;  // the PTE may be written (A/D update)
  logic pmp_wr_ok_q;
  logic pma_ok;

  assign pte_pa = {table_q, vpn_part(req_q.vpn, level_q), 3'b000};
  assign pma_ok = elm_cfg_pkg::in_mem(Cfg, 64'(pte_pa));

  elm_pmp #(
      .Cfg(Cfg)
  ) u_pmp (
      .pmp_i    (ctrl_i.pmp),
      .addr_i   (pte_pa),
      .size_i   (3'd3),
      .access_i (AccLoad),
      .priv_i   (PrivS),
      .allowed_o(pmp_ok)
  );

  // The A/D update writes the PTE: an S-mode store of 8 bytes, checked with the read and
  // registered, so that the decode cycle only reads a flop.
  elm_pmp #(
      .Cfg(Cfg)
  ) u_pmp_wr (
      .pmp_i    (ctrl_i.pmp),
      .addr_i   (pte_pa),
      .size_i   (3'd3),
      .access_i (AccStore),
      .priv_i   (PrivS),
      .allowed_o(pmp_wr_ok)
  );

  // ---------------------------------------------------------------------------------------------
  // PTE decode
  // ---------------------------------------------------------------------------------------------
  ppn_t pte_ppn;
  logic pte_bad;  // invalid or reserved encoding
  logic pte_pointer;  // R = X = 0
  logic pointer_bad;  // pointer with D, A or U, or at level 0
  logic leaf_perm;
  logic leaf_misaligned;
  logic need_a;
  logic need_d;
  pte_t cas_swap;

  assign pte_ppn = pte_q[PtePpnLsb+:PpnWidth];
  assign pte_bad = !pte_q[PteV] || (!pte_q[PteR] && pte_q[PteW]) || (|pte_q[PteWidth-1:PteHiLsb]);
  assign pte_pointer = !pte_q[PteR] && !pte_q[PteX];
  assign pointer_bad = pte_q[PteD] || pte_q[PteA] || pte_q[PteU] || (level_q == 2'd0);
  assign leaf_perm = pte_allows(
      req_q.access, req_q.priv, pte_q[PteR], pte_q[PteW], pte_q[PteX], pte_q[PteU], sum_q, mxr_q
  );
  assign leaf_misaligned = ((level_q == 2'd1) && (|pte_ppn[VpnPartWidth-1:0])) ||
                           ((level_q == 2'd2) && (|pte_ppn[2*VpnPartWidth-1:0]));
  assign need_a = !pte_q[PteA];
  assign need_d = (req_q.access == AccStore) && !pte_q[PteD];
  assign cas_swap = pte_q | (pte_t'(1) << PteA) | (pte_t'(set_d_q) << PteD);

  // Translation from a PTE value.
  function automatic tlb_entry_t leaf_entry(pte_t pte, logic [1:0] level, vpn_t vpn, asid_t asid,
                                            logic g_acc);
    tlb_entry_t e;
    e.vpn   = vpn;
    e.asid  = asid;
    e.g     = g_acc || pte[PteG];
    e.level = page_level_e'(level);
    e.ppn   = pte[PtePpnLsb+:PpnWidth];
    e.r     = pte[PteR];
    e.w     = pte[PteW];
    e.x     = pte[PteX];
    e.u     = pte[PteU];
    e.d     = pte[PteD];
    return e;
  endfunction

  // L2 TLB hit usable: it grants the access and no D update is due.
  logic probe_usable;
  assign probe_usable = probe_hit_i && pte_allows(
      req_q.access,
      req_q.priv,
      probe_entry_i.r,
      probe_entry_i.w,
      probe_entry_i.x,
      probe_entry_i.u,
      sum_q,
      mxr_q
  ) && !((req_q.access == AccStore) && !probe_entry_i.d && req_q.nonspec && adue_q);

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin : fsm
    state_d    = state_q;
    stale_d    = stale_q || (stale_i && (state_q != WkIdle));
    level_d    = level_q;
    table_d    = table_q;
    g_acc_d    = g_acc_q;
    set_d_d    = set_d_q;
    result_d   = result_q;
    cause_d    = cause_q;
    entry_d    = entry_q;
    fill_l2_d  = fill_l2_q;
    load_pte   = 1'b0;
    load_entry = 1'b0;
    unique case (state_q)
      WkIdle: begin
        if (start_i) begin
          state_d = WkProbe;
          stale_d = start_stale_i;
        end
      end
      WkProbe: begin
        if (probe_done_i) begin
          if (stale) begin
            result_d = RefillRetry;
            state_d  = WkRespond;
          end else if (probe_usable) begin
            result_d   = RefillFill;
            entry_d    = probe_entry_i;
            load_entry = 1'b1;
            fill_l2_d  = 1'b0;
            state_d    = WkRespond;
          end else begin
            // Walk from the deepest cached pointer, else from the root.
            level_d = wc_hit_i ? wc_level_i : 2'd2;
            table_d = wc_hit_i ? wc_ppn_i : root_q;
            g_acc_d = wc_hit_i && wc_g_i;
            state_d = WkCheck;
          end
        end
      end
      WkCheck: begin
        if (stale) begin
          result_d = RefillRetry;
          state_d  = WkRespond;
        end else if (!pma_ok || !pmp_ok) begin
          result_d = RefillFault;
          cause_d  = access_fault_cause(req_q.access);
          state_d  = WkRespond;
        end else begin
          state_d = WkRead;
        end
      end
      WkRead: begin
        if (ptw_ready_i) state_d = WkReadWait;
      end
      WkReadWait: begin
        if (my_rsp) begin
          if (stale) begin
            result_d = RefillRetry;
            state_d  = WkRespond;
          end else if (ptw_rsp_i.err) begin
            result_d = RefillFault;
            cause_d  = access_fault_cause(req_q.access);
            state_d  = WkRespond;
          end else begin
            load_pte = 1'b1;
            state_d  = WkPte;
          end
        end
      end
      WkPte: begin
        if (stale) begin
          result_d = RefillRetry;
          state_d  = WkRespond;
        end else if (pte_bad || (pte_pointer && pointer_bad)) begin
          result_d = RefillFault;
          cause_d  = page_fault_cause(req_q.access);
          state_d  = WkRespond;
        end else if (pte_pointer) begin
          level_d = level_q - 2'd1;
          table_d = pte_ppn;
          g_acc_d = g_acc_q || pte_q[PteG];
          state_d = WkCheck;
        end else if (!leaf_perm || leaf_misaligned || ((need_a || need_d) && !adue_q)) begin
          result_d = RefillFault;
          cause_d  = page_fault_cause(req_q.access);
          state_d  = WkRespond;
        end else if ((need_a || (need_d && req_q.nonspec)) && !pmp_wr_ok_q) begin
          // The A/D update would write a PTE that PMP does not let S mode write.
          result_d = RefillFault;
          cause_d  = access_fault_cause(req_q.access);
          state_d  = WkRespond;
        end else if (need_a || (need_d && req_q.nonspec)) begin
          // A may be set for a speculative access; D only for a store at the ROB head.
          set_d_d = need_d && req_q.nonspec;
          state_d = WkCas;
        end else begin
          result_d   = RefillFill;
          entry_d    = leaf_entry(pte_q, level_q, req_q.vpn, asid_q, g_acc_q);
          load_entry = 1'b1;
          fill_l2_d  = 1'b1;
          state_d    = WkFill;
        end
      end
      WkCas: begin
        if (ptw_ready_i) state_d = WkCasWait;
      end
      WkCasWait: begin
        if (my_rsp) begin
          if (stale) begin
            result_d = RefillRetry;
            state_d  = WkRespond;
          end else if (ptw_rsp_i.err) begin
            result_d = RefillFault;
            cause_d  = access_fault_cause(req_q.access);
            state_d  = WkRespond;
          end else if (!ptw_rsp_i.cas_ok) begin
            state_d = WkCheck;  // the PTE changed: read it again at this level
          end else begin
            result_d   = RefillFill;
            entry_d    = leaf_entry(cas_swap, level_q, req_q.vpn, asid_q, g_acc_q);
            load_entry = 1'b1;
            fill_l2_d  = 1'b1;
            state_d    = WkFill;
          end
        end
      end
      WkFill: begin
        if (stale) begin
          result_d = RefillRetry;
          state_d  = WkRespond;
        end else if (fill_ready_i) begin
          state_d = WkRespond;
        end
      end
      WkRespond: begin
        if (refill_ready_i) state_d = WkIdle;
      end
      default: state_d = WkIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q   <= WkIdle;
      stale_q   <= 1'b0;
      result_q  <= RefillRetry;
      fill_l2_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      stale_q   <= stale_d;
      result_q  <= result_d;
      fill_l2_q <= fill_l2_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (start_i && idle_o) begin
      req_q  <= req_i;
      side_q <= side_i;
      asid_q <= ctrl_i.asid;
      root_q <= ctrl_i.root_ppn;
      sum_q  <= ctrl_i.sum;
      mxr_q  <= ctrl_i.mxr;
      adue_q <= ctrl_i.adue;
    end
    if ((state_q == WkProbe) && probe_done_i) begin
      l2_hit_q   <= probe_hit_i;
      l2_level_q <= probe_entry_i.level;
      l2_way_q   <= probe_way_i;
    end
    if (state_q == WkCheck) pmp_wr_ok_q <= pmp_wr_ok;
    level_q <= level_d;
    table_q <= table_d;
    g_acc_q <= g_acc_d;
    set_d_q <= set_d_d;
    cause_q <= cause_d;
    if (load_pte) pte_q <= ptw_rsp_i.rdata;
    if (load_entry) entry_q <= entry_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign wc_vpn_o = req_q.vpn;
  assign wc_asid_o = asid_q;
  assign wc_insert_o = (state_q == WkPte) && !stale && !pte_bad && pte_pointer && !pointer_bad;
  assign wc_insert_to_l0_o = (level_q == 2'd1);
  assign wc_insert_g_o = g_acc_q || pte_q[PteG];
  assign wc_insert_ppn_o = pte_ppn;

  always_comb begin : ptw_request
    ptw_req_o           = '0;
    ptw_req_o.valid     = (state_q == WkRead) || (state_q == WkCas);
    ptw_req_o.op        = (state_q == WkCas) ? PtwCas : PtwRead;
    ptw_req_o.id        = ptw_id_t'(WalkerId);
    ptw_req_o.pa        = pte_pa;
    ptw_req_o.cmp_data  = pte_q;
    ptw_req_o.swap_data = cas_swap;
  end

  assign fill_valid_o     = (state_q == WkFill) && !stale && fill_l2_q;
  assign fill_entry_o     = entry_q;
  assign fill_way_valid_o = l2_hit_q && (l2_level_q == entry_q.level);
  assign fill_way_o       = l2_way_q;

  always_comb begin : refill
    refill_o        = '0;
    refill_o.valid  = (state_q == WkRespond);
    refill_o.slot   = req_q.slot;
    refill_o.result = stale ? RefillRetry : result_q;
    refill_o.cause  = cause_q;
    refill_o.entry  = entry_q;
  end

  assign refill_side_o = side_q;

  // The walker uses satp, SUM, MXR, ADUE and PMP; the privilege of the request comes with it,
  // its stale mark as start_stale_i (elm_mmu_l2).
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.priv, ctrl_i.mpp, ctrl_i.mprv, ctrl_i.sv39, req_q.valid,
                           req_q.stale};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (WalkerId >= MaxWalkers) begin : gen_chk_id
    $fatal(1, "elm_mmu_walker: WalkerId must be below MaxWalkers");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o)
  else $error("elm_mmu_walker: started while busy");
  a_ptw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ptw_req_o.valid && !ptw_ready_i) |=> ($stable(
      ptw_req_o
  ) && ptw_req_o.valid))
  else $error("elm_mmu_walker: walker-port request changed before it was taken");
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      my_rsp |-> ((state_q == WkReadWait) || (state_q == WkCasWait)))
  else $error("elm_mmu_walker: walker-port response without a request");
  a_probe_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_done_i |-> (state_q == WkProbe))
  else $error("elm_mmu_walker: probe result without a probe");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({state_q, stale_q}))
  else $error("elm_mmu_walker: unknown control state");
  // Translation context: a walk accepted while translation was off for its side, or marked
  // stale at its acceptance (queued across a satp change), reads no PTE and fills nothing.
  // Translation off is checked from the control input here, apart from the stale mark.
  logic sva_bare_q;  // translation was off for the request's side at its acceptance
  logic sva_stale_q;  // the request was accepted stale
  always_ff @(posedge clk_i or negedge rst_ni) begin : sva_bare_reg
    if (!rst_ni) begin
      sva_bare_q  <= 1'b0;
      sva_stale_q <= 1'b0;
    end else if (start_i) begin
      sva_bare_q  <= !ctrl_i.sv39 || (eff_priv(ctrl_i, !side_i) == PrivM);
      sva_stale_q <= start_stale_i;
    end
  end
  a_bare_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q != WkIdle) && (sva_bare_q || sva_stale_q)) |-> !(ptw_req_o.valid ||
      fill_valid_o || (refill_o.valid && (refill_o.result != RefillRetry))))
  else $error("elm_mmu_walker: a walk accepted with translation off or stale read or filled");
`endif

endmodule : elm_mmu_walker
