// elm_mmu_walk_cache: fully associative cache of non-leaf PTEs (page-table pointers).
//
// Function: Cfg.walk_cache_entries entries in flops. An entry holds a pointer read at level 2
//   (to a level-1 table, key VPN[26:18]) or at level 1 (to a level-0 table, key VPN[26:9]),
//   with ASID and the accumulated global bit. A lookup returns the deepest matching pointer.
//   An insert overwrites an entry of the same key, else takes an invalid entry, else the
//   round-robin entry. SFENCE.VMA clears all entries, those of one non-global ASID, or those
//   whose key covers the address (with the ASID condition when rs2 is given). Every valid entry
//   is checked in every cycle (check bits of elm_mmu_prot_pkg): an entry in error matches no
//   lookup; the lowest is invalidated and reported on err_o, the others follow one per cycle.
//   With the injection armed, the next insert is stored with the chosen bits of its word
//   inverted and inj_fire_o pulses.
// Latency: lookup combinational from registers; insert and SFENCE.VMA at the clock edge; err_o
//   registered (the cycle after the entry was found in error).
// Handshakes: none (one insert per cycle; the caller arbitrates).
module elm_mmu_walk_cache
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter int unsigned NumLookups = 1  // lookup ports (one per walker)
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                              clk_i,           // core clock
    input  logic                              rst_ni,          // reset, active low
    // ---- Lookup --------------------------------------------------------------------------------
    input  vpn_t        [NumLookups-1:0]      lookup_vpn_i,    // page of the walk
    input  asid_t       [NumLookups-1:0]      lookup_asid_i,   // ASID of the walk
    output logic        [NumLookups-1:0]      lookup_hit_o,    // a pointer matches
    output logic        [NumLookups-1:0][1:0] lookup_level_o,  // level of the table it points to
    output ppn_t        [NumLookups-1:0]      lookup_ppn_o,    // that table
    output logic        [NumLookups-1:0]      lookup_g_o,      // global bits above it
    // ---- Insert --------------------------------------------------------------------------------
    input  logic                              insert_valid_i,  // insert a pointer
    input  logic                              insert_to_l0_i,  // read at level 1 (else level 2)
    input  vpn_t                              insert_vpn_i,    // page of the walk
    input  asid_t                             insert_asid_i,   // ASID of the walk
    input  logic                              insert_g_i,      // global bits down to it
    input  ppn_t                              insert_ppn_i,    // table it points to
    // ---- SFENCE.VMA ----------------------------------------------------------------------------
    input  sfence_req_t                       sfence_i,        // SFENCE.VMA retires
    // ---- Fault injection and errors ------------------------------------------------------------
    input  mmu_inj_t                          inj_i,           // injection into the next insert
    output logic                              inj_fire_o,      // the insert is stored corrupted
    output array_err_t                        err_o            // entry found in error
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumEntries = Cfg.walk_cache_entries;
  localparam int unsigned IdxWidth = elm_cfg_pkg::idx_width(NumEntries);
  localparam int unsigned KeyWidth = 2 * VpnPartWidth;  // VPN[26:9]

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [NumEntries-1:0] entry_vec_t;

  typedef struct packed {
    logic  to_l0;  // pointer to a level-0 table (key VPN[26:9]); else to a level-1 table
    key_t  key;    // VPN[26:9] (VPN[17:9] not compared when to_l0 is clear)
    asid_t asid;
    logic  g;
    ppn_t  ppn;
  } wc_entry_t;

  localparam int unsigned EntryWidth = $bits(wc_entry_t);
  localparam int unsigned WordWidth = EntryWidth + CheckWidth;  // stored word {check, entry}

  typedef logic [WordWidth-1:0] word_t;

  // Key match: VPN[26:18] always, VPN[17:9] for pointers to level-0 tables. The function reads
  // the key fields of the entry and the VPN bits above the level-0 index only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_match(wc_entry_t e, vpn_t vpn);
    key_t k;
    k = vpn[VpnWidth-1:VpnPartWidth];
    return (e.key[KeyWidth-1:VpnPartWidth] == k[KeyWidth-1:VpnPartWidth]) &&
           (!e.to_l0 || (e.key[VpnPartWidth-1:0] == k[VpnPartWidth-1:0]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  entry_vec_t                  valid_q;
  entry_vec_t                  valid_d;
  wc_entry_t  [NumEntries-1:0] entry_q;
  check_t     [NumEntries-1:0] check_q;
  entry_vec_t                  entry_we;
  wc_entry_t                   entry_wdata;
  check_t                      wcheck;  // check bits of the insert
  word_t                       wflip;  // bits the injection inverts
  word_t                       wword;  // stored word of the insert, injection applied
  idx_t                        rr_q;
  idx_t                        rr_d;

  // ---------------------------------------------------------------------------------------------
  // Check of every stored entry
  // ---------------------------------------------------------------------------------------------
  check_t     [NumEntries-1:0] syn;
  entry_vec_t                  bad;  // valid and failing the check
  idx_t                        bad_idx;  // lowest entry in error
  logic                        bad_any;

  always_comb begin : entry_check
    for (int unsigned e = 0; e < NumEntries; e++) begin
      syn[e] = code_syndrome(code_data_t'(entry_q[e]), check_q[e]);
      bad[e] = valid_q[e] && (syn[e] != '0);
    end
  end

  elm_prio_enc #(
      .N(NumEntries)
  ) u_bad_enc (
      .in_i   (bad),
      .idx_o  (bad_idx),
      .valid_o(bad_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Lookup: deepest pointer first, lowest entry
  // ---------------------------------------------------------------------------------------------
  idx_t [NumLookups-1:0] hit_idx;  // entry a lookup hit returns (for the assertions)

  always_comb begin : lookup
    logic found_l0;
    logic found_l1;
    for (int unsigned l = 0; l < NumLookups; l++) begin
      found_l0          = 1'b0;
      found_l1          = 1'b0;
      hit_idx[l]        = '0;
      lookup_hit_o[l]   = 1'b0;
      lookup_level_o[l] = 2'd1;
      lookup_ppn_o[l]   = '0;
      lookup_g_o[l]     = 1'b0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (valid_q[e] && !bad[e] && (entry_q[e].g || (entry_q[e].asid == lookup_asid_i[l])) &&
            key_match(
                entry_q[e], lookup_vpn_i[l]
            )) begin
          if (entry_q[e].to_l0 && !found_l0) begin
            found_l0          = 1'b1;
            hit_idx[l]        = idx_t'(e);
            lookup_hit_o[l]   = 1'b1;
            lookup_level_o[l] = 2'd0;
            lookup_ppn_o[l]   = entry_q[e].ppn;
            lookup_g_o[l]     = entry_q[e].g;
          end else if (!entry_q[e].to_l0 && !found_l0 && !found_l1) begin
            found_l1          = 1'b1;
            hit_idx[l]        = idx_t'(e);
            lookup_hit_o[l]   = 1'b1;
            lookup_level_o[l] = 2'd1;
            lookup_ppn_o[l]   = entry_q[e].ppn;
            lookup_g_o[l]     = entry_q[e].g;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Insert and SFENCE.VMA
  // ---------------------------------------------------------------------------------------------
  entry_vec_t sf_inv;

  always_comb begin : sfence_match
    logic addr_m;
    logic asid_m;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      addr_m    = key_match(entry_q[e], sfence_i.vaddr[PageOffsetWidth+:VpnWidth]);
      asid_m    = !entry_q[e].g && (entry_q[e].asid == sfence_i.asid);
      sf_inv[e] = sfence_i.valid && (!sfence_i.rs1_nz || addr_m) && (!sfence_i.rs2_nz || asid_m);
    end
  end

  always_comb begin : insert
    idx_t victim;
    logic found;
    entry_wdata.to_l0 = insert_to_l0_i;
    entry_wdata.key   = insert_vpn_i[VpnWidth-1:VpnPartWidth];
    entry_wdata.asid  = insert_asid_i;
    entry_wdata.g     = insert_g_i;
    entry_wdata.ppn   = insert_ppn_i;
    victim            = rr_q;
    found             = 1'b0;
    // Same key (same kind, same context): overwrite. An entry in error takes no part (it stays
    // until it is reported).
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (valid_q[e] && !bad[e] && (entry_q[e].to_l0 == insert_to_l0_i) &&
          (entry_q[e].g == insert_g_i) && (insert_g_i || (entry_q[e].asid == insert_asid_i)) &&
          key_match(
              entry_q[e], insert_vpn_i
          ) && !found) begin
        found  = 1'b1;
        victim = idx_t'(e);
      end
    end
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!valid_q[e] && !found) begin
        found  = 1'b1;
        victim = idx_t'(e);
      end
    end
    entry_we = '0;
    valid_d  = valid_q;
    rr_d     = rr_q;
    // The lowest entry in error is dropped (reported at this edge); an insert may reuse it.
    if (bad_any) valid_d[bad_idx] = 1'b0;
    if (insert_valid_i && !sfence_i.valid) begin
      entry_we[victim] = 1'b1;
      valid_d[victim]  = 1'b1;
      if (!found) rr_d = (32'(rr_q) == NumEntries - 1) ? '0 : rr_q + idx_t'(1);
    end
    valid_d = valid_d & ~sf_inv;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else begin
      valid_q <= valid_d;
      rr_q    <= rr_d;
    end
  end

  // The check bits are computed from the clean entry; the injection then inverts stored bits.
  assign inj_fire_o = inj_i.arm && insert_valid_i && !sfence_i.valid;
  assign wcheck = code_check(code_data_t'(entry_wdata));
  assign wflip = word_t'(inj_mask(inj_i));
  assign wword = {wcheck, entry_wdata} ^ wflip;

  always_ff @(posedge clk_i) begin : data_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (entry_we[e]) begin
        entry_q[e] <= wword[EntryWidth-1:0];
        check_q[e] <= wword[WordWidth-1:EntryWidth];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error report: the lowest entry in error, one per cycle
  // ---------------------------------------------------------------------------------------------
  logic   err_valid_q;
  idx_t   err_idx_q;
  check_t err_syn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_ctrl_regs
    if (!rst_ni) err_valid_q <= 1'b0;
    else err_valid_q <= bad_any;
  end

  always_ff @(posedge clk_i) begin : err_data_regs
    if (bad_any) begin
      err_idx_q <= bad_idx;
      err_syn_q <= syn[bad_idx];
    end
  end

  always_comb begin : error_report
    err_o               = '0;
    err_o.valid         = err_valid_q;
    err_o.uncorrectable = 1'b0;
    err_o.addr          = PAddrWidth'(err_idx_q);
    err_o.syndrome      = 8'(err_syn_q);
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_mmu_walk_cache: Cfg.walk_cache_entries must be at least 2");
  end
  if (EntryWidth > MaxDataWidth || WordWidth > MaskWidth) begin : gen_chk_width
    $fatal(1, "elm_mmu_walk_cache: the entry is wider than the check code covers");
  end

`ifndef SYNTHESIS
  // A lookup hit uses an entry whose check bits agree with it (recomputed here from the entry
  // the hit selects, apart from the array's own check).
  for (genvar gl = 0; gl < NumLookups; gl++) begin : gen_lookup_sva
    check_t sva_recheck;
    assign sva_recheck = code_check(code_data_t'(entry_q[hit_idx[gl]]));
    a_hit_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_hit_o[gl] |-> (check_q[hit_idx[gl]] == sva_recheck))
    else $error("elm_mmu_walk_cache: a lookup used an entry that fails its check");
  end
  // An injection that inverts a bit of the stored word is found in error in the next cycle.
  logic inj_seen_q;
  idx_t inj_idx_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : inj_track_regs
    if (!rst_ni) begin
      inj_seen_q <= 1'b0;
      inj_idx_q  <= '0;
    end else begin
      inj_seen_q <= inj_fire_o && (wflip != '0);
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (entry_we[e]) inj_idx_q <= idx_t'(e);
      end
    end
  end
  a_inj_detected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (inj_seen_q && valid_q[inj_idx_q]) |-> bad[inj_idx_q])
  else $error("elm_mmu_walk_cache: an injected entry passes the check");
  // The reported entry was invalidated at the edge, or an insert rewrote it there.
  logic err_rewritten_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : err_track_regs
    if (!rst_ni) err_rewritten_q <= 1'b0;
    else err_rewritten_q <= bad_any && entry_we[bad_idx];
  end
  a_err_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q |-> (!valid_q[err_idx_q] || err_rewritten_q))
  else $error("elm_mmu_walk_cache: an entry reported in error is still valid");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_q, insert_valid_i, err_valid_q, inj_fire_o}
  ))
  else $error("elm_mmu_walk_cache: unknown control state or output");
`endif

endmodule : elm_mmu_walk_cache
