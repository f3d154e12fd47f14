// elm_dcache_lstate: line state of the L1 data cache: valid, dirty, poison and pseudo-LRU bits
// of every way, and the LR/SC reservation.
//
// Function: applies in one cycle every update of the line state: the drop of clean poisoned
//   ways when the core takes an exception, the victim leaving at allocation, the refill's last
//   beat, the DC3 write (dirty), the sweep's reservation (clean), ways dropped for an error, by
//   the sweep or by a snoop. The pseudo-LRU tree of a set points away from the way hit or
//   refilled. The reservation holds the address and way of the last LR that hit; it is cleared
//   by any SC and as soon as its way is seen invalid (eviction, error, snoop invalidation).
// Latency: every update is visible in the cycle after it (registered flops, reset to empty).
// Handshakes: none; the inputs are one-cycle events of the other D-cache modules.
module elm_dcache_lstate
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned NumMshrs = Cfg.mshr_entries,
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb,
    localparam int unsigned PlruW = (NumWays > 1) ? NumWays - 1 : 1
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Exception ------------------------------------------------------------------------------
    input logic trap_i,  // commit took an exception: drop the clean poisoned ways
    // ---- Allocation and refill (MSHRs) ----------------------------------------------------------
    input logic alloc_valid_i,  // a victim leaves the cache
    input logic [SetW-1:0] alloc_set_i,  // its set
    input logic [WayW-1:0] alloc_way_i,  // its way
    input logic fill_last_i,  // a refill's last beat: the line becomes valid
    input logic [SetW-1:0] fill_set_i,  // its set
    input logic [WayW-1:0] fill_way_i,  // its way
    input logic fill_err_i,  // a beat had SLVERR/DECERR: the line is poisoned
    input logic fill_drop_i,  // the refill failed before an exception: the line stays invalid
    input logic [NumMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic [NumMshrs-1:0][LineW-1:0] mshr_line_i,  // its line
    // ---- Lookup pipes (DC2, DC3) ----------------------------------------------------------------
    input logic [NumAgus-1:0] hit_ok_i,  // hit performed (LRU, LR)
    input logic [NumAgus-1:0] s2_tag_hit_i,  // ... through the tags
    input logic [NumAgus-1:0][WayW-1:0] s2_way_i,  // hit way
    input dc_op_e [NumAgus-1:0] s2_op_i,  // operation
    input paddr_t [NumAgus-1:0] s2_pa_i,  // address
    input logic [NumAgus-1:0] sc_clear_i,  // an SC clears the reservation
    input logic [NumAgus-1:0] inv_valid_i,  // ways of a set dropped for an error
    input logic [NumAgus-1:0][SetW-1:0] inv_set_i,  // that set
    input logic [NumAgus-1:0][NumWays-1:0] inv_ways_i,  // those ways
    input logic dc3_valid_i,  // a word is written in DC3
    input logic dc3_scrub_i,  // ... by a scrub (not dirty)
    input logic [SetW-1:0] dc3_set_i,  // its set
    input logic [WayW-1:0] dc3_way_i,  // its way
    // ---- Clean sweep ----------------------------------------------------------------------------
    input logic cln_reserve_i,  // the sweep takes a dirty way: clean from now on
    input logic [SetW-1:0] cln_set_i,  // the sweep's set
    input logic [WayW-1:0] cln_reserve_way_i,  // the way taken
    input logic cln_inv_valid_i,  // ways dropped for a tag-parity error
    input logic [NumWays-1:0] cln_inv_ways_i,  // those ways
    // ---- Snoop ----------------------------------------------------------------------------------
    input logic snp_upd_valid_i,  // a snoop updates a set
    input logic [SetW-1:0] snp_upd_set_i,  // the set
    input logic [NumWays-1:0] snp_upd_inv_i,  // ways invalidated
    input logic [NumWays-1:0] snp_upd_clean_i,  // ways marked clean
    // ---- Line state -----------------------------------------------------------------------------
    output logic [NumSets-1:0][NumWays-1:0] valid_o,  // valid bits
    output logic [NumSets-1:0][NumWays-1:0] dirty_o,  // dirty bits
    output logic [NumSets-1:0][NumWays-1:0] poison_o,  // poison bits (refill error)
    output logic [NumSets-1:0][PlruW-1:0] plru_o,  // pseudo-LRU trees
    output logic res_valid_o,  // LR reservation held
    output paddr_t res_addr_o  // its address
);

  typedef logic [WayW-1:0] way_t;
  typedef logic [PlruW-1:0] plru_t;

  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t       b;
    int unsigned node;
    logic        dir;
    b    = bits;
    node = 0;
    for (int unsigned l = 0; l < WayW; l++) begin
      dir     = way[WayW-1-l];
      b[node] = ~dir;  // point away from the way just used
      node    = 2 * node + 1 + int'(dir);
    end
    return b;
  endfunction

  logic [NumSets-1:0][NumWays-1:0] valid_q, valid_d;
  logic [NumSets-1:0][NumWays-1:0] dirty_q, dirty_d;
  logic [NumSets-1:0][NumWays-1:0] poison_q, poison_d;
  plru_t [NumSets-1:0] plru_q, plru_d;

  // Reservation of LR/SC: the address of the LR in a line that stays in the cache. Cleared by
  // any SC, and as soon as its way is seen invalid (eviction, error, snoop invalidation): a line
  // that left the cache can no longer be watched. An SC succeeds only at the same address.
  logic res_valid_q, res_valid_d;
  paddr_t res_addr_q, res_addr_d;
  way_t res_way_q, res_way_d;

  // ---------------------------------------------------------------------------------------------
  // Valid, dirty and poison bits
  // ---------------------------------------------------------------------------------------------
  // Ways dropped for an error (a clean copy is refetched; dirty data there is lost), by the
  // sweep's parity check or by a snoop; applied after the updates below.
  logic [NumSets-1:0][NumWays-1:0] drop_ways;
  logic [NumSets-1:0][NumWays-1:0] clean_ways;

  always_comb begin : line_drop
    drop_ways  = '0;
    clean_ways = '0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (inv_valid_i[p]) drop_ways[inv_set_i[p]] |= inv_ways_i[p];
    end
    if (cln_inv_valid_i) drop_ways[cln_set_i] |= cln_inv_ways_i;
    if (snp_upd_valid_i) begin
      drop_ways[snp_upd_set_i] |= snp_upd_inv_i;
      clean_ways[snp_upd_set_i] |= snp_upd_clean_i;
    end
  end

  always_comb begin : line_state_next
    valid_d  = valid_q;
    dirty_d  = dirty_q;
    poison_d = poison_q;
    // A line refilled with a bus error answers every lookup with poisoned (each load or walk
    // that needs it faults, also a re-walk after a dropped fault record) until the core takes
    // an exception; then it is dropped, so the access retried after the trap refetches: one
    // exception per failed refill. No write is merged into it (elm_dcache_dc2), so it is always
    // clean. A refill still in flight whose error came before the exception is discarded by its
    // MSHR: its last beat (fill_drop_i, also in the trap's cycle) leaves the way invalid.
    if (trap_i) begin
      valid_d = valid_q & ~(poison_q & ~dirty_q);
    end
    // The victim leaves the cache at allocation: no new hit, no drain write.
    if (alloc_valid_i) begin
      valid_d[alloc_set_i][alloc_way_i] = 1'b0;
    end
    if (fill_last_i) begin
      valid_d[fill_set_i][fill_way_i]  = !fill_drop_i;
      dirty_d[fill_set_i][fill_way_i]  = 1'b0;
      poison_d[fill_set_i][fill_way_i] = fill_err_i;
    end
    if (dc3_valid_i && !dc3_scrub_i) begin
      dirty_d[dc3_set_i][dc3_way_i] = 1'b1;
    end
    // The sweep's line is clean from its reservation on: no store writes during the sweep.
    if (cln_reserve_i) begin
      dirty_d[cln_set_i][cln_reserve_way_i] = 1'b0;
    end
    valid_d = valid_d & ~drop_ways;
    dirty_d = dirty_d & ~drop_ways & ~clean_ways;
  end

  // ---------------------------------------------------------------------------------------------
  // LR/SC reservation
  // ---------------------------------------------------------------------------------------------
  // A reservation taken through a refilled chunk waits for its line to become valid.
  logic res_refilling;

  always_comb begin : reservation_refill
    res_refilling = 1'b0;
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      res_refilling |= mshr_busy_i[m] && (mshr_line_i[m] == res_addr_q[PAddrWidth-1:SetIdxLsb]);
    end
  end

  always_comb begin : reservation_next
    res_valid_d = res_valid_q && (valid_q[res_addr_q[SetIdxLsb+:SetW]][res_way_q] || res_refilling);
    res_addr_d = res_addr_q;
    res_way_d = res_way_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (hit_ok_i[p] && (s2_op_i[p] == DcOpLr)) begin
        res_valid_d = 1'b1;
        res_addr_d  = s2_pa_i[p];
        res_way_d   = s2_way_i[p];
      end
      if (sc_clear_i[p]) res_valid_d = 1'b0;
    end
    if (alloc_valid_i && (alloc_set_i == res_addr_q[SetIdxLsb+:SetW]) &&
        (alloc_way_i == res_way_q)) begin
      res_valid_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pseudo-LRU
  // ---------------------------------------------------------------------------------------------
  always_comb begin : plru_next
    plru_d = plru_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (hit_ok_i[p] && s2_tag_hit_i[p]) begin
        plru_d[s2_pa_i[p][SetIdxLsb+:SetW]] =
            plru_touch(plru_d[s2_pa_i[p][SetIdxLsb+:SetW]], s2_way_i[p]);
      end
    end
    if (fill_last_i) begin
      plru_d[fill_set_i] = plru_touch(plru_d[fill_set_i], fill_way_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      valid_q     <= '0;
      dirty_q     <= '0;
      poison_q    <= '0;
      plru_q      <= '0;
      res_valid_q <= 1'b0;
      res_addr_q  <= '0;
      res_way_q   <= '0;
    end else begin
      valid_q     <= valid_d;
      dirty_q     <= dirty_d;
      poison_q    <= poison_d;
      plru_q      <= plru_d;
      res_valid_q <= res_valid_d;
      res_addr_q  <= res_addr_d;
      res_way_q   <= res_way_d;
    end
  end

  assign valid_o     = valid_q;
  assign dirty_o     = dirty_q;
  assign poison_o    = poison_q;
  assign plru_o      = plru_q;
  assign res_valid_o = res_valid_q;
  assign res_addr_o  = res_addr_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWays < 2 || !elm_cfg_pkg::is_pow2(NumWays)) begin : gen_chk_ways
    $fatal(1, "elm_dcache_lstate: Cfg.dcache_ways must be a power of two, at least 2");
  end
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_dcache_lstate: Cfg.num_agus must be in 1..MaxAgus");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // No write is merged into a poisoned line, so a write-back never carries bytes that the
  // failed refill did not deliver.
  a_no_poison_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & dirty_q & poison_q) == '0)
  else $error("elm_dcache_lstate: a poisoned line is dirty");
  a_fill_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_last_i |-> !drop_ways[fill_set_i][fill_way_i])
  else $error("elm_dcache_lstate: a way is refilled and dropped in one cycle");
  a_res_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(res_valid_q))
  else $error("elm_dcache_lstate: unknown reservation valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_lstate
