// elm_dcache_dc2: DC2 and DC3 stages of the lookup pipes of the L1 data cache.
//
// Function: registers the DC1 results of every pipe, corrects the selected word (SECDED), and
//   decides each response: hit, miss (merge into an MSHR or allocate one, at most one
//   allocation per cycle, lowest pipe first), no MSHR, or conflict. Contains array errors:
//   a single-bit error is corrected, reported and scrubbed (the corrected word written back in
//   DC3 when the DC3 port is free); a double-bit error in a clean line invalidates the way and
//   replays the lookup (the replay misses and refetches); a double-bit error in dirty data is a
//   hit with ecc_err for a load and stays poisoned under a partial write; a tag-parity error
//   invalidates the failing ways (a dirty one is lost, uncorrected). Each pipe reports at most
//   one error event per pass; a pass whose event is not taken (the write-back buffer's event
//   and lower pipes first) replays without acting. A write (drain, AMO write, SC) or an
//   allocation on the line of an open snoop replays. Merges the drain's bytes with the word
//   (or the newer copy written one or two cycles before) into the DC3 write register. A write
//   into a poisoned line (its refill failed) is never merged: a drain or AMO write completes
//   unperformed (poison_drop_o, the bus-error interrupt), an SC fails. One write per DC2 cycle
//   (one DC3 register): a lower pipe's write replays beside a last-pipe write that hit in DC1,
//   and a write replays into a way that another pipe or the snoop drops for tag parity now.
// Latency: DC1 results registered, responses combinational in DC2, drain or scrub write in DC3.
// Handshakes: dc_kill_i in DC2 cancels the allocation and the drain write of its pipe.
module elm_dcache_dc2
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
    localparam int unsigned BankW = $clog2(LineWords),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // ---- DC1 results per pipe -------------------------------------------------------------------
    input logic [NumAgus-1:0] d1_vld_i,  // a lookup in DC1
    input dc_req_t [NumAgus-1:0] d1_req_i,  // its request
    input logic [NumAgus-1:0] d1_hit_i,  // tag or chunk hit
    input logic [NumAgus-1:0] d1_tag_hit_i,  // tag hit
    input logic [NumAgus-1:0] d1_mshr_only_i,  // chunk hit only
    input logic [NumAgus-1:0][WayW-1:0] d1_way_i,  // hit way
    input logic [NumAgus-1:0][CodeWidth-1:0] d1_code_i,  // code of the hit way
    input logic [NumAgus-1:0] d1_conflict_i,  // port conflict
    input logic [NumAgus-1:0][NumMshrs-1:0] d1_mshr_match_i,  // MSHRs of the line
    input logic [NumAgus-1:0] d1_vic_valid_i,  // a victim exists
    input logic [NumAgus-1:0][WayW-1:0] d1_vic_way_i,  // victim way
    input logic [NumAgus-1:0][TagWidth-1:0] d1_vic_tag_i,  // victim tag
    input logic [NumAgus-1:0] d1_poisoned_i,  // line poisoned
    input logic [NumAgus-1:0][NumWays-1:0] d1_perr_i,  // tag parity errors
    input logic [NumAgus-1:0] d1_perr_dirty_i,  // ... in a dirty way
    // ---- LSU ------------------------------------------------------------------------------------
    input logic [NumAgus-1:0] dc_kill_i,  // DC2: no allocation, no write
    output dc_rsp_t [NumAgus-1:0] dc_rsp_o,  // DC2: outcome per pipe
    // ---- Line state, MSHRs, WBB, reservation, snoop ---------------------------------------------
    input logic [NumSets-1:0][NumWays-1:0] valid_i,  // valid bits
    input logic [NumSets-1:0][NumWays-1:0] dirty_i,  // dirty bits
    input logic [NumMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic [NumMshrs-1:0][LineW-1:0] mshr_line_i,  // its line
    input logic [NumMshrs-1:0][WayW-1:0] mshr_way_i,  // its way
    input logic mshr_free_i,  // an MSHR is free
    input mshr_idx_t mshr_alloc_idx_i,  // the one allocated
    input logic wbb_free_i,  // a WBB entry is free
    input logic res_valid_i,  // LR reservation held
    input paddr_t res_addr_i,  // its address
    input logic snp_open_i,  // a snoop is open
    input logic [LineW-1:0] snp_line_i,  // on this line
    input logic snp_resv_i,  // the snoop holds a way
    input logic [SetW-1:0] snp_set_i,  // its set
    input logic [WayW-1:0] snp_way_i,  // its way
    input logic [NumWays-1:0] snp_drop_i,  // ways the snoop may drop for tag parity (snp_set_i)
    input logic ev_busy_i,  // the event port is taken
    // ---- Allocation (to the MSHRs and the WBB) --------------------------------------------------
    output logic alloc_valid_o,  // allocate an MSHR
    output paddr_t alloc_pa_o,  // missing address
    output logic [WayW-1:0] alloc_way_o,  // victim way
    output logic [SetW-1:0] alloc_set_o,  // victim set
    output logic alloc_evict_o,  // victim dirty
    output logic [TagWidth-1:0] alloc_vic_tag_o,  // victim tag
    // ---- Line-state updates ---------------------------------------------------------------------
    output logic [NumAgus-1:0] hit_ok_o,  // hit performed (LRU, LR)
    output logic [NumAgus-1:0] s2_tag_hit_o,  // ... through the tags
    output logic [NumAgus-1:0][WayW-1:0] s2_way_o,  // hit way
    output dc_op_e [NumAgus-1:0] s2_op_o,  // operation
    output paddr_t [NumAgus-1:0] s2_pa_o,  // address
    output logic [NumAgus-1:0] sc_clear_o,  // an SC clears the reservation
    output logic [NumAgus-1:0] inv_valid_o,  // invalidate ways of a set
    output logic [NumAgus-1:0][SetW-1:0] inv_set_o,  // that set
    output logic [NumAgus-1:0][NumWays-1:0] inv_ways_o,  // those ways
    output logic drain_busy_o,  // a write in DC1..DC3
    output logic poison_drop_o,  // a write into a poisoned line was not performed
    // ---- Error events ---------------------------------------------------------------------------
    output logic [NumAgus-1:0] ev_want_o,  // a pass has an event
    output elm_safety_pkg::err_event_t [NumAgus-1:0] ev_o,  // the event
    // ---- DC3 write ------------------------------------------------------------------------------
    output logic dc3_valid_o,  // a word is written
    output logic dc3_scrub_o,  // ... by a scrub (not dirty)
    output logic [SetW-1:0] dc3_set_o,  // set
    output logic [WayW-1:0] dc3_way_o,  // way
    output logic [BankW-1:0] dc3_bank_o,  // bank
    output logic [CodeWidth-1:0] dc3_code_o  // code word
);

  import elm_safety_pkg::*;

  typedef logic [SetW-1:0] set_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [CodeWidth-1:0] code_t;

  // Poison code: the check bits XORed with a weight-7 syndrome. Hsiao columns have weight 1, 3
  // or 5, so the word reads as a double-bit error however its data bits are merged later, and
  // one further flip of any bit gives an even, non-zero syndrome: still a double-bit error,
  // never a corrected word (checked at elaboration against elm_secded72_pkg below).
  localparam logic [7:0] PoisonSyndrome = 8'h7f;
  localparam code_t PoisonMask = {PoisonSyndrome, 64'b0};
  localparam int unsigned Last = NumAgus - 1;  // the pipe of the walker port's A/D write

  // The poison syndrome is no column of the matrix, and no single flip turns it into zero or a
  // column (a correctable word).
  function automatic logic poison_code_ok();
    logic [CodeWidth-1:0][7:0] cols;
    logic ok;
    for (int unsigned i = 0; i < 64; i++) cols[i] = elm_secded72_pkg::DataColumns[i];
    for (int unsigned i = 0; i < 8; i++) cols[64+i] = 8'(1) << i;
    ok = (PoisonSyndrome != '0);
    for (int unsigned i = 0; i < CodeWidth; i++) begin
      if (PoisonSyndrome == cols[i]) ok = 1'b0;
      if ((PoisonSyndrome ^ cols[i]) == '0) ok = 1'b0;
      for (int unsigned j = 0; j < CodeWidth; j++) begin
        if ((PoisonSyndrome ^ cols[i]) == cols[j]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic is_wr(dc_op_e op);
    return (op == DcOpStore) || (op == DcOpSc);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DC1 to DC2 register
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    dc_req_t             req;
    logic                hit;
    logic                tag_hit;
    logic                mshr_only;
    way_t                way;
    code_t               code;
    logic                conflict;
    logic [NumMshrs-1:0] mshr_match;
    logic                vic_valid;
    way_t                vic_way;
    logic [TagWidth-1:0] vic_tag;
    logic                poisoned;
    logic [NumWays-1:0]  perr;
    logic                perr_dirty;
  } s2_t;

  typedef struct packed {
    set_t  set;
    way_t  way;
    bank_t bank;
    word_t data;
    logic  poison;
    logic  scrub;
  } wr_t;

  s2_t  [NumAgus-1:0] s2_q;
  logic [NumAgus-1:0] vld_q;
  wr_t dc3_q, dc3_d;
  /* verilator lint_off UNUSEDSIGNAL */  // the scrub flag of the older word is not needed
  wr_t dc4_q;  // word written one cycle ago (bypass source)
  /* verilator lint_on UNUSEDSIGNAL */
  logic dc3_vld_q, dc3_vld_d, dc4_vld_q;
  code_t dc3_code_q, dc3_code;

  always_ff @(posedge clk_i) begin : s2_regs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (d1_vld_i[p]) begin
        s2_q[p].req        <= d1_req_i[p];
        s2_q[p].hit        <= d1_hit_i[p];
        s2_q[p].tag_hit    <= d1_tag_hit_i[p];
        s2_q[p].mshr_only  <= d1_mshr_only_i[p];
        s2_q[p].way        <= d1_way_i[p];
        s2_q[p].code       <= d1_code_i[p];
        s2_q[p].conflict   <= d1_conflict_i[p];
        s2_q[p].mshr_match <= d1_mshr_match_i[p];
        s2_q[p].vic_valid  <= d1_vic_valid_i[p];
        s2_q[p].vic_way    <= d1_vic_way_i[p];
        s2_q[p].vic_tag    <= d1_vic_tag_i[p];
        s2_q[p].poisoned   <= d1_poisoned_i[p];
        s2_q[p].perr       <= d1_perr_i[p];
        s2_q[p].perr_dirty <= d1_perr_dirty_i[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------------------------
  word_t [NumAgus-1:0]      dec_data;
  logic  [NumAgus-1:0][7:0] dec_syn;
  logic  [NumAgus-1:0]      dec_single;
  logic  [NumAgus-1:0]      dec_double;

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_dec
    elm_secded72_dec u_dec (
        .code_i      (s2_q[gp].code),
        .data_o      (dec_data[gp]),
        .syndrome_o  (dec_syn[gp]),
        .single_err_o(dec_single[gp]),
        .double_err_o(dec_double[gp])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Per-pipe facts: bypass of a newer copy, dirtiness of the hit line as of now, snoop freeze
  // ---------------------------------------------------------------------------------------------
  logic [NumAgus-1:0] byp3;  // the word was written by the DC3 write of this cycle
  logic [NumAgus-1:0] byp4;  // ... or by the one of the previous cycle (after this read)
  logic [NumAgus-1:0] line_dirty;  // hit line dirty, or a write into it is under way
  logic [NumAgus-1:0] vic_dirty;  // victim dirty, or its DC3 write is under way
  logic [NumAgus-1:0] frozen;  // the line of an open snoop
  logic [NumAgus-1:0] snp_vic;  // the victim is the way an open snoop holds
  logic [NumAgus-1:0] stale_wr;  // a write whose tag hit was invalidated since DC1
  logic [NumAgus-1:0] wr_lose;  // a write beside a last-pipe write hit: it replays
  logic [NumAgus-1:0] pre_ok;  // no port conflict, no stale or losing write
  logic [NumAgus-1:0] drop_wr_way;  // a write whose hit way may be dropped in this cycle
  logic [NumAgus-1:0] perr_dirty;  // a parity-failed way is dirty or being written in DC3
  logic [NumAgus-1:0] vic_wr;  // a write in DC2 that may be performed hits the victim way

  always_comb begin : facts
    for (int unsigned p = 0; p < NumAgus; p++) begin
      set_t  set;
      bank_t bank;
      set = s2_q[p].req.pa[SetIdxLsb+:SetW];
      bank = s2_q[p].req.pa[BankLsb+:BankW];
      byp3[p]       = dc3_vld_q && (dc3_q.set == set) && (dc3_q.way == s2_q[p].way) &&
                      (dc3_q.bank == bank);
      byp4[p]       = dc4_vld_q && (dc4_q.set == set) && (dc4_q.way == s2_q[p].way) &&
                      (dc4_q.bank == bank);
      line_dirty[p] = dirty_i[set][s2_q[p].way] ||
                      (dc3_vld_q && !dc3_q.scrub && (dc3_q.set == set) &&
                       (dc3_q.way == s2_q[p].way));
      vic_dirty[p]  = (valid_i[set][s2_q[p].vic_way] && dirty_i[set][s2_q[p].vic_way]) ||
                      (dc3_vld_q && !dc3_q.scrub && (dc3_q.set == set) &&
                       (dc3_q.way == s2_q[p].vic_way));
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if (vld_q[q] && is_wr(
                s2_q[q].req.op
            ) && s2_q[q].hit && (s2_q[q].req.pa[SetIdxLsb+:SetW] == set)) begin
          if ((q != p) && (s2_q[q].way == s2_q[p].way)) line_dirty[p] = 1'b1;
        end
      end
      frozen[p] = snp_open_i && (snp_line_i == s2_q[p].req.pa[PAddrWidth-1:SetIdxLsb]);
      snp_vic[p] = snp_resv_i && (snp_set_i == set) && (snp_way_i == s2_q[p].vic_way);
      // A write whose DC1 tag hit has been invalidated since (an allocation, an error or a
      // snoop of the previous cycle) would land in a line that has left the cache.
      stale_wr[p] = is_wr(s2_q[p].req.op) && s2_q[p].tag_hit && !valid_i[set][s2_q[p].way];
      // One DC3 register: a lower pipe's write replays beside a last-pipe write that hit in DC1
      // (the walker port's A/D write comes on the last pipe on its own). From the DC1-to-DC2
      // registers only, so the decision does not wait for the last pipe's classification.
      wr_lose[p] = (p != Last) && is_wr(s2_q[p].req.op) && vld_q[Last] &&
          is_wr(s2_q[Last].req.op) && s2_q[Last].hit && !s2_q[Last].conflict;
      pre_ok[p] = vld_q[p] && !s2_q[p].conflict && !stale_wr[p] && !wr_lose[p];
      // The failed ways lose their data: a DC3 write of this cycle (answered DcHit one cycle
      // ago), whose dirty bit is set only at the end of this cycle, counts as dirty data.
      perr_dirty[p] = s2_q[p].perr_dirty || (|(s2_q[p].perr & dirty_i[set])) ||
                      (dc3_vld_q && !dc3_q.scrub && (dc3_q.set == set) &&
                       s2_q[p].perr[dc3_q.way]);
    end
  end

  // Each pipe checks the parity of its own tag copy, while the valid bits are shared: a write
  // hit through one copy into a way that another pipe (through its copy) or the snoop drops for
  // a tag-parity error in this cycle would be answered DcHit and lost with the way. It replays
  // instead, and the replay misses and refetches the line. From registers (the DC1-to-DC2
  // registers and the snoop's SnpAct registers): a set compare and a way select.
  always_comb begin : drop_guard
    for (int unsigned p = 0; p < NumAgus; p++) begin
      set_t set;
      logic wr_hit;
      set = s2_q[p].req.pa[SetIdxLsb+:SetW];
      wr_hit = is_wr(s2_q[p].req.op) && s2_q[p].hit;
      drop_wr_way[p] = wr_hit && (snp_set_i == set) && snp_drop_i[s2_q[p].way];
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if ((q != p) && pre_ok[q] && (s2_q[q].req.pa[SetIdxLsb+:SetW] == set) &&
            s2_q[q].perr[s2_q[p].way] && wr_hit) begin
          drop_wr_way[p] = 1'b1;
        end
      end
    end
  end

  // A write in DC2 into the victim way makes the victim dirty (its DC3 write lands before the
  // readout). A write that replays for a port conflict, a stale or losing hit, a same-cycle
  // drop or the snoop freeze does not count, so that no clean line is written back for it (a
  // snoop of that line would find the write-back and answer dirty). From registers: the
  // other pipe's replay conditions above, a set compare and a way compare.
  always_comb begin : victim_written
    for (int unsigned p = 0; p < NumAgus; p++) begin
      set_t set;
      set = s2_q[p].req.pa[SetIdxLsb+:SetW];
      vic_wr[p] = 1'b0;
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if (pre_ok[q] && !drop_wr_way[q] && !frozen[q] && is_wr(
                s2_q[q].req.op
            ) && s2_q[q].hit && (s2_q[q].req.pa[SetIdxLsb+:SetW] == set) &&
                (s2_q[q].way == s2_q[p].vic_way)) begin
          vic_wr[p] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error classification per pipe (independent of the event grant)
  // ---------------------------------------------------------------------------------------------
  logic [NumAgus-1:0] base_ok;  // no port conflict
  logic [NumAgus-1:0] pe;  // tag-parity error in some way of the set
  logic [NumAgus-1:0] wr_wait;  // write into a line still being refilled
  logic [NumAgus-1:0] frz_wr;  // write hit on the line of an open snoop
  logic [NumAgus-1:0] ld_stale;  // load whose erroneous word was rewritten since its read
  logic [NumAgus-1:0] ecc;  // SECDED error in the word of a line in the array
  logic [NumAgus-1:0] ecc_fill;  // double-bit error in a chunk of a line still refilling
  logic [NumAgus-1:0] ev_grant;

  always_comb begin : classify
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic err;
      logic is_load;
      is_load = !is_wr(s2_q[p].req.op);
      err = s2_q[p].hit && (dec_single[p] || dec_double[p]);
      base_ok[p] = pre_ok[p] && !drop_wr_way[p];
      pe[p] = base_ok[p] && (|s2_q[p].perr);
      wr_wait[p] = base_ok[p] && !pe[p] && !is_load && s2_q[p].hit && s2_q[p].mshr_only;
      frz_wr[p] = base_ok[p] && !pe[p] && !wr_wait[p] && !is_load && s2_q[p].hit && frozen[p];
      ld_stale[p] = base_ok[p] && !pe[p] && is_load && err && (byp3[p] || byp4[p]);
      ecc_fill[p] = base_ok[p] && !pe[p] && is_load && err && !ld_stale[p] &&
                    s2_q[p].mshr_only && dec_double[p];
      ecc[p]      = base_ok[p] && !pe[p] && !wr_wait[p] && !frz_wr[p] && !ld_stale[p] &&
                    !ecc_fill[p] && err && !(is_wr(s2_q[p].req.op) && (byp3[p] || byp4[p]));
      ev_want_o[p] = pe[p] || ecc[p];
    end
  end

  // The write-back buffer's event, then lower pipes first.
  always_comb begin : event_grant
    logic taken;
    taken = ev_busy_i;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ev_grant[p] = ev_want_o[p] && !taken;
      taken       = taken || ev_want_o[p];
    end
  end

  always_comb begin : events
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ev_o[p] = '0;
      if (pe[p]) begin
        // A dirty way lost through its tag is uncorrected; a load that finds no other hit
        // takes the precise exception itself, otherwise the safety unit requests it.
        ev_o[p].err.valid         = ev_grant[p];
        ev_o[p].err.uncorrectable = perr_dirty[p];
        ev_o[p].err.addr          = {s2_q[p].req.pa[PAddrWidth-1:SetIdxLsb], 6'b000000};
        ev_o[p].err.syndrome      = 8'h01;
        ev_o[p].src               = SrcDcTag;
        ev_o[p].trap              = perr_dirty[p] && !(!is_wr(s2_q[p].req.op) && !s2_q[p].hit);
      end else begin
        // A double-bit error in a clean line is recovered by refetch (corrected severity);
        // in dirty data it is uncorrected, and the load that reads it traps on it.
        ev_o[p].err.valid         = ev_grant[p];
        ev_o[p].err.uncorrectable = dec_double[p] && line_dirty[p];
        ev_o[p].err.addr          = {s2_q[p].req.pa[PAddrWidth-1:BankLsb], 3'b000};
        ev_o[p].err.syndrome      = dec_syn[p];
        ev_o[p].src               = SrcDcData;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Responses and miss handling
  // ---------------------------------------------------------------------------------------------
  logic [NumAgus-1:0] scrub_req;  // a load corrected a single-bit error: write the word back
  logic [NumAgus-1:0] poison_wr;  // a write merges into a word with a double-bit error
  logic [NumAgus-1:0] drop_wr;  // a write into a poisoned line is not performed

  always_comb begin : dc2_miss
    alloc_valid_o   = 1'b0;
    alloc_pa_o      = '0;
    alloc_way_o     = '0;
    alloc_evict_o   = 1'b0;
    alloc_vic_tag_o = '0;
    alloc_set_o     = '0;
    hit_ok_o        = '0;
    scrub_req       = '0;
    poison_wr       = '0;
    drop_wr         = '0;
    inv_valid_o     = '0;
    inv_set_o       = '0;
    inv_ways_o      = '0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic      [NumMshrs-1:0] match_now;
      logic                     lost;
      logic                     vic_reserved;
      mshr_idx_t                match_idx;
      mshr_idx_t                vic_idx;
      set_t                     set;
      logic                     is_load;

      set          = s2_q[p].req.pa[SetIdxLsb+:SetW];
      is_load      = !is_wr(s2_q[p].req.op);
      match_idx    = '0;
      vic_idx      = '0;
      vic_reserved = 1'b0;
      for (int m = NumMshrs - 1; m >= 0; m--) begin
        match_now[m] = mshr_busy_i[m] && (mshr_line_i[m] == s2_q[p].req.pa[PAddrWidth-1:SetIdxLsb]);
        if (match_now[m]) match_idx = mshr_idx_t'(m);
        if (mshr_busy_i[m] && (mshr_line_i[m][SetW-1:0] == set) &&
            (mshr_way_i[m] == s2_q[p].vic_way)) begin
          vic_reserved = 1'b1;
          vic_idx      = mshr_idx_t'(m);
        end
      end
      // An MSHR seen in DC1 has finished since: the line is now valid, look again.
      lost                 = |(s2_q[p].mshr_match & ~mshr_busy_i);

      dc_rsp_o[p]          = '0;
      dc_rsp_o[p].valid    = vld_q[p];
      dc_rsp_o[p].data     = dec_data[p];
      dc_rsp_o[p].poisoned = s2_q[p].poisoned;
      if (!base_ok[p]) begin
        dc_rsp_o[p].status = DcConflict;
      end else if (pe[p]) begin
        if (ev_grant[p]) begin
          inv_valid_o[p] = 1'b1;
          inv_set_o[p]   = set;
          inv_ways_o[p]  = s2_q[p].perr;
        end
        if (ev_grant[p] && is_load && perr_dirty[p] && !s2_q[p].hit) begin
          dc_rsp_o[p].status  = DcHit;
          dc_rsp_o[p].ecc_err = 1'b1;
        end else begin
          dc_rsp_o[p].status = DcConflict;
        end
      end else if (wr_wait[p] && (|match_now)) begin
        // A write into a line still being refilled would be marked clean by the last beat: it
        // waits for the MSHR to finish.
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = match_idx;
      end else if (wr_wait[p] || frz_wr[p] || ld_stale[p] || ecc_fill[p]) begin
        // MSHR finished since DC1, the line of an open snoop, a word rewritten since it was
        // read, or a damaged chunk of a line not yet valid: look again.
        dc_rsp_o[p].status = DcConflict;
      end else if (ecc[p] && !ev_grant[p]) begin
        dc_rsp_o[p].status = DcConflict;
      end else if (ecc[p] && dec_double[p] && !line_dirty[p]) begin
        // Clean copy in memory: drop the line, the replay misses and refetches it.
        dc_rsp_o[p].status         = DcConflict;
        inv_valid_o[p]             = 1'b1;
        inv_set_o[p]               = set;
        inv_ways_o[p]              = '0;
        inv_ways_o[p][s2_q[p].way] = 1'b1;
      end else if (s2_q[p].req.op == DcOpSc) begin
        // Store-conditional: written only on a hit of the reserved line; never allocates. Its
        // line's other bytes never came from memory when the line is poisoned: it fails.
        dc_rsp_o[p].status = DcHit;
        dc_rsp_o[p].sc_fail = !(s2_q[p].hit && res_valid_i && (res_addr_i == s2_q[p].req.pa)) ||
                              s2_q[p].poisoned;
        hit_ok_o[p] = !dc_kill_i[p] && !dc_rsp_o[p].sc_fail;
        poison_wr[p] = ecc[p] && dec_double[p];
      end else if (s2_q[p].hit && !is_load && s2_q[p].poisoned) begin
        // A drain or AMO write into a line whose refill failed: merging would make the line
        // dirty with bytes memory never delivered. It completes unperformed (the store was
        // committed and cannot fault precisely) and raises the bus-error interrupt.
        dc_rsp_o[p].status = DcHit;
        drop_wr[p]         = !dc_kill_i[p];
      end else if (s2_q[p].hit) begin
        dc_rsp_o[p].status  = DcHit;
        dc_rsp_o[p].ecc_err = ecc[p] && dec_double[p] && is_load;
        hit_ok_o[p]         = !dc_kill_i[p];
        scrub_req[p]        = ecc[p] && dec_single[p] && is_load && !s2_q[p].mshr_only;
        poison_wr[p]        = ecc[p] && dec_double[p] && !is_load;
      end else if (lost) begin
        dc_rsp_o[p].status = DcConflict;
      end else if (|match_now) begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = match_idx;
      end else if (alloc_valid_o &&
                   (alloc_pa_o[PAddrWidth-1:SetIdxLsb] ==
                    s2_q[p].req.pa[PAddrWidth-1:SetIdxLsb])) begin
        // Same line allocated by a lower pipe in this cycle: merge.
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = mshr_alloc_idx_i;
      end else if (vic_reserved) begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = vic_idx;
      end else if (alloc_valid_o || frozen[p] || snp_vic[p]) begin
        // One allocation per cycle; none for the line of an open snoop or into its way.
        dc_rsp_o[p].status = DcConflict;
      end else if (!s2_q[p].vic_valid || !mshr_free_i ||
                   ((vic_dirty[p] || vic_wr[p]) && !wbb_free_i)) begin
        dc_rsp_o[p].status = DcNoMshr;
      end else begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = mshr_alloc_idx_i;
        if (!dc_kill_i[p]) begin
          alloc_valid_o   = 1'b1;
          alloc_pa_o      = s2_q[p].req.pa;
          alloc_way_o     = s2_q[p].vic_way;
          alloc_evict_o   = vic_dirty[p] || vic_wr[p];
          alloc_vic_tag_o = s2_q[p].vic_tag;
          alloc_set_o     = set;
        end
      end
    end
  end

  // An SC clears the reservation when its outcome is final (hit or miss); an SC answered
  // DcConflict (a port conflict, or an open snoop of its line) replays with the reservation kept.
  always_comb begin : sc_clear
    for (int unsigned p = 0; p < NumAgus; p++) begin
      sc_clear_o[p] = vld_q[p] && (s2_q[p].req.op == DcOpSc) && !s2_q[p].conflict &&
                      !dc_kill_i[p] && (dc_rsp_o[p].status inside {DcHit, DcMiss});
    end
  end

  always_comb begin : s2_out
    for (int unsigned p = 0; p < NumAgus; p++) begin
      s2_tag_hit_o[p] = s2_q[p].tag_hit;
      s2_way_o[p]     = s2_q[p].way;
      s2_op_o[p]      = s2_q[p].req.op;
      s2_pa_o[p]      = s2_q[p].req.pa;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Drain merge and scrub: the word may have been written by the one or two writes ahead of this
  // one after this pass read it; take the newer copy (and its poison) from DC3 or DC4. A drain
  // has the DC3 port before a scrub; a scrub that loses it is done by a later read.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : dc2_drain
    dc3_d     = '0;
    dc3_vld_d = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      word_t base;
      word_t merged;
      logic  base_poison;
      base        = dec_data[p];
      base_poison = poison_wr[p];
      if (byp4[p]) begin
        base        = dc4_q.data;
        base_poison = dc4_q.poison;
      end
      if (byp3[p]) begin
        base        = dc3_q.data;
        base_poison = dc3_q.poison;
      end
      for (int unsigned k = 0; k < WordBytes; k++) begin
        merged[8*k+:8] = s2_q[p].req.be[k] ? s2_q[p].req.wdata[8*k+:8] : base[8*k+:8];
      end
      if (hit_ok_o[p] && is_wr(s2_q[p].req.op)) begin
        dc3_vld_d    = 1'b1;
        dc3_d.set    = s2_q[p].req.pa[SetIdxLsb+:SetW];
        dc3_d.way    = s2_q[p].way;
        dc3_d.bank   = s2_q[p].req.pa[BankLsb+:BankW];
        dc3_d.data   = merged;
        dc3_d.poison = base_poison && (s2_q[p].req.be != '1);
        dc3_d.scrub  = 1'b0;
      end
    end
    for (int p = NumAgus - 1; p >= 0; p--) begin
      if (!dc3_vld_d && scrub_req[p] && ev_grant[p]) begin
        dc3_d.set    = s2_q[p].req.pa[SetIdxLsb+:SetW];
        dc3_d.way    = s2_q[p].way;
        dc3_d.bank   = s2_q[p].req.pa[BankLsb+:BankW];
        dc3_d.data   = dec_data[p];
        dc3_d.poison = 1'b0;
        dc3_d.scrub  = 1'b1;
      end
    end
    if (!dc3_vld_d && (|(scrub_req & ev_grant))) dc3_vld_d = 1'b1;
  end

  elm_secded72_enc u_dc3_enc (
      .data_i(dc3_d.data),
      .code_o(dc3_code)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      vld_q     <= '0;
      dc3_vld_q <= 1'b0;
      dc4_vld_q <= 1'b0;
    end else begin
      vld_q     <= d1_vld_i;
      dc3_vld_q <= dc3_vld_d;
      dc4_vld_q <= dc3_vld_q;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (dc3_vld_d) begin
      dc3_q      <= dc3_d;
      dc3_code_q <= dc3_code ^ (dc3_d.poison ? PoisonMask : '0);
    end
    if (dc3_vld_q) dc4_q <= dc3_q;
  end

  // Writes that may still change a line: a write on the line of an open snoop replays and is
  // not counted (a readout waiting for it would wait for ever while it replays).
  always_comb begin : drain_busy
    drain_busy_o = dc3_vld_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      drain_busy_o |= d1_vld_i[p] && is_wr(
          d1_req_i[p].op
      ) && !(snp_open_i && (snp_line_i == d1_req_i[p].pa[PAddrWidth-1:SetIdxLsb]));
      drain_busy_o |= vld_q[p] && is_wr(s2_q[p].req.op) && !frozen[p];
    end
  end

  assign poison_drop_o = |drop_wr;
  assign dc3_valid_o = dc3_vld_q;
  assign dc3_scrub_o = dc3_q.scrub;
  assign dc3_set_o = dc3_q.set;
  assign dc3_way_o = dc3_q.way;
  assign dc3_bank_o = dc3_q.bank;
  assign dc3_code_o = dc3_code_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1 || NumAgus > elm_cfg_pkg::MaxAgus) begin : gen_chk_agus
    $fatal(1, "elm_dcache_dc2: Cfg.num_agus must be in 1..MaxAgus");
  end
  if (!poison_code_ok()) begin : gen_chk_poison
    $fatal(1, "elm_dcache_dc2: PoisonSyndrome is one flip from a correctable word");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ev_grant
  ) && !(ev_busy_i && (|ev_grant)))
  else $error("elm_dcache_dc2: two error events granted in a cycle");
  // A write may come on any pipe's port; the LSU starts at most one per cycle, so at most one
  // reaches the DC3 register (a second one would be lost).
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_hit_vec()))
  else $error("elm_dcache_dc2: two writes hit in DC2 in one cycle");
  a_poison_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc3_vld_d && dc3_d.poison |-> !dc3_d.scrub)
  else $error("elm_dcache_dc2: a scrub writes a poisoned word");
  // No byte of a store is merged into a line whose refill failed.
  a_no_poison_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      wr_hit_vec()
  ) && ((wr_hit_vec() & poisoned_vec()) == '0))
  else $error("elm_dcache_dc2: a write merged into a poisoned line");
  // A poisoned word stays a double-bit error: the code written has the poison syndrome.
  a_poison_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc3_vld_q && dc3_q.poison |-> (syndrome_of(
      dc3_code_q
  ) == PoisonSyndrome))
  else $error("elm_dcache_dc2: a poisoned word written without the poison syndrome");
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_pipe
    // A DcHit to a write that is performed has its word in the DC3 register of the next cycle:
    // no write is answered hit without reaching the array.
    a_hit_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_performed(
        gp
    ) |-> dc3_vld_d && !dc3_d.scrub && wr_in_dc3(
        gp
    ))
    else $error("elm_dcache_dc2: a write answered DcHit without its DC3 write");
    // No write is performed into a way dropped in the same cycle (another pipe's tag-parity
    // drop or the snoop's).
    a_no_write_into_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hit_ok_o[gp] && is_wr(
        s2_q[gp].req.op
    ) |-> !drop_now(
        gp
    ))
    else $error("elm_dcache_dc2: a write hit into a way dropped in the same cycle");
    a_inv_only_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inv_valid_o[gp] |-> ev_grant[gp])
    else $error("elm_dcache_dc2: a way invalidated without its error event");
    a_ecc_err_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_rsp_o[gp].ecc_err |-> (dc_rsp_o[gp].status == DcHit) && ev_grant[gp])
    else $error("elm_dcache_dc2: ecc_err without a hit and its event");
    a_rsp_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q[gp] |-> !$isunknown(
        dc_rsp_o[gp].status
    ))
    else $error("elm_dcache_dc2: unknown response status");
  end
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [7:0] syndrome_of(code_t code);
    return code[CodeWidth-1:64] ^ elm_secded72_pkg::check_bits(code[63:0]);
  endfunction

  function automatic logic wr_performed(int unsigned p);
    return vld_q[p] && is_wr(s2_q[p].req.op) && (dc_rsp_o[p].status == DcHit) && !dc_kill_i[p] &&
        !dc_rsp_o[p].sc_fail && !dc_rsp_o[p].poisoned;
  endfunction

  function automatic logic wr_in_dc3(int unsigned p);
    logic ok;
    ok = (dc3_d.set == s2_q[p].req.pa[SetIdxLsb+:SetW]) && (dc3_d.way == s2_q[p].way) &&
         (dc3_d.bank == s2_q[p].req.pa[BankLsb+:BankW]);
    for (int unsigned k = 0; k < WordBytes; k++) begin
      if (s2_q[p].req.be[k] && (dc3_d.data[8*k+:8] != s2_q[p].req.wdata[8*k+:8])) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic drop_now(int unsigned p);
    logic d;
    d = snp_drop_i[s2_q[p].way] && (snp_set_i == s2_q[p].req.pa[SetIdxLsb+:SetW]);
    for (int unsigned q = 0; q < NumAgus; q++) begin
      if (inv_valid_o[q] && (inv_set_o[q] == s2_q[p].req.pa[SetIdxLsb+:SetW]) &&
          inv_ways_o[q][s2_q[p].way]) begin
        d = 1'b1;
      end
    end
    return d;
  endfunction

  function automatic logic [NumAgus-1:0] poisoned_vec();
    for (int unsigned p = 0; p < NumAgus; p++) begin
      poisoned_vec[p] = vld_q[p] && s2_q[p].poisoned;
    end
  endfunction

  function automatic logic [NumAgus-1:0] wr_hit_vec();
    for (int unsigned p = 0; p < NumAgus; p++) begin
      wr_hit_vec[p] = hit_ok_o[p] && is_wr(s2_q[p].req.op);
    end
  endfunction
`endif

endmodule : elm_dcache_dc2
