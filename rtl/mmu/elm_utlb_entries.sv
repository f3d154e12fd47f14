// elm_utlb_entries: the entry array of a micro-TLB: translations in flops with check bits.
//
// Function: Entries translations, each with the check bits of elm_mmu_prot_pkg. A refill
//   invalidates every entry that overlaps it and takes the first of them, else the first
//   invalid entry, else the round-robin victim. SFENCE.VMA clears the entries it names. Every
//   valid entry is checked in every cycle: entries in error are flagged in bad_o (the lookup
//   masks them), the lowest is invalidated at the edge and reported on err_o; the others stay
//   masked and follow one per cycle. With the injection armed, the next refill is stored with
//   the chosen bits of its stored word {check, entry} inverted and inj_fire_o pulses.
// Latency: writes at the clock edge; bad_o combinational from the flops; err_o registered (the
//   cycle after the entry was found in error).
// Handshakes: none (one refill per cycle; inj_fire_o one cycle per injected refill).
module elm_utlb_entries
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter int unsigned Entries = 16  // translation entries, 2..32
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                      clk_i,         // core clock
    input  logic                      rst_ni,        // asynchronous reset, active low
    // ---- Refill and SFENCE.VMA -----------------------------------------------------------------
    input  logic                      fill_i,        // write fill_entry_i at this edge
    input  tlb_entry_t                fill_entry_i,  // translation of the refill
    input  sfence_req_t               sfence_i,      // SFENCE.VMA retires
    // ---- Entries to the lookup -----------------------------------------------------------------
    output logic        [Entries-1:0] valid_o,       // valid (entries in error included)
    output tlb_entry_t  [Entries-1:0] entry_o,       // stored translations
    output check_t      [Entries-1:0] check_o,       // their stored check bits
    output logic        [Entries-1:0] bad_o,         // valid and failing the check this cycle
    output logic        [Entries-1:0] we_o,          // entry written at this edge
    output logic        [Entries-1:0] change_o,      // valid bit or content changes at this edge
    // ---- Fault injection -----------------------------------------------------------------------
    input  mmu_inj_t                  inj_i,         // injection request of this array
    output logic                      inj_fire_o,    // this refill is stored corrupted
    // ---- Errors --------------------------------------------------------------------------------
    output array_err_t                err_o          // entry found in error (registered)
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IdxWidth = elm_cfg_pkg::idx_width(Entries);
  localparam int unsigned EntryWidth = $bits(tlb_entry_t);
  localparam int unsigned WordWidth = EntryWidth + CheckWidth;  // stored word {check, entry}

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [Entries-1:0] entry_vec_t;
  typedef logic [WordWidth-1:0] word_t;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  entry_vec_t               valid_q;
  entry_vec_t               valid_d;
  tlb_entry_t [Entries-1:0] entry_q;
  check_t     [Entries-1:0] check_q;
  entry_vec_t               entry_we;
  check_t                   wcheck;  // check bits of the refill
  word_t                    wflip;  // bits the injection inverts
  word_t                    wword;  // stored word of the refill, injection applied
  idx_t                     rr_q;  // round-robin victim
  idx_t                     rr_d;

  // ---------------------------------------------------------------------------------------------
  // Check of every stored entry
  // ---------------------------------------------------------------------------------------------
  check_t     [Entries-1:0] syn;
  entry_vec_t               bad;
  idx_t                     bad_idx;  // lowest entry in error
  logic                     bad_any;

  always_comb begin : entry_check
    for (int unsigned e = 0; e < Entries; e++) begin
      syn[e] = code_syndrome(code_data_t'(entry_q[e]), check_q[e]);
      bad[e] = valid_q[e] && (syn[e] != '0);
    end
  end

  elm_prio_enc #(
      .N(Entries)
  ) u_bad_enc (
      .in_i   (bad),
      .idx_o  (bad_idx),
      .valid_o(bad_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Refill: overlap, victim, stored word
  // ---------------------------------------------------------------------------------------------
  entry_vec_t overlap;  // valid entries whose range overlaps the refill
  entry_vec_t sf_inv;  // entries cleared by SFENCE.VMA

  // An entry in error takes no part: it never matches, and it stays until it is reported.
  always_comb begin : refill_overlap
    for (int unsigned e = 0; e < Entries; e++) begin
      overlap[e] = valid_q[e] && !bad[e] &&
          (entry_q[e].g || fill_entry_i.g || (entry_q[e].asid == fill_entry_i.asid)) &&
          (((entry_q[e].vpn ^ fill_entry_i.vpn) & vpn_cmp_mask(entry_q[e].level) &
          vpn_cmp_mask(fill_entry_i.level)) == '0);
    end
  end

  always_comb begin : sfence_match
    logic addr_m;
    logic asid_m;
    for (int unsigned e = 0; e < Entries; e++) begin
      addr_m = ((entry_q[e].vpn ^ sfence_i.vaddr[PageOffsetWidth+:VpnWidth]) &
                vpn_cmp_mask(entry_q[e].level)) == '0;
      asid_m = !entry_q[e].g && (entry_q[e].asid == sfence_i.asid);
      sf_inv[e] = sfence_i.valid && (!sfence_i.rs1_nz || addr_m) && (!sfence_i.rs2_nz || asid_m);
    end
  end

  // The check bits are computed from the clean entry; the injection then inverts stored bits.
  assign inj_fire_o = inj_i.arm && fill_i;
  assign wcheck = code_check(code_data_t'(fill_entry_i));
  assign wflip = word_t'(inj_mask(inj_i));
  assign wword = {wcheck, fill_entry_i} ^ wflip;

  always_comb begin : entry_next
    idx_t victim;
    logic found;
    logic use_rr;
    valid_d  = valid_q;
    entry_we = '0;
    rr_d     = rr_q;
    victim   = rr_q;
    found    = 1'b0;
    use_rr   = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (overlap[e] && !found) begin
        found  = 1'b1;
        victim = idx_t'(e);
      end
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!valid_q[e] && !found) begin
        found  = 1'b1;
        victim = idx_t'(e);
      end
    end
    use_rr = !found;
    // The lowest entry in error is dropped (reported at this edge); a refill may reuse it.
    if (bad_any) valid_d[bad_idx] = 1'b0;
    if (fill_i) begin
      valid_d          = valid_d & ~overlap;
      valid_d[victim]  = 1'b1;
      entry_we[victim] = 1'b1;
      if (use_rr) begin
        rr_d = (32'(rr_q) == Entries - 1) ? '0 : rr_q + idx_t'(1);
      end
    end
    valid_d = valid_d & ~sf_inv;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : entry_ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      rr_q    <= '0;
    end else begin
      valid_q <= valid_d;
      rr_q    <= rr_d;
    end
  end

  always_ff @(posedge clk_i) begin : entry_data_regs
    for (int unsigned e = 0; e < Entries; e++) begin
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

  assign valid_o  = valid_q;
  assign entry_o  = entry_q;
  assign check_o  = check_q;
  assign bad_o    = bad;
  assign we_o     = entry_we;
  assign change_o = entry_we | (valid_q ^ valid_d);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Entries < 2 || Entries > 32) begin : gen_chk_entries
    $fatal(1, "elm_utlb_entries: Entries must be 2..32");
  end
  if (EntryWidth > MaxDataWidth || WordWidth > MaskWidth) begin : gen_chk_width
    $fatal(1, "elm_utlb_entries: the entry is wider than the check code covers");
  end

`ifndef SYNTHESIS
  // An injection that inverts a bit of the stored word is found in error in the next cycle
  // (distance 3: one or two inverted bits never give a zero syndrome), unless SFENCE.VMA
  // clears the entry at the same edge.
  logic inj_seen_q;
  idx_t inj_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : inj_track_regs
    if (!rst_ni) begin
      inj_seen_q <= 1'b0;
      inj_idx_q  <= '0;
    end else begin
      inj_seen_q <= inj_fire_o && (wflip != '0);
      for (int unsigned e = 0; e < Entries; e++) begin
        if (entry_we[e]) inj_idx_q <= idx_t'(e);
      end
    end
  end

  a_inj_detected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (inj_seen_q && valid_q[inj_idx_q]) |-> bad[inj_idx_q])
  else $error("elm_utlb_entries: an injected entry passes the check");
  // The reported entry was invalidated at the edge, or a refill rewrote it there.
  logic err_rewritten_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : err_track_regs
    if (!rst_ni) err_rewritten_q <= 1'b0;
    else err_rewritten_q <= bad_any && entry_we[bad_idx];
  end
  a_err_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q |-> (!valid_q[err_idx_q] || err_rewritten_q))
  else $error("elm_utlb_entries: an entry reported in error is still valid");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_q, bad, err_valid_q, inj_fire_o}
  ))
  else $error("elm_utlb_entries: unknown control state or output");
`endif

endmodule : elm_utlb_entries
