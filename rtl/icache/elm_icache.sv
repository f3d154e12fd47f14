// elm_icache: L1 instruction cache (read only, VIPT, 64-byte lines, way prediction, parity).
//
// Function: one fetch window per accepted request (the Cfg.fetch_bytes-aligned window holding
//   the address: one or two 16-byte blocks, the second from the other data bank) with
//   predecode bits per parcel. Tags of all ways and the data banks of the predicted way are
//   read in F0 with the virtual index, and the instruction micro-TLB is looked up for the
//   parcel at the address (the first one the front end needs); F1 compares the tags with its
//   physical page number, checks parity, region and the PMP of every 4-byte granule of the
//   window; the response is registered. A TLB miss answers hit = 0 (the front end retries);
//   a TLB fault answers with its cause. A cache miss allocates an MSHR (elm_ic_refill); a way
//   mispredict, parity error or busy MSHRs answer hit = 0 and the front end retries. Refill
//   beats are written as they arrive; a written block of a pending line hits early. Next-line
//   prefetch after a demand miss and on the first demand hit to a prefetched line.
// Latency: rsp_o and rsp_pmp_fault_o two cycles after a request accepted with ready_o.
// Handshakes: req_i.valid/ready_o; kill_i drops the request in F1 (no response for it);
//   invalidate_i starts a flash invalidate (ready_o low until done); AXI4 read channels.
// Errors: err_o, one event per parity error found on a lookup (syndrome[4] tag, [3:0] data
//   words). Parity is interleaved: even and odd bit positions of each protected word have a
//   bit each. Injection: while inj_tag_arm_i (inj_data_arm_i) is high, the next tag (data) word
//   written has bit inj_bit0_i (and with inj_double_i inj_bit1_i) inverted after its parity.
module elm_icache
  import elm_pkg::*;
  import elm_bus_pkg::*;
  import elm_mmu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t  // AXI4 response channels
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                  clk_i,            // core clock
    input  logic                  rst_ni,           // asynchronous reset, active low
    // ---- Fetch port ----------------------------------------------------------------------------
    input  icache_req_t           req_i,            // fetch request (F0)
    output logic                  ready_o,          // request accepted this cycle
    input  logic                  kill_i,           // drop the request in F1
    output icache_rsp_t           rsp_o,            // response (F2)
    output logic            [7:0] rsp_pmp_fault_o,  // F2: per 4-byte granule, PMP fails
    // ---- Instruction micro-TLB (elm_mmu) -------------------------------------------------------
    output tlb_lookup_req_t       tlb_req_o,        // F0: lookup of the accepted fetch
    input  tlb_lookup_rsp_t       tlb_rsp_i,        // F1: physical address, miss or fault
    // ---- Translation and protection state (CSR file) -------------------------------------------
    input  mmu_ctrl_t             mmu_ctrl_i,       // privilege and PMP registers
    // ---- Maintenance ---------------------------------------------------------------------------
    input  logic                  invalidate_i,     // FENCE.I: invalidate every line
    // ---- AXI4 read port ------------------------------------------------------------------------
    output axi_req_t              axi_req_o,        // AR channel, R ready (AW, W never valid)
    input  axi_rsp_t              axi_rsp_i,        // AR ready, R channel
    // ---- Error reporting -----------------------------------------------------------------------
    output array_err_t            err_o,            // parity error found on a lookup
    // ---- Fault injection (safety unit) ---------------------------------------------------------
    input  logic                  inj_tag_arm_i,    // corrupt the next tag word written
    input  logic                  inj_data_arm_i,   // corrupt the next data word written
    input  logic            [7:0] inj_bit0_i,       // bit to invert in that word
    input  logic                  inj_double_i,     // also invert inj_bit1_i
    input  logic            [7:0] inj_bit1_i,       // second bit to invert
    output logic                  inj_tag_fire_o,   // the corrupted tag word is written this cycle
    output logic                  inj_data_fire_o   // the corrupted data word is written this cycle
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumSets = elm_cfg_pkg::icache_sets(Cfg);
  localparam int unsigned NumWays = Cfg.icache_ways;
  localparam int unsigned NumMshrs = Cfg.icache_misses;
  localparam int unsigned NumHalves = elm_cfg_pkg::fetch_halves(Cfg);  // blocks per window
  localparam int unsigned NumBanks = 2;  // data banks per way: even and odd blocks
  localparam int unsigned SetIdxWidth = elm_cfg_pkg::idx_width(NumSets);
  localparam int unsigned WayIdxWidth = elm_cfg_pkg::idx_width(NumWays);
  localparam int unsigned LineOffWidth = 6;  // 64-byte lines
  localparam int unsigned BlocksPerLine = 4;  // 16-byte blocks
  // A line is named by its physical line address PA[55:6] and, above it, VA[12] when a way is
  // 8 KiB and VA[12] indexes the set (else zero): the refill writes the line at its virtual set.
  localparam int unsigned PaLineWidth = PAddrWidth - LineOffWidth;
  localparam int unsigned LineAddrWidth = PaLineWidth + 1;
  localparam bit VirtIndex = (SetIdxWidth + LineOffWidth > PageOffsetWidth);  // VA[12] indexes
  localparam int unsigned TagWidth = PAddrWidth - PageOffsetWidth;  // whole page number
  // Parity is interleaved two ways: the even and the odd bit positions of a protected word
  // form two groups with a parity bit each, stored at a position of the same evenness, so two
  // flipped adjacent bits always fall into two groups.
  localparam int unsigned ParWays = 2;  // parity groups per protected word
  localparam int unsigned TagParBits = ParWays;  // tag word: {odd parity, even parity, tag}
  localparam int unsigned TagWordWidth = TagWidth + TagParBits;
  localparam int unsigned BlockBits = 8 * FetchBlockBytes;
  localparam int unsigned PdBits = 4 * FetchParcels;  // per parcel {cf_kind, is32}
  localparam int unsigned ParWordBits = 40;  // protected word: 32 data bits, 8 predecode bits
  localparam int unsigned ParWords = BlockBits / 32;  // protected words of a data word
  localparam int unsigned ParBits = ParWays * ParWords;  // data word parity bits
  localparam int unsigned DataWordWidth = BlockBits + PdBits + ParBits;
  localparam int unsigned WinGrans = MaxWinParcels / 2;  // 4-byte PMP granules, widest window
  localparam int unsigned NumGrans = NumHalves * FetchBlockBytes / 4;  // granules of a window
  localparam int unsigned WinOffWidth = $clog2(NumHalves * FetchBlockBytes);  // window offset
  localparam int unsigned DataWords = NumSets * BlocksPerLine / NumBanks;  // words per bank
  localparam int unsigned DataAddrWidth = $clog2(DataWords);
  localparam int unsigned MshrIdxWidth = elm_cfg_pkg::idx_width(NumMshrs);
  localparam int unsigned ProbeAgeWidth = 3;
  localparam logic [ProbeAgeWidth-1:0] ProbeWaitMax = '1;  // cycles a probe waits for a gap

  typedef logic [SetIdxWidth-1:0] set_t;
  typedef logic [WayIdxWidth-1:0] way_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [DataAddrWidth-1:0] daddr_t;

  // ---------------------------------------------------------------------------------------------
  // Address fields
  // ---------------------------------------------------------------------------------------------
  // Field extraction: each function uses only its own bits of the address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t addr_set(logic [PAddrWidth-1:0] a);
    return a[LineOffWidth+:SetIdxWidth];
  endfunction

  function automatic tag_t addr_tag(logic [PAddrWidth-1:0] a);
    return a[PAddrWidth-1:PageOffsetWidth];
  endfunction

  // Virtual set of a line: VA[12] (kept above the physical line address) and PA[11:6].
  function automatic set_t line_set(line_t l);
    return set_t'({l[LineAddrWidth-1], l[PageOffsetWidth-LineOffWidth-1:0]});
  endfunction

  function automatic logic [PAddrWidth-1:0] line_pa(line_t l);
    return {l[PaLineWidth-1:0], 6'b0};
  endfunction

  // First block of the window that holds the address: windows are Cfg.fetch_bytes aligned.
  function automatic logic [1:0] win_blk(logic [PAddrWidth-1:0] a);
    return {a[5], (NumHalves == 1) && a[4]};
  endfunction

  // Bits of one parity group (g = 0: even positions, 1: odd) of a protected word or a tag.
  function automatic logic [ParWordBits/ParWays-1:0] group_bits(logic [ParWordBits-1:0] w,
                                                                int unsigned g);
    for (int unsigned b = 0; b < ParWordBits / ParWays; b++) begin
      group_bits[b] = w[ParWays*b+g];
    end
  endfunction

  function automatic logic [TagWidth/ParWays-1:0] tag_group_bits(tag_t t, int unsigned g);
    for (int unsigned b = 0; b < TagWidth / ParWays; b++) begin
      tag_group_bits[b] = t[ParWays*b+g];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic  [      NumSets-1:0][NumWays-1:0] valid_q;
  logic  [      NumSets-1:0][NumWays-1:0] valid_d;
  way_t  [      NumSets-1:0]              waypred_q;
  way_t  [      NumSets-1:0]              waypred_d;
  way_t                                   rr_way_q;  // replacement counter
  logic                                   inv_pend_q;  // flash invalidate waiting for idle MSHRs
  logic                                   inv_pend_d;
  logic                                   probe_pend_q;  // next-line probe queued
  logic                                   probe_pend_d;
  logic  [ProbeAgeWidth-1:0]              probe_age_q;  // cycles the probe has waited
  logic  [ProbeAgeWidth-1:0]              probe_age_d;
  line_t                                  probe_line_q;
  line_t                                  probe_line_d;
  logic  [      NumSets-1:0][NumWays-1:0] pf_q;  // line installed by a prefetch, not yet used
  logic  [      NumSets-1:0][NumWays-1:0] pf_d;
  // Fetch-fault state per miss entry: the line of a failed demand refill, until looked up.
  logic  [     NumMshrs-1:0]              fline_valid_q;
  logic  [     NumMshrs-1:0]              fline_valid_d;
  line_t [     NumMshrs-1:0]              fline_q;
  line_t [     NumMshrs-1:0]              fline_d;

  // F1 stage registers
  logic                                   f1_valid_q;  // fetch request in F1
  logic                                   f1_probe_q;  // next-line probe in F1
  xlen_t                                  f1_vaddr_q;
  way_t                                   f1_pred_q;

  // ---------------------------------------------------------------------------------------------
  // Refill engine
  // ---------------------------------------------------------------------------------------------
  logic                                   alloc_valid;
  line_t                                  alloc_line;
  logic  [              1:0]              alloc_blk;
  way_t                                   alloc_way;
  logic                                   alloc_prefetch;
  logic                                   mshr_free;
  logic  [     NumMshrs-1:0]              mshr_valid;
  line_t [     NumMshrs-1:0]              mshr_line;
  way_t  [     NumMshrs-1:0]              mshr_way;
  logic  [     NumMshrs-1:0][        3:0] mshr_mask;
  logic                                   rf_busy;
  logic                                   rf_wr_valid;
  line_t                                  rf_wr_line;
  way_t                                   rf_wr_way;
  logic  [              1:0]              rf_wr_blk;
  logic  [    BlockBits-1:0]              rf_wr_data;
  logic                                   rf_wr_first;
  logic                                   rf_wr_last;
  logic                                   rf_wr_prefetch;
  logic                                   rf_fault_valid;
  line_t                                  rf_fault_line;
  logic  [ MshrIdxWidth-1:0]              rf_fault_idx;
  logic                                   rf_idle;

  elm_ic_refill #(
      .Cfg          (Cfg),
      .axi_req_t    (axi_req_t),
      .axi_rsp_t    (axi_rsp_t),
      .LineAddrWidth(LineAddrWidth),
      .WayIdxWidth  (WayIdxWidth)
  ) u_refill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid),
      .alloc_line_i    (alloc_line),
      .alloc_blk_i     (alloc_blk),
      .alloc_way_i     (alloc_way),
      .alloc_prefetch_i(alloc_prefetch),
      .free_o          (mshr_free),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_way_o      (mshr_way),
      .mshr_mask_o     (mshr_mask),
      .busy_o          (rf_busy),
      .wr_valid_o      (rf_wr_valid),
      .wr_line_o       (rf_wr_line),
      .wr_way_o        (rf_wr_way),
      .wr_blk_o        (rf_wr_blk),
      .wr_data_o       (rf_wr_data),
      .wr_first_o      (rf_wr_first),
      .wr_last_o       (rf_wr_last),
      .wr_prefetch_o   (rf_wr_prefetch),
      .fault_valid_o   (rf_fault_valid),
      .fault_line_o    (rf_fault_line),
      .fault_idx_o     (rf_fault_idx),
      .idle_o          (rf_idle),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // F0: request, probe, refill write; RAM controls
  // ---------------------------------------------------------------------------------------------
  logic accept;
  logic probe_fire;
  logic probe_due;  // the queued probe has waited long enough: it takes the port
  set_t set0;
  way_t pred0;
  set_t wr_set;
  logic [PAddrWidth-1:0] probe_pa;

  // The refill write owns the RAM port; a probe takes the tag port only in a cycle without a
  // fetch request, so a queued probe never blocks fetch. invalidate_i itself closes the port:
  // a request accepted in the FENCE.I cycle would read a line that the flash invalidate is
  // about to clear (invalidate_i comes from a register).
  // A probe that has waited ProbeWaitMax cycles takes one cycle from fetch (from a register).
  assign probe_due = probe_pend_q && (probe_age_q == ProbeWaitMax);
  assign ready_o = !rf_busy && !inv_pend_q && !invalidate_i && !probe_due;
  assign accept = req_i.valid && ready_o;
  assign probe_fire = probe_pend_q && (!req_i.valid || probe_due) && !rf_busy && !inv_pend_q &&
                      !invalidate_i;
  assign probe_pa = line_pa(probe_line_q);
  assign set0 = probe_fire ? line_set(probe_line_q) : addr_set(req_i.vaddr[PAddrWidth-1:0]);
  assign pred0 = waypred_q[set0];
  assign wr_set = line_set(rf_wr_line);

  // Instruction micro-TLB lookup of the accepted fetch (a probe is physical already): the
  // parcel at the address, the first one the front end needs from the window. Its PMP fault
  // is that instruction's (or, with a pending low parcel, its second part's); the rest of the
  // window is checked per granule in F1, so a region boundary later in the window does not
  // fault the parcels before it.
  always_comb begin : tlb_lookup
    tlb_req_o         = '0;
    tlb_req_o.valid   = accept;
    tlb_req_o.vaddr   = {req_i.vaddr[XLen-1:1], 1'b0};
    tlb_req_o.access  = AccFetch;
    tlb_req_o.size    = 3'd1;  // one 16-bit parcel
    tlb_req_o.nonspec = 1'b0;
  end

  // Refill data word: beat data, predecode per parcel, two parity bits per protected word
  // (32-bit data word w and the predecode of its two parcels): bit 2w + g (stored at position
  // BlockBits + PdBits + 2w + g, of the evenness g) covers the bits of evenness g.
  logic [       PdBits-1:0] wr_pd;
  logic [      ParBits-1:0] wr_par;
  logic [DataWordWidth-1:0] wr_word;

  // The parcel after the last one is unknown here (zero); the front end fixes up that kind.
  logic [    BlockBits+3:0] wr_parcels;

  assign wr_parcels = {4'h0, rf_wr_data};

  for (genvar p = 0; p < FetchParcels; p++) begin : gen_wr_pd
    logic     is32;
    cf_kind_e cf;
    elm_ic_predecode u_pd (
        .lo_i     (wr_parcels[16*p+:16]),
        .hi_i     (wr_parcels[16*(p+1)+:4]),
        .is32_o   (is32),
        .cf_kind_o(cf)
    );
    assign wr_pd[4*p+:4] = {cf, is32};
  end

  for (genvar i = 0; i < ParWords; i++) begin : gen_wr_par
    for (genvar g = 0; g < ParWays; g++) begin : gen_group
      elm_parity_gen #(
          .Width(ParWordBits / ParWays)
      ) u_par (
          .data_i  (group_bits({wr_pd[8*i+:8], rf_wr_data[32*i+:32]}, g)),
          .parity_o(wr_par[ParWays*i+g])
      );
    end
  end

  assign wr_word = {wr_par, wr_pd, rf_wr_data};

  // Tag word written with the last beat: {odd-position parity, even-position parity, tag}.
  logic [TagWordWidth-1:0] wr_tag_word;
  tag_t                    wr_tag;
  logic [  TagParBits-1:0] wr_tag_par;

  assign wr_tag = addr_tag(line_pa(rf_wr_line));

  for (genvar g = 0; g < ParWays; g++) begin : gen_tag_par
    elm_parity_gen #(
        .Width(TagWidth / ParWays)
    ) u_tag_par (
        .data_i  (tag_group_bits(wr_tag, g)),
        .parity_o(wr_tag_par[g])
    );
  end

  // Fault injection: the inverted bits are applied after the parity, so the stored word fails
  // its check on the next lookup. A position at or beyond the word width inverts nothing.
  logic [DataWordWidth-1:0] inj_data_mask;
  logic [ TagWordWidth-1:0] inj_tag_mask;
  logic [DataWordWidth-1:0] wr_word_st;  // data word as stored
  logic [ TagWordWidth-1:0] wr_tag_st;  // tag word as stored

  for (genvar b = 0; b < DataWordWidth; b++) begin : gen_inj_data_mask
    assign inj_data_mask[b] = inj_data_arm_i && ((inj_bit0_i == 8'(b))
                              || (inj_double_i && (inj_bit1_i == 8'(b))));
  end

  for (genvar b = 0; b < TagWordWidth; b++) begin : gen_inj_tag_mask
    assign inj_tag_mask[b] = inj_tag_arm_i && ((inj_bit0_i == 8'(b))
                             || (inj_double_i && (inj_bit1_i == 8'(b))));
  end

  assign wr_tag_word     = {wr_tag_par, wr_tag};
  assign wr_word_st      = wr_word ^ inj_data_mask;
  assign wr_tag_st       = wr_tag_word ^ inj_tag_mask;
  assign inj_data_fire_o = inj_data_arm_i && rf_wr_valid;
  assign inj_tag_fire_o  = inj_tag_arm_i && rf_wr_last;

  // RAMs: one tag RAM and two data banks (even and odd blocks) per way. A window starting in
  // block b reads b from its bank and b + 1 from the other: bank 0 at {set, (b + 1)[1]}, bank 1
  // at {set, b[1]}. Half 1 is read only in 32-byte windows and when b is not the last block.
  logic [NumWays-1:0][TagWordWidth-1:0] tag_rdata;
  logic [NumWays-1:0][NumBanks-1:0][DataWordWidth-1:0] data_rdata;
  logic [1:0] blk0;
  logic [NumBanks-1:0] bank_rd;  // bank read for this request
  daddr_t [NumBanks-1:0] bank_addr;

  assign blk0 = win_blk(req_i.vaddr[PAddrWidth-1:0]);

  always_comb begin : bank_sel
    bank_rd          = '0;
    bank_rd[blk0[0]] = 1'b1;
    if (NumHalves > 1 && blk0 != 2'd3) begin
      bank_rd[!blk0[0]] = 1'b1;
    end
    bank_addr[0] = {set0, blk0[1] | blk0[0]};
    bank_addr[1] = {set0, blk0[1]};
    if (rf_wr_valid) begin
      bank_addr[0] = {wr_set, rf_wr_blk[1]};
      bank_addr[1] = {wr_set, rf_wr_blk[1]};
    end
  end

  for (genvar w = 0; w < NumWays; w++) begin : gen_way
    logic tag_req;
    logic tag_we;

    assign tag_we  = rf_wr_last && (rf_wr_way == way_t'(w));
    assign tag_req = accept || probe_fire || tag_we;

    // A RAM macro in every configuration: read on every fetch, probe and refill end.
    elm_ram_1p #(
        .NumWords  (NumSets),
        .DataWidth (TagWordWidth),
        .ForceMacro(1'b1)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (tag_we),
        .addr_i (tag_we ? wr_set : set0),
        .wdata_i(wr_tag_st),
        .rdata_o(tag_rdata[w])
    );

    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic data_req;
      logic data_we;

      assign data_we  = rf_wr_valid && (rf_wr_way == way_t'(w)) && (rf_wr_blk[0] == 1'(b));
      assign data_req = (accept && (pred0 == way_t'(w)) && bank_rd[b]) || data_we;

      elm_ram_1p #(
          .NumWords (DataWords),
          .DataWidth(DataWordWidth)
      ) u_data_ram (
          .clk_i  (clk_i),
          .req_i  (data_req),
          .we_i   (data_we),
          .addr_i (bank_addr[b]),
          .wdata_i(wr_word_st),
          .rdata_o(data_rdata[w][b])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : f1_ctrl_reg
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_probe_q <= 1'b0;
    end else begin
      f1_valid_q <= accept;
      f1_probe_q <= probe_fire;
    end
  end

  line_t f1_probe_line_q;  // line of the probe in F1

  always_ff @(posedge clk_i) begin : f1_data_reg
    if (accept || probe_fire) begin
      f1_vaddr_q <= probe_fire ? xlen_t'(probe_pa) : req_i.vaddr;
      f1_pred_q  <= pred0;
    end
    if (probe_fire) begin
      f1_probe_line_q <= probe_line_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // F1: tag compare, parity, hit and miss
  // ---------------------------------------------------------------------------------------------
  logic  [   PAddrWidth-1:0] pa1;
  set_t                      set1;
  tag_t                      tag1;
  line_t                     line1;
  logic  [              1:0] blk1;
  logic                      in_region1;
  logic  [      NumWays-1:0] tag_err;  // parity error in a valid way's tag
  logic  [      NumWays-1:0] way_match;  // valid line with matching tag
  logic  [      NumWays-1:0] part_match;  // pending line with this block written
  logic  [      NumWays-1:0] part_hi;  // pending line with the next block written too
  logic  [      NumWays-1:0] reserved;  // way being refilled in this set
  logic                      line_pend;  // an MSHR holds this line
  logic  [      NumWays-1:0] hit_oh;
  logic                      any_hit;
  way_t                      hit_way;
  logic                      pred_ok;
  logic  [DataWordWidth-1:0] dword;  // half 0
  logic  [DataWordWidth-1:0] dword_hi;  // half 1
  logic                      hi_req1;  // half 1 was read
  logic                      hi_ok;  // half 1 holds data of this line
  logic  [     ParWords-1:0] data_err;  // a parity group of protected word i fails (half 0)
  logic  [     ParWords-1:0] data_err_hi;  // ... (half 1)
  logic  [     NumMshrs-1:0] fline_match;
  logic                      fline_hit;

  // F1 of a fetch: the micro-TLB's physical address (its page number arrives about 0.4 ns after
  // the edge, its status later; the tag compare waits for the page number only). F1 of a
  // probe: the physical line and its virtual set bit.
  logic                      tlb_hit1;  // the fetch translated and may proceed
  logic                      tlb_wait1;  // the fetch missed in the micro-TLB: retry
  logic                      tlb_fault1;  // the fetch faults with tlb_rsp_i.cause

  assign tlb_hit1 = f1_valid_q && (tlb_rsp_i.status == TlbHit);
  assign tlb_fault1 = f1_valid_q && (tlb_rsp_i.status == TlbFault);
  assign tlb_wait1 = f1_valid_q && !tlb_hit1 && !tlb_fault1;
  assign pa1 = f1_probe_q ? f1_vaddr_q[PAddrWidth-1:0] : tlb_rsp_i.pa;
  assign set1 = f1_probe_q ? line_set(f1_probe_line_q) : addr_set(f1_vaddr_q[PAddrWidth-1:0]);
  assign tag1 = addr_tag(pa1);
  assign line1 = {
    f1_probe_q ? f1_probe_line_q[LineAddrWidth-1] : (VirtIndex && f1_vaddr_q[PageOffsetWidth]),
    pa1[PAddrWidth-1:LineOffWidth]
  };
  assign blk1 = win_blk(pa1);
  assign in_region1 = elm_cfg_pkg::in_mem(Cfg, 64'(pa1));

  // valid repeats f1_valid_q; the miss slot is not watched (the front end simply retries).
  logic unused_tlb_rsp;
  assign unused_tlb_rsp = ^{tlb_rsp_i.valid, tlb_rsp_i.slot};

  // Fetch PMP of every 4-byte granule of the window (the granularity of PMP regions), from
  // the physical page (about 0.4 ns after the edge) through elm_pmp (about 1.4 ns): about
  // 1.8 ns into the response register. The front end marks the first instruction that has a
  // failing parcel. Page permission needs no such check: a window lies in one page.
  logic  [WinGrans-1:0] pmp_fault1;  // granule g of the window fails
  priv_e                fetch_priv;  // privilege of fetch (MPRV does not apply)

  assign fetch_priv = eff_priv(mmu_ctrl_i, 1'b1);

  for (genvar g = 0; g < WinGrans; g++) begin : gen_pmp
    if (g < NumGrans) begin : gen_check
      logic allowed;
      elm_pmp #(
          .Cfg(Cfg)
      ) u_pmp (
          .pmp_i    (mmu_ctrl_i.pmp),
          .addr_i   ({pa1[PAddrWidth-1:WinOffWidth], WinOffWidth'(4 * g)}),
          .size_i   (3'd2),
          .access_i (AccFetch),
          .priv_i   (fetch_priv),
          .allowed_o(allowed)
      );
      assign pmp_fault1[g] = !allowed;
    end else begin : gen_none
      assign pmp_fault1[g] = 1'b0;  // beyond the window of this configuration
    end
  end

  // Translation state is the micro-TLB's; only the fetch privilege and PMP are read here.
  logic unused_ctrl;
  assign unused_ctrl = ^{mmu_ctrl_i.sv39, mmu_ctrl_i.asid, mmu_ctrl_i.root_ppn, mmu_ctrl_i.mprv,
                         mmu_ctrl_i.mpp, mmu_ctrl_i.sum, mmu_ctrl_i.mxr, mmu_ctrl_i.adue};

  for (genvar w = 0; w < NumWays; w++) begin : gen_cmp
    logic [TagParBits-1:0] par_grp_bad;  // a parity group of the tag word fails
    logic                  par_bad;
    for (genvar g = 0; g < ParWays; g++) begin : gen_grp
      assign par_grp_bad[g] = ^{tag_rdata[w][TagWidth+g], tag_group_bits(
          tag_rdata[w][TagWidth-1:0], g
      )};
    end
    assign par_bad      = |par_grp_bad;
    assign tag_err[w]   = valid_q[set1][w] && par_bad;
    assign way_match[w] = valid_q[set1][w] && !par_bad && (tag_rdata[w][TagWidth-1:0] == tag1);
  end

  always_comb begin : pending_match
    part_match = '0;
    part_hi    = '0;
    reserved   = '0;
    line_pend  = 1'b0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_valid[m] && line_set(mshr_line[m]) == set1) begin
        reserved[mshr_way[m]] = 1'b1;
      end
      if (mshr_valid[m] && mshr_line[m] == line1) begin
        line_pend = 1'b1;
        if (mshr_mask[m][blk1]) begin
          part_match[mshr_way[m]] = 1'b1;
        end
        if (mshr_mask[m][blk1] && blk1 != 2'd3 && mshr_mask[m][blk1+2'd1]) begin
          part_hi[mshr_way[m]] = 1'b1;
        end
      end
    end
  end

  assign hit_oh  = way_match | part_match;
  assign any_hit = |hit_oh;
  assign pred_ok  = hit_oh[f1_pred_q];
  assign dword    = data_rdata[f1_pred_q][blk1[0]];
  assign dword_hi = data_rdata[f1_pred_q][!blk1[0]];
  assign hi_req1  = (NumHalves > 1) && (blk1 != 2'd3);
  assign hi_ok    = hi_req1 && (way_match[f1_pred_q] || part_hi[f1_pred_q]);

  elm_onehot_to_bin #(
      .N(NumWays)
  ) u_hit_way (
      .onehot_i(hit_oh),
      .bin_o   (hit_way)
  );

  // Syndrome per protected word: either of its two groups fails.
  for (genvar i = 0; i < ParWords; i++) begin : gen_chk_par
    logic [ParWays-1:0] grp_bad;
    logic [ParWays-1:0] grp_bad_hi;
    for (genvar g = 0; g < ParWays; g++) begin : gen_grp
      assign grp_bad[g] = ^{dword[BlockBits+PdBits+ParWays*i+g], group_bits(
          {dword[BlockBits+8*i+:8], dword[32*i+:32]}, g
      )};
      assign grp_bad_hi[g] = ^{dword_hi[BlockBits+PdBits+ParWays*i+g], group_bits(
          {dword_hi[BlockBits+8*i+:8], dword_hi[32*i+:32]}, g
      )};
    end
    assign data_err[i]    = |grp_bad;
    assign data_err_hi[i] = hi_ok && (|grp_bad_hi);
  end

  for (genvar m = 0; m < NumMshrs; m++) begin : gen_fline
    assign fline_match[m] = fline_valid_q[m] && (fline_q[m] == line1);
  end

  assign fline_hit = |fline_match;

  // Outcome of the lookup in F1.
  logic f1_live;  // fetch request not killed
  logic f1_fault;  // answered with an access fault
  logic f1_tag_bad;
  logic f1_data_bad;
  logic f1_hit;
  logic f1_waymiss;
  logic f1_miss;
  logic inv_block;  // FENCE.I seen: no new refill

  assign f1_live     = f1_valid_q && !kill_i;
  assign inv_block   = inv_pend_q || invalidate_i;
  // A micro-TLB fault comes first; a micro-TLB miss makes no cache decision (hit = 0, retry).
  assign f1_fault    = tlb_fault1 || (!tlb_wait1 && (!in_region1 || (fline_hit && !any_hit)));
  assign f1_tag_bad  = !tlb_wait1 && (|tag_err);
  assign f1_data_bad = !tlb_wait1 && any_hit && pred_ok && (|{data_err, data_err_hi});
  assign f1_hit      = !tlb_wait1 && !f1_fault && !f1_tag_bad && any_hit && pred_ok && !f1_data_bad;
  assign f1_waymiss  = !tlb_wait1 && !f1_fault && !f1_tag_bad && any_hit && !pred_ok;
  assign f1_miss     = !tlb_wait1 && !f1_fault && !f1_tag_bad && !any_hit;

  // Victim: an invalid way not being refilled, else the replacement counter (skipping a way
  // another MSHR refills in this set; there is at most one other MSHR per set with two).
  logic [NumWays-1:0] free_ways;
  logic               free_any;
  way_t               free_way;
  way_t               victim;

  assign free_ways = ~valid_q[set1] & ~reserved;

  elm_prio_enc #(
      .N(NumWays)
  ) u_victim (
      .in_i   (free_ways),
      .idx_o  (free_way),
      .valid_o(free_any)
  );

  always_comb begin : victim_sel
    victim = free_way;
    if (!free_any) begin
      victim = reserved[rr_way_q] ? rr_way_q + 1'b1 : rr_way_q;
    end
  end

  // Allocation: demand miss, or a probe that found the next line absent.
  logic  probe_absent;
  logic  demand_alloc;
  logic  probe_next_ok;
  line_t next_line;

  logic  pf_first_hit;  // first demand hit to a prefetched line

  assign probe_absent = f1_probe_q && !(|way_match) && !f1_tag_bad && !line_pend;
  assign pf_first_hit   = f1_live && f1_hit && way_match[f1_pred_q] && pf_q[set1][f1_pred_q] &&
                          !inv_block;
  // No refill starts once FENCE.I is seen: its data could predate the invalidate.
  assign demand_alloc = f1_live && f1_miss && !line_pend && mshr_free && !inv_block;
  assign alloc_valid = demand_alloc || (probe_absent && mshr_free && !inv_block);
  assign alloc_line = line1;
  assign alloc_blk = f1_probe_q ? 2'd0 : blk1;
  assign alloc_way = victim;
  assign alloc_prefetch = f1_probe_q;
  assign next_line = line1 + 1'b1;
  // Prefetch stays in the page (the micro-TLB translates one page per lookup) and therefore in
  // the memory region, which is at least a page.
  assign probe_next_ok = (line1[PageOffsetWidth-LineOffWidth-1:0] != '1) && in_region1;
  // (line1 + 1 stays in the page, so VA[12] above the physical line address is unchanged.)

  // ---------------------------------------------------------------------------------------------
  // Response and error registers (F1 -> F2)
  // ---------------------------------------------------------------------------------------------
  logic        rsp_valid_q;
  icache_rsp_t rsp_q;  // payload; valid bit in rsp_valid_q
  logic        err_valid_q;
  array_err_t  err_q;  // payload; valid bit in err_valid_q
  logic        err_event;

  assign err_event = f1_valid_q && !tlb_wait1 && !tlb_fault1 && in_region1 &&
                     (f1_tag_bad || f1_data_bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_valid_reg
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= f1_live;
      err_valid_q <= err_event;
    end
  end

  icache_rsp_t rsp_d;
  array_err_t  err_d;

  always_comb begin : rsp_payload
    rsp_d             = '0;
    rsp_d.hit         = (f1_hit || f1_fault) && !invalidate_i;
    rsp_d.vaddr       = f1_vaddr_q;
    rsp_d.data[0]     = dword[BlockBits-1:0];
    rsp_d.hi_valid    = hi_ok;
    rsp_d.fault       = f1_fault;
    rsp_d.fault_cause = tlb_fault1 ? tlb_rsp_i.cause : ExcInsnAccessFault;
    for (int p = 0; p < FetchParcels; p++) begin
      rsp_d.pd_is32[p] = dword[BlockBits+4*p];
      rsp_d.pd_cf[p]   = cf_kind_e'(dword[BlockBits+4*p+1+:3]);
    end
    if (NumHalves > 1) begin
      rsp_d.data[1] = dword_hi[BlockBits-1:0];
      for (int p = 0; p < FetchParcels; p++) begin
        rsp_d.pd_is32[FetchParcels+p] = dword_hi[BlockBits+4*p];
        rsp_d.pd_cf[FetchParcels+p]   = cf_kind_e'(dword_hi[BlockBits+4*p+1+:3]);
      end
    end
    err_d               = '0;
    err_d.uncorrectable = 1'b0;
    err_d.addr          = line_pa(line1);
    err_d.syndrome      = 8'({f1_tag_bad, f1_data_bad ? (data_err | data_err_hi) : '0});
  end

  logic [WinGrans-1:0] rsp_pmp_fault_q;  // with rsp_q

  always_ff @(posedge clk_i) begin : rsp_data_reg
    if (f1_valid_q) begin
      rsp_q           <= rsp_d;
      rsp_pmp_fault_q <= pmp_fault1;
    end
    if (err_event) begin
      err_q <= err_d;
    end
  end

  always_comb begin : rsp_out
    rsp_o           = rsp_q;
    rsp_o.valid     = rsp_valid_q;
    rsp_pmp_fault_o = rsp_pmp_fault_q;
    err_o           = err_q;
    err_o.valid     = err_valid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Valid bits, way predictor, replacement, invalidate, probe and fault-line state
  // ---------------------------------------------------------------------------------------------
  logic inv_now;

  assign inv_now = inv_pend_q && rf_idle && !f1_valid_q && !f1_probe_q;

  always_comb begin : valid_next
    valid_d = valid_q;
    if (f1_valid_q && !tlb_wait1 && !tlb_fault1 && in_region1) begin
      valid_d[set1] = valid_q[set1] & ~tag_err;
      if (f1_data_bad && way_match[f1_pred_q]) begin
        valid_d[set1][f1_pred_q] = 1'b0;
      end
    end
    if (rf_wr_first) begin
      valid_d[wr_set][rf_wr_way] = 1'b0;
    end
    if (rf_wr_last) begin
      valid_d[wr_set][rf_wr_way] = 1'b1;
    end
    if (inv_now) begin
      valid_d = '0;
    end
  end


  // Prefetched-line bits: set when a prefetch refill installs its line, cleared when the line's
  // way is refilled again and on the first demand hit (which queues the next probe).
  always_comb begin : pf_next
    pf_d = pf_q;
    if (pf_first_hit) begin
      pf_d[set1][f1_pred_q] = 1'b0;
    end
    if (rf_wr_first) begin
      pf_d[wr_set][rf_wr_way] = 1'b0;
    end
    if (rf_wr_last && rf_wr_prefetch) begin
      pf_d[wr_set][rf_wr_way] = 1'b1;
    end
  end

  always_comb begin : waypred_next
    waypred_d = waypred_q;
    if (f1_live && f1_waymiss) begin
      waypred_d[set1] = hit_way;
    end
    if (rf_wr_first) begin
      waypred_d[wr_set] = rf_wr_way;
    end
  end

  always_comb begin : maint_next
    inv_pend_d    = inv_pend_q || invalidate_i;
    probe_pend_d  = probe_pend_q && !probe_fire;
    probe_line_d  = probe_line_q;
    fline_valid_d = fline_valid_q;
    fline_d       = fline_q;
    probe_age_d   = (probe_pend_q && !probe_due) ? probe_age_q + 1'b1 : '0;
    if ((demand_alloc || pf_first_hit) && probe_next_ok) begin
      probe_pend_d = 1'b1;
      probe_line_d = next_line;
      probe_age_d  = '0;
    end
    if (f1_live && !any_hit) begin
      fline_valid_d = fline_valid_q & ~fline_match;
    end
    if (rf_fault_valid) begin
      fline_valid_d[rf_fault_idx] = 1'b1;
      fline_d[rf_fault_idx]       = rf_fault_line;
    end
    if (inv_pend_q) begin
      probe_pend_d = 1'b0;
    end
    if (inv_now) begin
      inv_pend_d    = 1'b0;
      fline_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      valid_q       <= '0;
      waypred_q     <= '0;
      rr_way_q      <= '0;
      inv_pend_q    <= 1'b0;
      probe_pend_q  <= 1'b0;
      probe_line_q  <= '0;
      probe_age_q   <= '0;
      pf_q          <= '0;
      fline_valid_q <= '0;
      fline_q       <= '0;
    end else begin
      valid_q       <= valid_d;
      waypred_q     <= waypred_d;
      rr_way_q      <= alloc_valid ? rr_way_q + 1'b1 : rr_way_q;
      inv_pend_q    <= inv_pend_d;
      probe_pend_q  <= probe_pend_d;
      probe_line_q  <= probe_line_d;
      probe_age_q   <= probe_age_d;
      pf_q          <= pf_d;
      fline_valid_q <= fline_valid_d;
      fline_q       <= fline_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Cfg.line_bytes != 64) begin : gen_chk_line
    $fatal(1, "Cfg.line_bytes must be 64");
  end
  if (NumWays < 2 || !elm_cfg_pkg::is_pow2(NumWays)) begin : gen_chk_ways
    $fatal(1, "Cfg.icache_ways must be a power of two, at least 2");
  end
  if (NumSets < 2 || !elm_cfg_pkg::is_pow2(NumSets)) begin : gen_chk_sets
    $fatal(1, "Cfg.icache_bytes / (ways * 64) must be a power of two, at least 2");
  end
  if (NumSets * 64 > 2 * 4096) begin : gen_chk_index
    $fatal(1, "an I-cache way must not exceed 8 KiB (one virtual index bit)");
  end
  if (Cfg.mem_size < 64'd4096) begin : gen_chk_mem
    $fatal(1, "Cfg.mem_size must be at least one page");
  end
  if (WinGrans != 8) begin : gen_chk_grans
    $fatal(1, "elm_icache: rsp_pmp_fault_o has 8 bits, one per 4-byte granule of the window");
  end
  if (DataWordWidth > 256 || TagWordWidth > 256) begin : gen_chk_inj_width
    $fatal(1, "elm_icache: an injection bit position (8 bits) must reach every stored bit");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_valid_q |-> $onehot0(hit_oh))
  else $error("elm_icache: line present in more than one way");
  a_alloc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(f1_valid_q && f1_probe_q))
  else $error("elm_icache: fetch and probe in F1 together");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.valid |-> !$isunknown(rsp_o.hit))
  else $error("elm_icache: response with unknown hit");
  a_mshr_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> !line_pend)
  else $error("elm_icache: second MSHR for one line");
  a_no_accept_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !rf_wr_valid && !probe_fire)
  else $error("elm_icache: request accepted while the RAM port is taken");
  a_no_accept_inv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !inv_block)
  else $error("elm_icache: request accepted during FENCE.I");
  localparam logic [WinGrans-1:0] GranMask = WinGrans'((64'd1 << NumGrans) - 64'd1);
  a_pmp_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid |-> (rsp_pmp_fault_o & ~GranMask) == '0)
  else $error("elm_icache: PMP fault beyond the window");

  // Every word the refill writes passes the check the lookup applies (before an injection):
  // the parity groups of the writer and of the checker are the same bit positions.
  logic [ParWords-1:0] chk_wr_bad;
  logic [ ParWays-1:0] chk_tag_bad;

  always_comb begin : chk_written_parity
    for (int unsigned i = 0; i < ParWords; i++) begin
      chk_wr_bad[i] = 1'b0;
      for (int unsigned g = 0; g < ParWays; g++) begin
        chk_wr_bad[i] = chk_wr_bad[i] | (^{wr_word[BlockBits+PdBits+ParWays*i+g], group_bits(
                                           {wr_word[BlockBits+8*i+:8], wr_word[32*i+:32]}, g)});
      end
    end
    for (int unsigned g = 0; g < ParWays; g++) begin
      chk_tag_bad[g] = ^{wr_tag_word[TagWidth+g], tag_group_bits(wr_tag_word[TagWidth-1:0], g)};
    end
  end

  a_wr_parity_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rf_wr_valid |-> (chk_wr_bad == '0) && (!rf_wr_last || chk_tag_bad == '0))
  else $error("elm_icache: refill word fails its own parity check");
`endif

endmodule
