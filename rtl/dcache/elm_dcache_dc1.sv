// elm_dcache_dc1: DC1 stage of one lookup pipe of the L1 data cache.
//
// Function: registers the AG request of its pipe (page offset only) with the port-arbitration
//   flags of that cycle, then, in DC1, takes the physical page (ppn_i, from the requester's
//   translation), compares it with the tags of every way read from the pipe's tag copy (with
//   their even parity), with the tag of a refill completing in AG, and the line with the MSHRs
//   holding it (a refilled chunk hits), selects the 72-bit code of
//   the hit way (one-hot AND-OR), chooses a victim (an invalid or parity-failed way, else the
//   pseudo-LRU way, never a way reserved by an MSHR or by an open snoop) and flags a conflict
//   (data port of the hit way taken, tag port written or taken by a snoop in AG).
// Latency: request in AG (cycle t), page in DC1 (t + 1), results combinational in DC1,
//   registered by the DC2 stage (elm_dcache_dc2).
// Handshakes: none; a request that loses a port is reported as a conflict and replayed.
module elm_dcache_dc1
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned NumMshrs = Cfg.mshr_entries,
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb,
    localparam int unsigned TagEntryW = TagWidth + 1,
    localparam int unsigned PlruW = (NumWays > 1) ? NumWays - 1 : 1
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // ---- AG: request and port arbitration of this pipe ------------------------------------------
    input dc_req_t req_i,  // lookup request
    input logic [NumWays-1:0] blocked_i,  // data port taken
    input logic [NumWays-1:0] tag_blk_i,  // tag port written
    input logic stolen_i,  // tag port to a snoop
    input logic fill_hit_i,  // a refill of the set completes now
    input logic [WayW-1:0] fill_way_i,  // its way
    input logic [TagWidth-1:0] fill_tag_i,  // its tag
    // ---- DC1: physical page of the request ------------------------------------------------------
    input logic [TagWidth-1:0] ppn_i,  // PA[55:12]
    // ---- DC1: arrays and line state -------------------------------------------------------------
    input logic [NumWays-1:0][TagEntryW-1:0] tag_rdata_i,  // this pipe's tag copy
    input logic [LineWords-1:0][NumWays-1:0][CodeWidth-1:0] data_rdata_i,  // every data macro
    input logic [NumSets-1:0][NumWays-1:0] valid_i,  // valid bits
    input logic [NumSets-1:0][NumWays-1:0] dirty_i,  // dirty bits
    input logic [NumSets-1:0][NumWays-1:0] poison_i,  // poison bits
    input logic [NumSets-1:0][PlruW-1:0] plru_i,  // pseudo-LRU bits
    input logic [NumMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic [NumMshrs-1:0][LineW-1:0] mshr_line_i,  // its line
    input logic [NumMshrs-1:0][WayW-1:0] mshr_way_i,  // its way
    input logic [NumMshrs-1:0][LineBeats-1:0] mshr_chunk_i,  // chunks written
    input logic [NumMshrs-1:0] mshr_err_i,  // refill bus error
    input logic snp_resv_i,  // snoop holds a way
    input logic [SetW-1:0] snp_set_i,  // its set
    input logic [WayW-1:0] snp_way_i,  // its way
    // ---- DC1 results (registered by DC2) --------------------------------------------------------
    output logic vld_o,  // a lookup in DC1
    output dc_req_t req_o,  // its request
    output logic hit_o,  // tag or chunk hit
    output logic tag_hit_o,  // tag hit
    output logic mshr_only_o,  // chunk hit only
    output logic [WayW-1:0] way_o,  // hit way
    output logic [CodeWidth-1:0] code_o,  // its code word
    output logic conflict_o,  // port conflict
    output logic [NumMshrs-1:0] mshr_match_o,  // MSHRs of the line
    output logic vic_valid_o,  // a victim exists
    output logic [WayW-1:0] vic_way_o,  // victim way
    output logic [TagWidth-1:0] vic_tag_o,  // victim tag
    output logic poisoned_o,  // line poisoned
    output logic [NumWays-1:0] perr_o,  // tag parity errors
    output logic perr_dirty_o  // ... in a dirty way
);

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [NumWays-1:0] way_vec_t;
  typedef logic [PlruW-1:0] plru_t;

  // Pseudo-LRU tree: node i has children 2i+1 (left) and 2i+2 (right); a node bit of 0 points
  // the victim search to the left subtree. Leaves NumWays-1 .. 2*NumWays-2 are ways 0..N-1.
  function automatic way_t plru_victim(plru_t bits);
    int unsigned node;
    node = 0;
    for (int unsigned l = 0; l < WayW; l++) begin
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way_t'(node - (NumWays - 1));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AG to DC1 register
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    dc_req_t             req;
    way_vec_t            blocked;
    way_vec_t            tag_blk;
    logic                stolen;
    logic                fill_hit;
    way_t                fill_way;
    logic [TagWidth-1:0] fill_tag;
  } s1_t;

  s1_t  s1_q;
  logic vld_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : vld_reg
    if (!rst_ni) vld_q <= 1'b0;
    else vld_q <= req_i.valid;
  end

  always_ff @(posedge clk_i) begin : s1_reg
    if (req_i.valid) begin
      s1_q.req      <= req_i;
      s1_q.blocked  <= blocked_i;
      s1_q.tag_blk  <= tag_blk_i;
      s1_q.stolen   <= stolen_i;
      s1_q.fill_hit <= fill_hit_i;
      s1_q.fill_way <= fill_way_i;
      s1_q.fill_tag <= fill_tag_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC1: tag compare, MSHR compare, way select
  // ---------------------------------------------------------------------------------------------
  set_t                         set;
  logic     [BankLsb+2:BankLsb] bank;
  paddr_t                       pa;  // the page from DC1 over the registered page offset
  logic                         fill_hit;  // the line whose refill completed in AG
  way_vec_t                     tag_hit;
  way_vec_t                     perr;
  way_vec_t                     hit_oh;
  logic                         mshr_hit;
  way_t                         mshr_hit_way;
  logic                         mshr_hit_err;

  assign pa       = {ppn_i, s1_q.req.pa[TagLsb-1:0]};
  assign set      = s1_q.req.pa[SetIdxLsb+:SetW];
  assign bank     = s1_q.req.pa[BankLsb+:3];
  assign fill_hit = s1_q.fill_hit && (s1_q.fill_tag == ppn_i);

  always_comb begin : tag_compare
    for (int unsigned w = 0; w < NumWays; w++) begin
      logic par_ok;
      par_ok = ~^tag_rdata_i[w];
      tag_hit[w] = valid_i[set][w] && par_ok && !s1_q.tag_blk[w] && !s1_q.stolen &&
                   (tag_rdata_i[w][TagWidth-1:0] == ppn_i);
      perr[w] = valid_i[set][w] && !par_ok && !s1_q.tag_blk[w] && !s1_q.stolen;
    end
  end

  always_comb begin : mshr_compare
    mshr_hit     = 1'b0;
    mshr_hit_way = '0;
    mshr_hit_err = 1'b0;
    for (int unsigned m = 0; m < NumMshrs; m++) begin
      mshr_match_o[m] = mshr_busy_i[m] && (mshr_line_i[m] == pa[PAddrWidth-1:SetIdxLsb]);
      if (mshr_match_o[m] && mshr_chunk_i[m][pa[SetIdxLsb-1:4]]) begin
        mshr_hit     = 1'b1;
        mshr_hit_way = mshr_way_i[m];
        mshr_hit_err = mshr_err_i[m];
      end
    end
  end

  always_comb begin : way_select
    hit_oh = tag_hit;
    if (mshr_hit) hit_oh[mshr_hit_way] = 1'b1;
    if (fill_hit) hit_oh[s1_q.fill_way] = 1'b1;
    way_o  = '0;
    code_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (hit_oh[w]) begin
        way_o  = way_t'(w);
        code_o = code_o | data_rdata_i[bank][w];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DC1: victim choice. An invalid way (or one whose tag failed parity: it is invalidated in
  // DC2 and never written back), else the pseudo-LRU way, else any way; never a way that an
  // MSHR refills or that an open snoop is reading out.
  // ---------------------------------------------------------------------------------------------
  way_vec_t reserved;
  way_vec_t free_way;
  way_t     plru_way;
  way_t     vic;
  logic     vic_found;

  always_comb begin : victim
    for (int unsigned w = 0; w < NumWays; w++) begin
      reserved[w] = snp_resv_i && (snp_set_i == set) && (snp_way_i == way_t'(w));
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        reserved[w] |= mshr_busy_i[m] && (mshr_line_i[m][SetW-1:0] == set) &&
                       (mshr_way_i[m] == way_t'(w));
      end
      free_way[w] = (!valid_i[set][w] || perr[w]) && !reserved[w];
    end
    plru_way  = plru_victim(plru_i[set]);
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
      if (free_way[w]) vic = way_t'(w);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign vld_o = vld_q;

  // The request with its physical page.
  always_comb begin : req_out
    req_o    = s1_q.req;
    req_o.pa = pa;
  end

  assign hit_o = |hit_oh;
  assign tag_hit_o = |tag_hit;
  assign mshr_only_o = mshr_hit && !(|tag_hit) && !fill_hit;
  // A way whose tag was being written is unknown: only a hit in another way, or a line an MSHR
  // holds (never in the array), is certain. A tag port taken by a snoop read another set.
  assign conflict_o  = s1_q.stolen || ((|s1_q.tag_blk) && !(|hit_oh) && !(|mshr_match_o)) ||
                       |(hit_oh & s1_q.blocked);
  assign vic_valid_o = vic_found;
  assign vic_way_o = vic;
  assign vic_tag_o = tag_rdata_i[vic][TagWidth-1:0];
  assign poisoned_o  = |(tag_hit & poison_i[set]) || (mshr_hit && mshr_hit_err) ||
                       (fill_hit && poison_i[set][s1_q.fill_way]);
  assign perr_o = vld_q ? perr : '0;
  assign perr_dirty_o = vld_q && |(perr & dirty_i[set]);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWays < 2) begin : gen_chk_ways
    $fatal(1, "elm_dcache_dc1: at least two ways are required");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_tag_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q |-> $onehot0(tag_hit))
  else $error("elm_dcache_dc1: a lookup hits two ways");
  // The hit vector (tag hit, chunk of a refilling line, refill completing in AG) selects the
  // code with a one-hot AND-OR: a lookup hits at most one way.
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q |-> $onehot0(hit_oh))
  else $error("elm_dcache_dc1: a lookup selects the code of two ways");
  a_mshr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q |-> $onehot0(mshr_match_o))
  else $error("elm_dcache_dc1: a line matches two MSHRs");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i.valid))
  else $error("elm_dcache_dc1: unknown request valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_dc1
