// elm_mmu_l2tlb: set-associative L2 TLB holding pages of every size, with ASIDs and a check code.
//
// Function: Cfg.l2tlb_ways ways of elm_ram_1p (Sets x 102: entry and the check bits of
//   elm_mmu_prot_pkg); valid and global bits in flops. A page of level L lives in set
//   VPN[9L +: SetIdxWidth]. A probe reads the level-0, -1 and -2 sets in three consecutive cycles
//   and compares each one cycle later (VPN under the level mask, level, ASID or global, check
//   code); the smallest page that hits is the result. An invalidating probe (SFENCE.VMA with an
//   address) clears the matching ways instead. A fill writes one way (the way given, else an
//   invalid way, else a round-robin way). Flash invalidation of every entry or of every
//   non-global entry takes one cycle. A way in error never hits; the lowest way in error of the
//   set compared is cleared and reported on err_o (registered). With the injection armed, the
//   next fill is stored with the chosen bits of its word inverted and inj_fire_o pulses.
// Latency: probe_done_o four cycles after probe_start_i (c + 4), result from registers.
// Handshakes: probe_start_i only while probe_busy_o is low and no fill is offered;
//   fill_valid_i/fill_ready_o (ready while no probe reads the RAMs).
module elm_mmu_l2tlb
  import elm_pkg::*;
  import elm_mmu_pkg::*;
  import elm_mmu_prot_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // reset, active low
    // ---- Probe ---------------------------------------------------------------------------------
    input logic probe_start_i,  // start a probe
    input logic probe_inval_i,  // clear matches
    input vpn_t probe_vpn_i,  // page
    input asid_t probe_asid_i,  // context or rs2
    input logic probe_asid_only_i,  // inval: rs2 given
    output logic probe_busy_o,  // sequence running
    output logic probe_done_o,  // result valid
    output logic probe_hit_o,  // a page hit
    output tlb_entry_t probe_entry_o,  // the translation
    output logic [elm_cfg_pkg::idx_width(Cfg.l2tlb_ways)-1:0] probe_way_o,  // its way
    // ---- Fill ----------------------------------------------------------------------------------
    input logic fill_valid_i,  // write a page
    input tlb_entry_t fill_entry_i,  // translation
    input logic fill_way_valid_i,  // use fill_way_i
    input logic [elm_cfg_pkg::idx_width(Cfg.l2tlb_ways)-1:0] fill_way_i,  // way to replace
    output logic fill_ready_o,  // fill accepted
    // ---- Flash invalidation (SFENCE.VMA without an address) ------------------------------------
    input logic flush_all_i,  // every entry
    input logic flush_nonglobal_i,  // non-global ones
    // ---- Fault injection and errors ------------------------------------------------------------
    input mmu_inj_t inj_i,  // injection into the next fill
    output logic inj_fire_o,  // the fill is stored corrupted
    output array_err_t err_o  // way found in error (registered)
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumWays = Cfg.l2tlb_ways;
  localparam int unsigned NumSets = elm_cfg_pkg::l2tlb_sets(Cfg);
  localparam int unsigned WayIdxWidth = elm_cfg_pkg::idx_width(NumWays);
  localparam int unsigned SetIdxWidth = elm_cfg_pkg::idx_width(NumSets);
  localparam int unsigned EntryWidth = $bits(tlb_entry_t);
  localparam int unsigned WordWidth = EntryWidth + CheckWidth;  // {check, entry}

  typedef logic [WayIdxWidth-1:0] way_t;
  typedef logic [SetIdxWidth-1:0] set_t;
  typedef logic [NumWays-1:0] way_vec_t;
  typedef logic [WordWidth-1:0] word_t;

  function automatic set_t set_of(vpn_t vpn, logic [1:0] level);
    return vpn_part(vpn, level) [SetIdxWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  way_vec_t   [NumSets-1:0] valid_q;
  way_vec_t   [NumSets-1:0] valid_d;
  way_vec_t   [NumSets-1:0] global_q;
  way_vec_t   [NumSets-1:0] global_d;
  way_t                     rr_q;  // round-robin replacement way
  way_t                     rr_d;

  // Probe sequence
  logic                     seq_busy_q;  // reads or compares outstanding
  logic                     seq_busy_d;
  logic       [        1:0] rd_level_q;  // next level to read (3: none)
  logic       [        1:0] rd_level_d;
  logic                     cmp_valid_q;  // RAM data of the previous read to compare
  logic                     cmp_valid_d;
  logic       [        1:0] cmp_level_q;
  logic       [        1:0] cmp_level_d;
  set_t                     cmp_set_q;
  set_t                     cmp_set_d;
  logic                     done_q;
  logic                     done_d;
  logic                     found_q;
  logic                     found_d;
  vpn_t                     p_vpn_q;
  asid_t                    p_asid_q;
  logic                     p_inval_q;
  logic                     p_asid_only_q;
  tlb_entry_t               res_entry_q;
  tlb_entry_t               res_entry_d;
  way_t                     res_way_q;
  way_t                     res_way_d;

  // ---------------------------------------------------------------------------------------------
  // RAM ports: probe reads, else a fill write
  // ---------------------------------------------------------------------------------------------
  logic                     rd_now;  // a probe read this cycle
  set_t                     rd_set;
  logic                     fill_now;
  set_t                     fill_set;
  way_t                     fill_way;
  check_t                   fill_check;  // check bits of the fill
  word_t                    fill_flip;  // bits the injection inverts
  word_t                    fill_word;
  word_t      [NumWays-1:0] rdata;

  assign rd_now = probe_start_i || (seq_busy_q && (rd_level_q != 2'd3));
  assign rd_set = probe_start_i ? set_of(probe_vpn_i, 2'd0) : set_of(p_vpn_q, rd_level_q);
  assign fill_ready_o = !seq_busy_q;  // a probe never starts while a fill is offered
  assign fill_now = fill_valid_i && fill_ready_o;
  assign fill_set = set_of(fill_entry_i.vpn, fill_entry_i.level);
  // The check bits are computed from the clean entry; the injection then inverts stored bits.
  assign inj_fire_o = inj_i.arm && fill_now;
  assign fill_check = code_check(code_data_t'(fill_entry_i));
  assign fill_flip = word_t'(inj_mask(inj_i));
  assign fill_word = {fill_check, fill_entry_i} ^ fill_flip;

  // Victim: the way given (a stale copy of the page), else an invalid way, else round robin.
  always_comb begin : victim
    logic found;
    found    = fill_way_valid_i;
    fill_way = fill_way_valid_i ? fill_way_i : rr_q;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (!valid_q[fill_set][w] && !found) begin
        found    = 1'b1;
        fill_way = way_t'(w);
      end
    end
    rr_d = rr_q;
    if (fill_now && !fill_way_valid_i && (fill_way == rr_q)) rr_d = rr_q + way_t'(1);
  end

  for (genvar gw = 0; gw < NumWays; gw++) begin : gen_way
    // A RAM macro whatever the size: one read or one write per cycle, and the compare of the
    // set read takes the next cycle.
    elm_ram_1p #(
        .NumWords  (NumSets),
        .DataWidth (WordWidth),
        .ForceMacro(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (rd_now || (fill_now && (fill_way == way_t'(gw)))),
        .we_i   (!rd_now),
        .addr_i (rd_now ? rd_set : fill_set),
        .wdata_i(fill_word),
        .rdata_o(rdata[gw])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Compare of the set read in the previous cycle
  // ---------------------------------------------------------------------------------------------
  way_vec_t hit_way;
  way_vec_t clear_way;  // invalidated by an invalidating probe or as the way reported in error
  way_vec_t bad;  // valid way whose word fails the check
  check_t [NumWays-1:0] syn;
  way_t bad_way;  // lowest way in error
  logic bad_any;

  // The compare reads the tag fields of each word; the rest is the result payload.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin : word_check
    for (int unsigned w = 0; w < NumWays; w++) begin
      syn[w] =
          code_syndrome(code_data_t'(rdata[w][EntryWidth-1:0]), rdata[w][WordWidth-1:EntryWidth]);
      bad[w] = cmp_valid_q && valid_q[cmp_set_q][w] && (syn[w] != '0);
    end
  end

  elm_prio_enc #(
      .N(NumWays)
  ) u_bad_enc (
      .in_i   (bad),
      .idx_o  (bad_way),
      .valid_o(bad_any)
  );

  // Other ways in error of the set stay valid but never hit; a later read reports them.
  always_comb begin : compare
    tlb_entry_t e;
    logic       page_m;
    for (int unsigned w = 0; w < NumWays; w++) begin
      e = rdata[w][EntryWidth-1:0];
      page_m     = cmp_valid_q && valid_q[cmp_set_q][w] && !bad[w] &&
                   (e.level == page_level_e'(cmp_level_q)) &&
                   (((e.vpn ^ p_vpn_q) & vpn_cmp_mask(page_level_e'(cmp_level_q))) == '0);
      hit_way[w] = !p_inval_q && page_m && (e.g || (e.asid == p_asid_q));
      clear_way[w] = (bad_any && (bad_way == way_t'(w))) ||
          (p_inval_q && page_m && (!p_asid_only_q || (!e.g && (e.asid == p_asid_q))));
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Probe sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin : sequence_next
    seq_busy_d  = seq_busy_q;
    rd_level_d  = rd_level_q;
    cmp_valid_d = 1'b0;
    cmp_level_d = cmp_level_q;
    cmp_set_d   = cmp_set_q;
    done_d      = 1'b0;
    found_d     = found_q;
    res_entry_d = res_entry_q;
    res_way_d   = res_way_q;
    if (probe_start_i) begin
      seq_busy_d  = 1'b1;
      rd_level_d  = 2'd1;
      cmp_valid_d = 1'b1;
      cmp_level_d = 2'd0;
      cmp_set_d   = rd_set;
      found_d     = 1'b0;
    end else if (seq_busy_q) begin
      if (rd_level_q != 2'd3) begin
        cmp_valid_d = 1'b1;
        cmp_level_d = rd_level_q;
        cmp_set_d   = rd_set;
        rd_level_d  = (rd_level_q == 2'd2) ? 2'd3 : rd_level_q + 2'd1;
      end else begin
        seq_busy_d = 1'b0;
        done_d     = 1'b1;
      end
    end
    // First hit in level order (smallest page), lowest way.
    if (cmp_valid_q && !found_q) begin
      for (int unsigned w = NumWays; w > 0; w--) begin
        if (hit_way[w-1]) begin
          found_d     = 1'b1;
          res_entry_d = rdata[w-1][EntryWidth-1:0];
          res_way_d   = way_t'(w - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : seq_ctrl_regs
    if (!rst_ni) begin
      seq_busy_q  <= 1'b0;
      rd_level_q  <= 2'd3;
      cmp_valid_q <= 1'b0;
      cmp_level_q <= 2'd0;
      done_q      <= 1'b0;
      found_q     <= 1'b0;
      rr_q        <= '0;
    end else begin
      seq_busy_q  <= seq_busy_d;
      rd_level_q  <= rd_level_d;
      cmp_valid_q <= cmp_valid_d;
      cmp_level_q <= cmp_level_d;
      done_q      <= done_d;
      found_q     <= found_d;
      rr_q        <= rr_d;
    end
  end

  always_ff @(posedge clk_i) begin : seq_data_regs
    cmp_set_q <= cmp_set_d;
    if (probe_start_i) begin
      p_vpn_q       <= probe_vpn_i;
      p_asid_q      <= probe_asid_i;
      p_inval_q     <= probe_inval_i;
      p_asid_only_q <= probe_asid_only_i;
    end
    if (found_d && !found_q) begin
      res_entry_q <= res_entry_d;
      res_way_q   <= res_way_d;
    end
  end

  assign probe_busy_o  = seq_busy_q;
  assign probe_done_o  = done_q;
  assign probe_hit_o   = found_q && !p_inval_q;
  assign probe_entry_o = res_entry_q;
  assign probe_way_o   = res_way_q;

  // ---------------------------------------------------------------------------------------------
  // Valid and global bits
  // ---------------------------------------------------------------------------------------------
  always_comb begin : valid_next
    valid_d  = valid_q;
    global_d = global_q;
    if (fill_now) begin
      valid_d[fill_set][fill_way]  = 1'b1;
      global_d[fill_set][fill_way] = fill_entry_i.g;
    end
    if (cmp_valid_q) begin
      valid_d[cmp_set_q] = valid_d[cmp_set_q] & ~clear_way;
    end
    if (flush_all_i) begin
      valid_d = '0;
    end else if (flush_nonglobal_i) begin
      valid_d = valid_d & global_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      valid_q  <= '0;
      global_q <= '0;
    end else begin
      valid_q  <= valid_d;
      global_q <= global_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error report: the lowest way in error of each compare, from registers
  // ---------------------------------------------------------------------------------------------
  logic   err_valid_q;
  set_t   err_set_q;
  way_t   err_way_q;
  check_t err_syn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_ctrl_regs
    if (!rst_ni) err_valid_q <= 1'b0;
    else err_valid_q <= bad_any;
  end

  always_ff @(posedge clk_i) begin : err_data_regs
    if (bad_any) begin
      err_set_q <= cmp_set_q;
      err_way_q <= bad_way;
      err_syn_q <= syn[bad_way];
    end
  end

  always_comb begin : error_report
    err_o               = '0;
    err_o.valid         = err_valid_q;
    err_o.uncorrectable = 1'b0;
    err_o.addr          = PAddrWidth'({err_set_q, err_way_q});
    err_o.syndrome      = 8'(err_syn_q);
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumSets < 2 || NumSets > 512) begin : gen_chk_sets
    $fatal(1, "elm_mmu_l2tlb: Cfg.l2tlb_entries / Cfg.l2tlb_ways must be 2..512");
  end
  if (NumWays < 2 || NumWays > 8) begin : gen_chk_ways
    $fatal(1, "elm_mmu_l2tlb: Cfg.l2tlb_ways must be 2..8");
  end
  if (EntryWidth > MaxDataWidth || WordWidth > MaskWidth) begin : gen_chk_width
    $fatal(1, "elm_mmu_l2tlb: the entry is wider than the check code covers");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_start_i |-> !seq_busy_q)
  else $error("elm_mmu_l2tlb: probe started while a probe runs");
  a_start_no_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_start_i |-> !fill_valid_i)
  else $error("elm_mmu_l2tlb: probe started while a fill waits");
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_start_i |-> ##4 probe_done_o)
  else $error("elm_mmu_l2tlb: probe result not four cycles after the start");
  // A way that hits has a word whose check bits agree with it (recomputed here from the RAM
  // data, apart from the compare's own check).
  for (genvar gw = 0; gw < NumWays; gw++) begin : gen_way_sva
    check_t sva_recheck;
    assign sva_recheck = code_check(code_data_t'(rdata[gw][EntryWidth-1:0]));
    a_hit_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hit_way[gw] |-> (rdata[gw][WordWidth-1:EntryWidth] == sva_recheck))
    else $error("elm_mmu_l2tlb: a probe hit a way that fails its check");
  end
  // The way reported was cleared at the edge (no fill writes while a probe compares).
  a_err_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q |-> !valid_q[err_set_q][err_way_q])
  else $error("elm_mmu_l2tlb: a way reported in error is still valid");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {seq_busy_q, done_q, valid_q, fill_ready_o, err_valid_q, inj_fire_o}
  ))
  else $error("elm_mmu_l2tlb: unknown control state");
`endif

endmodule : elm_mmu_l2tlb
