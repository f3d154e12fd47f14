// elm_dcache: L1 data cache, non-blocking, write-back and write-allocate, virtually indexed and
// physically tagged with each way equal to the 4 KiB page (no synonyms: the index lies in the
// page offset).
//
// Function: one lookup port per address pipe (dc_req_i in AG, dc_rsp_o in DC2), store drains
//   as read-modify-write lookups that write in DC3, Cfg.mshr_entries MSHRs with same-line merging
//   and early restart (elm_dcache_mshr), a Cfg.wbb_entries write-back buffer (elm_dcache_wbb) and
//   the device port (elm_dcache_dev). Data in one 64 x 72 macro per (bank, way) with SECDED per
//   word; tags with parity in one 64 x 45 macro per (pipe, way); valid, dirty, poison and
//   pseudo-LRU bits in flops. Load-reserved sets a reservation on the line, store-conditional
//   writes only while it holds. A clean request (FENCE.I) writes back every dirty line through
//   the write-back buffer and keeps the lines valid. Snoops are not built:
//   snoop_rsp_o.req_ready is low.
// Latency: request in AG (cycle t), response in DC2 (t + 2), drain write in DC3 (t + 3).
// Handshakes: the lookup ports have no back-pressure (a lost port is DcConflict); dc_kill_i in
//   DC2 cancels allocation and drain write; device port valid/ready; clean_req_i is a level held
//   until clean_done_o (no lookup meanwhile); AXI4 on the three ports.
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
    input  logic                           clk_i,             // clock
    input  logic                           rst_ni,            // asynchronous reset, active low
    // ---- Lookup ports from the LSU --------------------------------------------------------------
    input  dc_req_t     [Cfg.num_agus-1:0] dc_req_i,          // AG: lookup request per pipe
    input  logic        [Cfg.num_agus-1:0] dc_kill_i,         // DC2: no allocation, no drain write
    output dc_rsp_t     [Cfg.num_agus-1:0] dc_rsp_o,          // DC2: outcome per pipe
    output dc_status_t                     dc_status_o,       // MSHR state (levels)
    input  logic                           clean_req_i,       // write back every dirty line
    output logic                           clean_done_o,      // no dirty line, WBB empty
    // ---- Device port from the LSU ---------------------------------------------------------------
    input  dc_dev_req_t                    dev_req_i,         // device access (held until ready)
    output logic                           dev_ready_o,       // device port idle
    output dc_dev_rsp_t                    dev_rsp_o,         // device response (one cycle)
    // ---- AXI4 ports to the bus interface (local IDs from 0) -------------------------------------
    output axi_req_t                       refill_axi_req_o,  // line refills (AR, R)
    input  axi_rsp_t                       refill_axi_rsp_i,
    output axi_req_t                       wb_axi_req_o,      // write-backs (AW, W, B)
    input  axi_rsp_t                       wb_axi_rsp_i,
    output axi_req_t                       dev_axi_req_o,     // device loads and stores
    input  axi_rsp_t                       dev_axi_rsp_i,
    // ---- Snoop channel (not built) --------------------------------------------------------------
    /* verilator lint_off UNUSEDSIGNAL */  // snoops are not built yet
    input  snoop_req_t                     snoop_req_i,       // snoop request from the L2
    /* verilator lint_on UNUSEDSIGNAL */
    output snoop_rsp_t                     snoop_rsp_o,       // request ready (low) and response
    // ---- Events ---------------------------------------------------------------------------------
    output logic                           bus_err_irq_o,     // write-back error (imprecise)
    output array_err_t                     err_o              // SECDED or tag parity event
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

  typedef logic [SetW-1:0] set_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [NumWays-1:0] way_vec_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [PlruW-1:0] plru_t;

  // ---------------------------------------------------------------------------------------------
  // Pseudo-LRU tree: node i has children 2i+1 (left) and 2i+2 (right); a node bit of 0 points
  // the victim search to the left subtree. Leaves NumWays-1 .. 2*NumWays-2 are ways 0..N-1.
  // ---------------------------------------------------------------------------------------------
  function automatic way_t plru_victim(plru_t bits);
    int unsigned node;
    node = 0;
    for (int unsigned l = 0; l < WayW; l++) begin
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way_t'(node - (NumWays - 1));
  endfunction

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

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Control flops
  logic [NumSets-1:0][NumWays-1:0] valid_q, valid_d;
  logic [NumSets-1:0][NumWays-1:0] dirty_q, dirty_d;
  logic [NumSets-1:0][NumWays-1:0] poison_q, poison_d;
  plru_t [NumSets-1:0] plru_q, plru_d;

  // Data macros
  logic       [   LineWords-1:0][  NumWays-1:0]                dm_req;
  logic       [   LineWords-1:0][  NumWays-1:0]                dm_we;
  set_t       [   LineWords-1:0][  NumWays-1:0]                dm_addr;
  code_t      [   LineWords-1:0][  NumWays-1:0]                dm_wdata;
  code_t      [   LineWords-1:0][  NumWays-1:0]                dm_rdata;

  // Tag macros
  logic       [     NumAgus-1:0][  NumWays-1:0]                tm_req;
  logic       [     NumAgus-1:0][  NumWays-1:0]                tm_we;
  set_t       [     NumAgus-1:0][  NumWays-1:0]                tm_addr;
  logic       [     NumAgus-1:0][  NumWays-1:0][TagEntryW-1:0] tm_rdata;
  logic       [   TagEntryW-1:0]                               tm_wdata;

  // MSHR file
  logic                                                        mshr_free;
  mshr_idx_t                                                   mshr_alloc_idx;
  logic       [    NumMshrs-1:0]                               mshr_busy;
  logic       [    NumMshrs-1:0][    LineW-1:0]                mshr_line;
  logic       [    NumMshrs-1:0][     WayW-1:0]                mshr_way;
  logic       [    NumMshrs-1:0][LineBeats-1:0]                mshr_chunk_done;
  logic       [    NumMshrs-1:0]                               mshr_err;
  logic                                                        evict_req;
  set_t                                                        evict_set;
  way_t                                                        evict_way;
  logic       [        WbbW-1:0]                               evict_wbb;
  logic                                                        evict_gnt;
  logic                                                        fill_valid;
  set_t                                                        fill_set;
  way_t                                                        fill_way;
  chunk_t                                                      fill_chunk;
  logic       [ 8*BeatBytes-1:0]                               fill_data;
  logic                                                        fill_last;
  logic                                                        fill_err;
  tag_t                                                        fill_tag;
  code_t      [WordsPerBeat-1:0]                               fill_code;

  // Write-back buffer
  logic                                                        wbb_free;
  logic       [        WbbW-1:0]                               wbb_free_idx;
  logic       [      NumWbb-1:0]                               wbb_busy;
  logic       [      NumWbb-1:0][    LineW-1:0]                wbb_line;
  logic                                                        wbb_bus_err;
  array_err_t                                                  wbb_err;

  // Victim readout in flight (data on the macros' outputs this cycle)
  logic                                                        evict_rd_valid_q;
  logic       [        WbbW-1:0]                               evict_rd_wbb_q;
  way_t                                                        evict_rd_way_q;
  logic       [   LineWords-1:0][CodeWidth-1:0]                evict_code;

  // Pipe stages
  typedef struct packed {
    dc_op_e   op;
    paddr_t   pa;
    be_t      be;
    word_t    wdata;
    way_vec_t blocked;   // data port of this way was taken by a higher-priority user
    way_vec_t tag_blk;   // tag port of this way was written this cycle (not read)
    logic     fill_hit;  // the line completing its refill in this cycle is the one looked up
    way_t     fill_way;  // its way
  } s1_t;

  typedef struct packed {
    dc_op_e              op;
    paddr_t              pa;
    be_t                 be;
    word_t               wdata;
    logic                hit;             // tag hit or refilled chunk of an MSHR
    logic                tag_hit;         // tag hit (pseudo-LRU update)
    logic                mshr_only;       // hit only through a refilled chunk of an MSHR
    way_t                way;             // hit way
    code_t               code;            // code word of the hit way
    logic                conflict;        // port conflict
    logic [NumMshrs-1:0] mshr_match;      // MSHRs holding the line in DC1
    logic                vic_valid;       // a victim way is available
    way_t                vic_way;
    tag_t                vic_tag;
    logic                poisoned;
    logic                tag_perr;        // tag parity error in some way
    logic                tag_perr_dirty;
  } s2_t;

  typedef struct packed {
    set_t  set;
    way_t  way;
    bank_t bank;
    word_t data;
  } wr_t;

  s1_t [NumAgus-1:0] s1_q, s1_d;
  s2_t [NumAgus-1:0] s2_q, s2_d;
  logic [NumAgus-1:0] s1_vld_q, s1_vld_d;
  logic [NumAgus-1:0] s2_vld_q, s2_vld_d;
  wr_t dc3_q, dc3_d;
  code_t dc3_code_q;
  logic dc3_vld_q, dc3_vld_d;
  wr_t  dc4_q;  // word written one cycle ago (bypass source)
  logic dc4_vld_q;

  // Write operations (store drain, AMO write, store-conditional).
  function automatic logic is_wr(dc_op_e op);
    return (op == DcOpStore) || (op == DcOpSc);
  endfunction

  // Clean sweep (FENCE.I): set by set, the lowest dirty way is read out into a write-back
  // buffer entry and marked clean; the sweep then waits for the write-back buffer to empty.
  typedef enum logic [2:0] {
    ClnIdle  = 3'd0,  // no request
    ClnRead  = 3'd1,  // read the tags of set cln_set (pipe 0's copy, port free)
    ClnCheck = 3'd2,  // tags valid: pick a dirty way and reserve a WBB entry
    ClnEvict = 3'd3,  // read the dirty line out into its WBB entry
    ClnWait  = 3'd4,  // every set done: wait for the write-back buffer to empty
    ClnDone  = 3'd5   // clean_done_o until the request drops
  } cln_state_e;

  cln_state_e cln_state_q, cln_state_d;
  set_t cln_set_q, cln_set_d;
  way_t cln_way_q, cln_way_d;
  logic [WbbW-1:0] cln_wbb_q, cln_wbb_d;
  logic cln_tag_rd;  // tag read of the sweep this cycle
  logic cln_reserve;  // WBB entry reserved for the sweep this cycle
  tag_t cln_tag;
  logic cln_gnt;  // sweep readout this cycle
  logic rd_gnt;  // a victim or sweep readout this cycle
  set_t rd_set;
  way_t rd_way;
  logic [WbbW-1:0] rd_wbb;

  // Reservation of LR/SC: the address of the LR, in a line that stays in the cache; cleared by
  // any SC and by the eviction of its way. An SC succeeds only at the same address (the
  // reservation set is the addressed bytes; the line is what the cache can watch).
  logic res_valid_q, res_valid_d;
  paddr_t res_addr_q, res_addr_d;
  way_t res_way_q, res_way_d;

  // ---------------------------------------------------------------------------------------------
  // AG: port arbitration of the data and tag macros
  // ---------------------------------------------------------------------------------------------
  set_t  [NumAgus-1:0] ag_set;
  bank_t [NumAgus-1:0] ag_bank;
  logic                drain_in_flight;

  always_comb begin : ag_fields
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ag_set[p]  = dc_req_i[p].pa[SetIdxLsb+:SetW];
      ag_bank[p] = dc_req_i[p].pa[BankLsb+:BankW];
    end
  end

  // A victim is read out only when no drain that might still write its way is in DC1..DC3 and
  // no refill beat uses its way's macros in this cycle.
  always_comb begin : drain_busy
    drain_in_flight = dc3_vld_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      drain_in_flight |= s1_vld_q[p] && is_wr(s1_q[p].op);
      drain_in_flight |= s2_vld_q[p] && is_wr(s2_q[p].op);
    end
  end

  assign evict_gnt = evict_req && !drain_in_flight && !(fill_valid && (fill_way == evict_way));
  assign cln_gnt = (cln_state_q == ClnEvict) && !evict_req && !drain_in_flight &&
                   !(fill_valid && (fill_way == cln_way_q));
  assign rd_gnt = evict_gnt || cln_gnt;
  assign rd_set = evict_gnt ? evict_set : cln_set_q;
  assign rd_way = evict_gnt ? evict_way : cln_way_q;
  assign rd_wbb = evict_gnt ? evict_wbb : cln_wbb_q;

  for (genvar gw = 0; gw < WordsPerBeat; gw++) begin : gen_fill_enc
    elm_secded72_enc u_enc (
        .data_i(fill_data[64*gw+:64]),
        .code_o(fill_code[gw])
    );
  end

  always_comb begin : data_port_arb
    for (int unsigned b = 0; b < LineWords; b++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        dm_req[b][w]   = 1'b0;
        dm_we[b][w]    = 1'b0;
        dm_addr[b][w]  = '0;
        dm_wdata[b][w] = '0;
        if (dc3_vld_q && (dc3_q.bank == bank_t'(b)) && (dc3_q.way == way_t'(w))) begin
          dm_req[b][w]   = 1'b1;
          dm_we[b][w]    = 1'b1;
          dm_addr[b][w]  = dc3_q.set;
          dm_wdata[b][w] = dc3_code_q;
        end else if (fill_valid && (fill_way == way_t'(w)) &&
                     (fill_chunk == chunk_t'(b / WordsPerBeat))) begin
          dm_req[b][w]   = 1'b1;
          dm_we[b][w]    = 1'b1;
          dm_addr[b][w]  = fill_set;
          dm_wdata[b][w] = fill_code[b%WordsPerBeat];
        end else if (rd_gnt && (rd_way == way_t'(w))) begin
          dm_req[b][w]  = 1'b1;
          dm_addr[b][w] = rd_set;
        end else begin
          for (int p = NumAgus - 1; p >= 0; p--) begin
            if (dc_req_i[p].valid && (ag_bank[p] == bank_t'(b))) begin
              dm_req[b][w]  = 1'b1;
              dm_addr[b][w] = ag_set[p];
            end
          end
        end
      end
    end
  end

  always_comb begin : ag_blocked
    for (int unsigned p = 0; p < NumAgus; p++) begin
      s1_vld_d[p]   = dc_req_i[p].valid;
      s1_d[p].op    = dc_req_i[p].op;
      s1_d[p].pa    = dc_req_i[p].pa;
      s1_d[p].be    = dc_req_i[p].be;
      s1_d[p].wdata = dc_req_i[p].wdata;
      for (int unsigned w = 0; w < NumWays; w++) begin
        s1_d[p].tag_blk[w] = fill_last && (fill_way == way_t'(w));
      end
      s1_d[p].fill_hit = fill_last && (fill_set == ag_set[p]) &&
                         (fill_tag == dc_req_i[p].pa[PAddrWidth-1:TagLsb]);
      s1_d[p].fill_way = fill_way;
      for (int unsigned w = 0; w < NumWays; w++) begin
        s1_d[p].blocked[w] = dm_we[ag_bank[p]][w] || (rd_gnt && (rd_way == way_t'(w)));
      end
      // A lower pipe reading the same bank at another set owns every way's port.
      for (int unsigned q = 0; q < p; q++) begin
        if (dc_req_i[q].valid && (ag_bank[q] == ag_bank[p]) && (ag_set[q] != ag_set[p])) begin
          s1_d[p].blocked = '1;
        end
      end
    end
  end

  // Tag macros: a refill's last beat writes its way's tag into every pipe's copy.
  assign tm_wdata = {^fill_tag, fill_tag};

  always_comb begin : tag_port
    for (int unsigned p = 0; p < NumAgus; p++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        tm_we[p][w]   = fill_last && (fill_way == way_t'(w));
        tm_req[p][w]  = tm_we[p][w] || dc_req_i[p].valid || ((p == 0) && cln_tag_rd);
        tm_addr[p][w] = tm_we[p][w] ? fill_set : (dc_req_i[p].valid ? ag_set[p] : cln_set_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------------------------
  for (genvar gb = 0; gb < LineWords; gb++) begin : gen_bank
    for (genvar gw = 0; gw < NumWays; gw++) begin : gen_way
      elm_ram_1p #(
          .NumWords (NumSets),
          .DataWidth(CodeWidth)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (dm_req[gb][gw]),
          .we_i   (dm_we[gb][gw]),
          .addr_i (dm_addr[gb][gw]),
          .wdata_i(dm_wdata[gb][gw]),
          .rdata_o(dm_rdata[gb][gw])
      );
    end
  end

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_tag_copy
    for (genvar gw = 0; gw < NumWays; gw++) begin : gen_way
      elm_ram_1p #(
          .NumWords (NumSets),
          .DataWidth(TagEntryW)
      ) u_tag (
          .clk_i  (clk_i),
          .req_i  (tm_req[gp][gw]),
          .we_i   (tm_we[gp][gw]),
          .addr_i (tm_addr[gp][gw]),
          .wdata_i(tm_wdata),
          .rdata_o(tm_rdata[gp][gw])
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC1: tag compare, MSHR compare, victim choice, way select
  // ---------------------------------------------------------------------------------------------
  always_comb begin : dc1
    for (int unsigned p = 0; p < NumAgus; p++) begin
      set_t     set;
      bank_t    bank;
      way_vec_t tag_hit;
      way_vec_t hit_oh;
      way_vec_t reserved;
      way_vec_t inv_free;
      way_vec_t perr;
      logic     mshr_hit;
      way_t     mshr_hit_way;
      logic     mshr_hit_err;
      way_t     plru_way;
      way_t     hit_way;
      code_t    code;
      logic     vic_found;
      way_t     vic;

      set          = s1_q[p].pa[SetIdxLsb+:SetW];
      bank         = s1_q[p].pa[BankLsb+:BankW];
      mshr_hit     = 1'b0;
      mshr_hit_way = '0;
      mshr_hit_err = 1'b0;
      for (int unsigned w = 0; w < NumWays; w++) begin
        logic par_ok;
        par_ok = ~^tm_rdata[p][w];
        tag_hit[w] = valid_q[set][w] && par_ok && !s1_q[p].tag_blk[w] &&
                     (tm_rdata[p][w][TagWidth-1:0] == s1_q[p].pa[PAddrWidth-1:TagLsb]);
        perr[w] = valid_q[set][w] && !par_ok && !s1_q[p].tag_blk[w];
      end
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        s2_d[p].mshr_match[m] = mshr_busy[m] &&
                                (mshr_line[m] == s1_q[p].pa[PAddrWidth-1:SetIdxLsb]);
        if (s2_d[p].mshr_match[m] && mshr_chunk_done[m][s1_q[p].pa[SetIdxLsb-1:4]]) begin
          mshr_hit     = 1'b1;
          mshr_hit_way = mshr_way[m];
          mshr_hit_err = mshr_err[m];
        end
      end
      hit_oh = tag_hit;
      if (mshr_hit) hit_oh[mshr_hit_way] = 1'b1;
      if (s1_q[p].fill_hit) hit_oh[s1_q[p].fill_way] = 1'b1;
      hit_way = '0;
      code    = '0;
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (hit_oh[w]) begin
          hit_way = way_t'(w);
          code    = code | dm_rdata[bank][w];
        end
      end
      // Victim: an invalid way, else the pseudo-LRU way, else any way; never a reserved one.
      for (int unsigned w = 0; w < NumWays; w++) begin
        reserved[w] = 1'b0;
        for (int unsigned m = 0; m < NumMshrs; m++) begin
          reserved[w] |= mshr_busy[m] && (mshr_line[m][SetW-1:0] == set) &&
                         (mshr_way[m] == way_t'(w));
        end
        inv_free[w] = !valid_q[set][w] && !reserved[w];
      end
      plru_way  = plru_victim(plru_q[set]);
      vic_found = 1'b0;
      vic       = '0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (!reserved[w]) begin
          vic_found = 1'b1;
          vic       = way_t'(w);
        end
      end
      if (!reserved[plru_way]) vic = plru_way;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (inv_free[w]) vic = way_t'(w);
      end

      s2_vld_d[p] = s1_vld_q[p];
      s2_d[p].op = s1_q[p].op;
      s2_d[p].pa = s1_q[p].pa;
      s2_d[p].be = s1_q[p].be;
      s2_d[p].wdata = s1_q[p].wdata;
      s2_d[p].hit = |hit_oh;
      s2_d[p].tag_hit = |tag_hit;
      s2_d[p].mshr_only = mshr_hit && !(|tag_hit) && !s1_q[p].fill_hit;
      s2_d[p].way = hit_way;
      s2_d[p].code = code;
      // A way whose tag was being written is unknown: only a hit in another way, or a line an
      // MSHR holds (never in the array), is certain.
      s2_d[p].conflict = ((|s1_q[p].tag_blk) && !(|hit_oh) && !(|s2_d[p].mshr_match)) ||
                         |(hit_oh & s1_q[p].blocked);
      s2_d[p].vic_valid = vic_found;
      s2_d[p].vic_way = vic;
      s2_d[p].vic_tag = tm_rdata[p][vic][TagWidth-1:0];
      s2_d[p].poisoned       = |(tag_hit & poison_q[set]) || (mshr_hit && mshr_hit_err) ||
                               (s1_q[p].fill_hit && poison_q[set][s1_q[p].fill_way]);
      s2_d[p].tag_perr = s1_vld_q[p] && |perr;
      s2_d[p].tag_perr_dirty = |(perr & dirty_q[set]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC2: correction, miss handling, drain merge
  // ---------------------------------------------------------------------------------------------
  word_t  [NumAgus-1:0]      dec_data;
  logic   [NumAgus-1:0][7:0] dec_syn;
  logic   [NumAgus-1:0]      dec_single;
  logic   [NumAgus-1:0]      dec_double;
  logic                      alloc_valid;
  logic   [NumAgus-1:0]      alloc_pipe;
  paddr_t                    alloc_pa;
  way_t                      alloc_way;
  logic                      alloc_evict;
  tag_t                      alloc_vic_tag;
  set_t                      alloc_set;
  logic   [NumAgus-1:0]      hit_ok;
  // The allocation of the previous cycle: its victim was still valid in the DC1 tag compare of
  // the lookups now in DC2.
  logic                      alloc_prev_q;
  set_t                      alloc_prev_set_q;
  way_t                      alloc_prev_way_q;

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_dec
    elm_secded72_dec u_dec (
        .code_i      (s2_q[gp].code),
        .data_o      (dec_data[gp]),
        .syndrome_o  (dec_syn[gp]),
        .single_err_o(dec_single[gp]),
        .double_err_o(dec_double[gp])
    );
  end

  always_comb begin : dc2_miss
    alloc_valid   = 1'b0;
    alloc_pipe    = '0;
    alloc_pa      = '0;
    alloc_way     = '0;
    alloc_evict   = 1'b0;
    alloc_vic_tag = '0;
    alloc_set     = '0;
    hit_ok        = '0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic      [NumMshrs-1:0] match_now;
      logic                     lost;
      logic                     vic_reserved;
      logic                     vic_dirty;
      logic                     stale_wr;
      mshr_idx_t                match_idx;
      mshr_idx_t                vic_idx;
      set_t                     set;

      set          = s2_q[p].pa[SetIdxLsb+:SetW];
      match_idx    = '0;
      vic_idx      = '0;
      vic_reserved = 1'b0;
      for (int m = NumMshrs - 1; m >= 0; m--) begin
        match_now[m] = mshr_busy[m] && (mshr_line[m] == s2_q[p].pa[PAddrWidth-1:SetIdxLsb]);
        if (match_now[m]) match_idx = mshr_idx_t'(m);
        if (mshr_busy[m] && (mshr_line[m][SetW-1:0] == set) &&
            (mshr_way[m] == s2_q[p].vic_way)) begin
          vic_reserved = 1'b1;
          vic_idx      = mshr_idx_t'(m);
        end
      end
      // An MSHR seen in DC1 has finished since: the line is now valid, look again.
      lost = |(s2_q[p].mshr_match & ~mshr_busy);
      // The victim's dirty bit as of now: a drain in DC2 or DC3 may be writing it, and the
      // readout then waits for that write.
      vic_dirty = valid_q[set][s2_q[p].vic_way] && dirty_q[set][s2_q[p].vic_way];
      if (dc3_vld_q && (dc3_q.set == set) && (dc3_q.way == s2_q[p].vic_way)) begin
        vic_dirty = 1'b1;
      end
      for (int unsigned q = 0; q < NumAgus; q++) begin
        if (s2_vld_q[q] && is_wr(
                s2_q[q].op
            ) && s2_q[q].hit && (s2_q[q].pa[SetIdxLsb+:SetW] == set) &&
                (s2_q[q].way == s2_q[p].vic_way)) begin
          vic_dirty = 1'b1;
        end
      end

      dc_rsp_o[p] = '0;
      dc_rsp_o[p].valid = s2_vld_q[p];
      dc_rsp_o[p].data = dec_data[p];
      dc_rsp_o[p].ecc_err = dec_double[p];
      dc_rsp_o[p].poisoned = s2_q[p].poisoned;
      // A write whose DC1 hit is the victim of last cycle's allocation would land in a line that
      // has left the cache (a clean victim is not written back): it retries and misses.
      stale_wr = is_wr(s2_q[p].op) && s2_q[p].tag_hit && alloc_prev_q &&
          (alloc_prev_set_q == set) && (alloc_prev_way_q == s2_q[p].way);
      if (s2_q[p].conflict || stale_wr) begin
        dc_rsp_o[p].status = DcConflict;
      end else if (s2_q[p].hit && is_wr(s2_q[p].op) && s2_q[p].mshr_only && (|match_now)) begin
        // A write into a line still being refilled would be marked clean by the last beat: it
        // waits for the MSHR to finish.
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = match_idx;
      end else if (s2_q[p].hit && is_wr(s2_q[p].op) && s2_q[p].mshr_only) begin
        // The MSHR finished since DC1: the line is valid now, look again.
        dc_rsp_o[p].status = DcConflict;
      end else if (s2_q[p].op == DcOpSc) begin
        // Store-conditional: written only on a hit of the reserved line; never allocates.
        dc_rsp_o[p].status  = DcHit;
        dc_rsp_o[p].sc_fail = !(s2_q[p].hit && res_valid_q && (res_addr_q == s2_q[p].pa));
        hit_ok[p]           = s2_vld_q[p] && !dc_kill_i[p] && !dc_rsp_o[p].sc_fail;
      end else if (s2_q[p].hit) begin
        dc_rsp_o[p].status = DcHit;
        hit_ok[p]          = s2_vld_q[p] && !dc_kill_i[p];
      end else if (lost) begin
        dc_rsp_o[p].status = DcConflict;
      end else if (|match_now) begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = match_idx;
      end else if (alloc_valid &&
                   (alloc_pa[PAddrWidth-1:SetIdxLsb] == s2_q[p].pa[PAddrWidth-1:SetIdxLsb])) begin
        // Same line allocated by a lower pipe in this cycle: merge.
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = mshr_alloc_idx;
      end else if (vic_reserved) begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = vic_idx;
      end else if (alloc_valid) begin
        // One allocation per cycle.
        dc_rsp_o[p].status = DcConflict;
      end else if (!s2_q[p].vic_valid || !mshr_free || (vic_dirty && !wbb_free)) begin
        dc_rsp_o[p].status = DcNoMshr;
      end else begin
        dc_rsp_o[p].status   = DcMiss;
        dc_rsp_o[p].mshr_idx = mshr_alloc_idx;
        if (s2_vld_q[p] && !dc_kill_i[p]) begin
          alloc_valid   = 1'b1;
          alloc_pipe[p] = 1'b1;
          alloc_pa      = s2_q[p].pa;
          alloc_way     = s2_q[p].vic_way;
          alloc_evict   = vic_dirty;
          alloc_vic_tag = s2_q[p].vic_tag;
          alloc_set     = set;
        end
      end
    end
  end

  // Drain merge: the word may have been written by the one or two drains ahead of this one
  // after this drain read it; take the newer copy from DC3 or DC4.
  always_comb begin : dc2_drain
    dc3_d     = '0;
    dc3_vld_d = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      word_t base;
      word_t merged;
      set_t  set;
      bank_t bank;
      set  = s2_q[p].pa[SetIdxLsb+:SetW];
      bank = s2_q[p].pa[BankLsb+:BankW];
      base = dec_data[p];
      if (dc4_vld_q && (dc4_q.set == set) && (dc4_q.way == s2_q[p].way) &&
          (dc4_q.bank == bank)) begin
        base = dc4_q.data;
      end
      if (dc3_vld_q && (dc3_q.set == set) && (dc3_q.way == s2_q[p].way) &&
          (dc3_q.bank == bank)) begin
        base = dc3_q.data;
      end
      for (int unsigned k = 0; k < WordBytes; k++) begin
        merged[8*k+:8] = s2_q[p].be[k] ? s2_q[p].wdata[8*k+:8] : base[8*k+:8];
      end
      if (hit_ok[p] && is_wr(s2_q[p].op)) begin
        dc3_vld_d  = 1'b1;
        dc3_d.set  = set;
        dc3_d.way  = s2_q[p].way;
        dc3_d.bank = bank;
        dc3_d.data = merged;
      end
    end
  end

  code_t dc3_code;

  elm_secded72_enc u_dc3_enc (
      .data_i(dc3_d.data),
      .code_o(dc3_code)
  );

  // ---------------------------------------------------------------------------------------------
  // Valid, dirty, poison and pseudo-LRU bits
  // ---------------------------------------------------------------------------------------------
  always_comb begin : line_state_next
    valid_d  = valid_q;
    dirty_d  = dirty_q;
    poison_d = poison_q;
    // The victim leaves the cache at allocation: no new hit, no drain write.
    if (alloc_valid) begin
      valid_d[alloc_set][alloc_way] = 1'b0;
    end
    if (fill_last) begin
      valid_d[fill_set][fill_way]  = 1'b1;
      dirty_d[fill_set][fill_way]  = 1'b0;
      poison_d[fill_set][fill_way] = fill_err;
    end
    if (dc3_vld_q) begin
      dirty_d[dc3_q.set][dc3_q.way] = 1'b1;
    end
    // The sweep's line is clean from its reservation on: no store writes during the sweep.
    if (cln_reserve) begin
      dirty_d[cln_set_q][cln_way_d] = 1'b0;
    end
  end

  // Reservation: an LR hit sets it; any SC that reaches DC2 without a conflict clears it, and
  // so does an allocation that evicts the reserved way.
  always_comb begin : reservation_next
    res_valid_d = res_valid_q;
    res_addr_d  = res_addr_q;
    res_way_d   = res_way_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (hit_ok[p] && (s2_q[p].op == DcOpLr)) begin
        res_valid_d = 1'b1;
        res_addr_d  = s2_q[p].pa;
        res_way_d   = s2_q[p].way;
      end
      if (s2_vld_q[p] && (s2_q[p].op == DcOpSc) && !s2_q[p].conflict && !dc_kill_i[p]) begin
        res_valid_d = 1'b0;
      end
    end
    if (alloc_valid && (alloc_set == res_addr_q[SetIdxLsb+:SetW]) && (alloc_way == res_way_q)) begin
      res_valid_d = 1'b0;
    end
  end

  // Clean sweep. No lookup arrives while clean_req_i is high, so pipe 0's tag copy is free for
  // the sweep; refills of earlier misses may still complete (their ways are invalid and clean).
  always_comb begin : clean_next
    logic [NumWays-1:0] dirty_vec;
    logic               pipes_idle;
    cln_state_d = cln_state_q;
    cln_set_d   = cln_set_q;
    cln_way_d   = cln_way_q;
    cln_wbb_d   = cln_wbb_q;
    cln_tag_rd  = 1'b0;
    cln_reserve = 1'b0;
    dirty_vec   = valid_q[cln_set_q] & dirty_q[cln_set_q];
    cln_tag     = tm_rdata[0][cln_way_d][TagWidth-1:0];
    pipes_idle  = !dc3_vld_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      pipes_idle &= !s1_vld_q[p] && !s2_vld_q[p] && !dc_req_i[p].valid;
    end
    unique case (cln_state_q)
      ClnIdle: begin
        if (clean_req_i && pipes_idle) begin
          cln_state_d = ClnRead;
          cln_set_d   = '0;
        end
      end
      ClnRead: begin
        // A refill's tag write takes the port of its way in every copy.
        if (!dc_req_i[0].valid && !fill_last) begin
          cln_tag_rd  = 1'b1;
          cln_state_d = ClnCheck;
        end
      end
      ClnCheck: begin
        if (dirty_vec == '0) begin
          cln_set_d   = cln_set_q + 1'b1;
          cln_state_d = (cln_set_q == set_t'(NumSets - 1)) ? ClnWait : ClnRead;
        end else begin
          for (int w = NumWays - 1; w >= 0; w--) begin
            if (dirty_vec[w]) cln_way_d = way_t'(w);
          end
          cln_tag = tm_rdata[0][cln_way_d][TagWidth-1:0];
          if (wbb_free && !(alloc_valid && alloc_evict)) begin
            cln_reserve = 1'b1;
            cln_wbb_d   = wbb_free_idx;
            cln_state_d = ClnEvict;
          end else begin
            cln_state_d = ClnRead;
          end
        end
      end
      ClnEvict: if (cln_gnt) cln_state_d = ClnRead;  // look at the same set again
      ClnWait:  if (wbb_busy == '0 && !evict_req) cln_state_d = ClnDone;
      ClnDone:  ;
      default:  cln_state_d = ClnIdle;
    endcase
    // A dropped request ends the sweep, except between a reservation and its readout.
    if (!clean_req_i && (cln_state_q != ClnEvict)) cln_state_d = ClnIdle;
  end

  assign clean_done_o = (cln_state_q == ClnDone);

  always_comb begin : plru_next
    plru_d = plru_q;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (hit_ok[p] && s2_q[p].tag_hit) begin
        plru_d[s2_q[p].pa[SetIdxLsb+:SetW]] =
            plru_touch(plru_d[s2_q[p].pa[SetIdxLsb+:SetW]], s2_q[p].way);
      end
    end
    if (fill_last) begin
      plru_d[fill_set] = plru_touch(plru_d[fill_set], fill_way);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      valid_q          <= '0;
      dirty_q          <= '0;
      poison_q         <= '0;
      plru_q           <= '0;
      evict_rd_valid_q <= 1'b0;
      dc3_vld_q        <= 1'b0;
      dc4_vld_q        <= 1'b0;
      s1_vld_q         <= '0;
      s2_vld_q         <= '0;
      cln_state_q      <= ClnIdle;
      cln_set_q        <= '0;
      cln_way_q        <= '0;
      cln_wbb_q        <= '0;
      res_valid_q      <= 1'b0;
      alloc_prev_q     <= 1'b0;
      res_addr_q       <= '0;
      res_way_q        <= '0;
    end else begin
      valid_q          <= valid_d;
      dirty_q          <= dirty_d;
      poison_q         <= poison_d;
      plru_q           <= plru_d;
      evict_rd_valid_q <= rd_gnt;
      dc3_vld_q        <= dc3_vld_d;
      dc4_vld_q        <= dc3_vld_q;
      s1_vld_q         <= s1_vld_d;
      s2_vld_q         <= s2_vld_d;
      cln_state_q      <= cln_state_d;
      cln_set_q        <= cln_set_d;
      cln_way_q        <= cln_way_d;
      cln_wbb_q        <= cln_wbb_d;
      res_valid_q      <= res_valid_d;
      alloc_prev_q     <= alloc_valid;
      res_addr_q       <= res_addr_d;
      res_way_q        <= res_way_d;
    end
  end

  // Pipe payloads: datapath registers without reset.
  always_ff @(posedge clk_i) begin : pipe_regs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (s1_vld_d[p]) s1_q[p] <= s1_d[p];
      if (s2_vld_d[p]) s2_q[p] <= s2_d[p];
    end
    if (dc3_vld_d) begin
      dc3_q      <= dc3_d;
      dc3_code_q <= dc3_code;
    end
    if (dc3_vld_q) dc4_q <= dc3_q;
    if (alloc_valid) begin
      alloc_prev_set_q <= alloc_set;
      alloc_prev_way_q <= alloc_way;
    end
    if (rd_gnt) begin
      evict_rd_wbb_q <= rd_wbb;
      evict_rd_way_q <= rd_way;
    end
  end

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
      .dc3_valid_i  (dc3_vld_q),
      .dc3_way_i    (dc3_q.way),
      .dc3_chunk_i  (chunk_t'(dc3_q.bank[BankW-1:1])),
      .fill_valid_o (fill_valid),
      .fill_set_o   (fill_set),
      .fill_way_o   (fill_way),
      .fill_chunk_o (fill_chunk),
      .fill_data_o  (fill_data),
      .fill_last_o  (fill_last),
      .fill_err_o   (fill_err),
      .fill_tag_o   (fill_tag),
      .axi_req_o    (refill_axi_req_o),
      .axi_rsp_i    (refill_axi_rsp_i)
  );

  always_comb begin : evict_data
    for (int unsigned b = 0; b < LineWords; b++) begin
      evict_code[b] = dm_rdata[b][evict_rd_way_q];
    end
  end

  elm_dcache_wbb #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i((alloc_valid && alloc_evict) || cln_reserve),
      .reserve_line_i (cln_reserve ? {cln_tag, cln_set_q} : {alloc_vic_tag, alloc_set}),
      .free_o         (wbb_free),
      .free_idx_o     (wbb_free_idx),
      .fill_valid_i   (evict_rd_valid_q),
      .fill_idx_i     (evict_rd_wbb_q),
      .fill_code_i    (evict_code),
      .busy_o         (wbb_busy),
      .line_o         (wbb_line),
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

  assign dc_status_o.busy       = MaxMshrs'(mshr_busy);
  assign dc_status_o.mshr_avail = mshr_free && wbb_free;

  always_comb begin : status_chunks
    dc_status_o.chunk_done = '0;
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      dc_status_o.chunk_done[m] = mshr_chunk_done[m];
    end
  end

  // Device-store errors are precise store access faults (elm_lsu); only write-backs interrupt.
  assign bus_err_irq_o = wbb_bus_err;

  // Snoops are not built: no request is ever accepted.
  always_comb begin : snoop_tie
    snoop_rsp_o = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Error events: pipe 0 before pipe 1 before the write-back buffer
  // ---------------------------------------------------------------------------------------------
  array_err_t err_q, err_d;

  always_comb begin : err_next
    err_d = wbb_err;
    for (int p = NumAgus - 1; p >= 0; p--) begin
      if (s2_vld_q[p] && s2_q[p].tag_perr) begin
        err_d.valid         = 1'b1;
        err_d.uncorrectable = s2_q[p].tag_perr_dirty;
        err_d.addr          = {s2_q[p].pa[PAddrWidth-1:SetIdxLsb], 6'b000000};
        err_d.syndrome      = 8'h01;
      end
      if (s2_vld_q[p] && s2_q[p].hit && !s2_q[p].conflict && (dec_single[p] || dec_double[p])) begin
        err_d.valid         = 1'b1;
        err_d.uncorrectable = dec_double[p];
        err_d.addr          = {s2_q[p].pa[PAddrWidth-1:BankLsb], 3'b000};
        err_d.syndrome      = dec_syn[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_regs
    if (!rst_ni) err_q <= '0;
    else err_q <= err_d;
  end

  assign err_o = err_q;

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
  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc_pipe))
  else $error("elm_dcache: more than one MSHR allocation in a cycle");
  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid |-> !(fill_valid && (fill_set == alloc_set) && (fill_way == alloc_way)))
  else $error("elm_dcache: victim chosen in a way being refilled");
  function automatic logic any_lookup();
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (dc_req_i[p].valid) return 1'b1;
    end
    return 1'b0;
  endfunction
  a_no_lookup_in_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cln_state_q != ClnIdle) && (cln_state_q != ClnDone) |-> !any_lookup() || !clean_req_i)
  else $error("elm_dcache: lookup during the clean sweep");
  a_fill_invalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> !valid_q[fill_set][fill_way])
  else $error("elm_dcache: refill into a valid way");
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_pipe
    a_hit_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s1_vld_q[gp] |-> $onehot0(
        s2_d[gp].mshr_match
    ))
    else $error("elm_dcache: a line matches two MSHRs");
    a_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(dc_req_i[gp].valid))
    else $error("elm_dcache: unknown request valid");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache
