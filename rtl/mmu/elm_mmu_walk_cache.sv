// elm_mmu_walk_cache: fully associative cache of non-leaf PTEs (page-table pointers).
//
// Function: Cfg.walk_cache_entries entries in flops. An entry holds a pointer read at level 2
//   (to a level-1 table, key VPN[26:18]) or at level 1 (to a level-0 table, key VPN[26:9]),
//   with ASID and the accumulated global bit. A lookup returns the deepest matching pointer.
//   An insert overwrites an entry of the same key, else takes an invalid entry, else the
//   round-robin entry. SFENCE.VMA clears all entries, those of one non-global ASID, or those
//   whose key covers the address (with the ASID condition when rs2 is given).
// Latency: lookup combinational from registers; insert and SFENCE.VMA at the clock edge.
// Handshakes: none (one insert per cycle; the caller arbitrates).
module elm_mmu_walk_cache
  import elm_pkg::*;
  import elm_mmu_pkg::*;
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
    input  sfence_req_t                       sfence_i         // SFENCE.VMA retires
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
  entry_vec_t                  entry_we;
  wc_entry_t                   entry_wdata;
  idx_t                        rr_q;
  idx_t                        rr_d;

  // ---------------------------------------------------------------------------------------------
  // Lookup: deepest pointer first, lowest entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin : lookup
    logic found_l0;
    logic found_l1;
    for (int unsigned l = 0; l < NumLookups; l++) begin
      found_l0          = 1'b0;
      found_l1          = 1'b0;
      lookup_hit_o[l]   = 1'b0;
      lookup_level_o[l] = 2'd1;
      lookup_ppn_o[l]   = '0;
      lookup_g_o[l]     = 1'b0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (valid_q[e] && (entry_q[e].g || (entry_q[e].asid == lookup_asid_i[l])) && key_match(
                entry_q[e], lookup_vpn_i[l]
            )) begin
          if (entry_q[e].to_l0 && !found_l0) begin
            found_l0          = 1'b1;
            lookup_hit_o[l]   = 1'b1;
            lookup_level_o[l] = 2'd0;
            lookup_ppn_o[l]   = entry_q[e].ppn;
            lookup_g_o[l]     = entry_q[e].g;
          end else if (!entry_q[e].to_l0 && !found_l0 && !found_l1) begin
            found_l1          = 1'b1;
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
    // Same key (same kind, same context): overwrite.
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (valid_q[e] && (entry_q[e].to_l0 == insert_to_l0_i) &&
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

  always_ff @(posedge clk_i) begin : data_regs
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (entry_we[e]) entry_q[e] <= entry_wdata;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumEntries < 2) begin : gen_chk_entries
    $fatal(1, "elm_mmu_walk_cache: Cfg.walk_cache_entries must be at least 2");
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({valid_q, insert_valid_i}))
  else $error("elm_mmu_walk_cache: unknown control state");
`endif

endmodule : elm_mmu_walk_cache
