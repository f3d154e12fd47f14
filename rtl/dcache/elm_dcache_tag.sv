// elm_dcache_tag: tag arrays of the L1 data cache and the arbitration of their ports.
//
// Function: one 64 x 45 single-port macro (PA[55:12] and an even parity bit) per way and per
//   pipe (each pipe reads its own copy every cycle). A refill's last beat writes its way's tag
//   into every copy. Read priority on a copy: the refill's tag write > the pipe's lookup > the
//   clean sweep (pipe 0's copy) > a snoop (the last pipe's copy). A snoop that has waited
//   SnpSlotWait cycles takes the last pipe's copy from its lookup (stolen_o: that lookup
//   replays). Fault injection: while inj_i.arm is high, the next tag written (in every copy)
//   has bit inj_i.bit0 (and inj_i.bit1 with double_flip) inverted after its parity is
//   computed; inj_fire_o is high in the cycle of that write.
// Latency: read data on rdata_o one cycle after the request.
// Handshakes: snp_req_i is a request held until snp_gnt_o; cln_rd_i is taken when granted by
//   the caller (no lookup on pipe 0 and no tag write in that cycle).
module elm_dcache_tag
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned TagEntryW = TagWidth + 1
) (
    // ---- Clock ----------------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // ---- Lookup reads (AG) ----------------------------------------------------------------------
    input dc_req_t [NumAgus-1:0] req_i,  // per pipe
    output logic [NumAgus-1:0][NumWays-1:0] tag_blk_o,  // tag port written
    output logic stolen_o,  // last pipe's copy taken
    // ---- Refill tag write -----------------------------------------------------------------------
    input logic fill_last_i,  // write a tag
    input logic [SetW-1:0] fill_set_i,  // set
    input logic [WayW-1:0] fill_way_i,  // way
    input logic [TagWidth-1:0] fill_tag_i,  // tag
    // ---- Clean sweep read (pipe 0's copy) -------------------------------------------------------
    input logic cln_rd_i,  // read set cln_set_i
    input logic [SetW-1:0] cln_set_i,  // set
    // ---- Snoop read (the last pipe's copy) ------------------------------------------------------
    input logic snp_req_i,  // read set snp_set_i
    input logic snp_steal_i,  // take it from a lookup
    input logic [SetW-1:0] snp_set_i,  // set
    output logic snp_gnt_o,  // read this cycle
    // ---- Read data ------------------------------------------------------------------------------
    output logic [NumAgus-1:0][NumWays-1:0][TagEntryW-1:0] rdata_o,  // every copy
    // ---- Fault injection ------------------------------------------------------------------------
    input elm_safety_pkg::inj_req_t inj_i,  // injection request
    output logic inj_fire_o  // corrupted tag written
);

  localparam int unsigned Last = NumAgus - 1;

  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;

  logic [  NumAgus-1:0][NumWays-1:0] tm_req;
  logic [  NumAgus-1:0][NumWays-1:0] tm_we;
  set_t [  NumAgus-1:0][NumWays-1:0] tm_addr;
  logic [TagEntryW-1:0]              tm_wdata;
  logic [TagEntryW-1:0]              inj_mask;
  logic [  NumAgus-1:0]              look;  // the pipe's lookup reads its copy

  for (genvar gb = 0; gb < TagEntryW; gb++) begin : gen_inj_mask
    assign inj_mask[gb] = inj_i.arm && ((inj_i.bit0 == 8'(gb)) ||
                                        (inj_i.double_flip && (inj_i.bit1 == 8'(gb))));
  end

  assign tm_wdata = {^fill_tag_i, fill_tag_i} ^ inj_mask;
  assign inj_fire_o = inj_i.arm && fill_last_i;

  // The snoop reads when no tag is written; it takes the last pipe's copy when that pipe has no
  // lookup, or from its lookup once it has waited (the lookup replays). On pipe 0 the clean
  // sweep and a snoop never read in the same cycle (they exclude each other).
  assign snp_gnt_o = snp_req_i && !fill_last_i && (!req_i[Last].valid || snp_steal_i) &&
                     !((Last == 0) && cln_rd_i);
  assign stolen_o = snp_gnt_o && req_i[Last].valid;

  always_comb begin : tag_port
    for (int unsigned p = 0; p < NumAgus; p++) begin
      look[p] = req_i[p].valid && !((p == Last) && stolen_o);
      for (int unsigned w = 0; w < NumWays; w++) begin
        tm_we[p][w] = fill_last_i && (fill_way_i == way_t'(w));
        tag_blk_o[p][w] = tm_we[p][w];
        tm_req[p][w]    = tm_we[p][w] || look[p] || ((p == 0) && cln_rd_i) ||
                          ((p == Last) && snp_gnt_o);
        if (tm_we[p][w]) tm_addr[p][w] = fill_set_i;
        else if (look[p]) tm_addr[p][w] = req_i[p].pa[SetIdxLsb+:SetW];
        else if ((p == Last) && snp_gnt_o) tm_addr[p][w] = snp_set_i;
        else tm_addr[p][w] = cln_set_i;
      end
    end
  end

  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_tag_copy
    for (genvar gw = 0; gw < NumWays; gw++) begin : gen_way
      // A RAM macro whatever the size: each copy is read every cycle and the DC1 compare's
      // budget counts the array data 0.22 ns after the clock.
      elm_ram_1p #(
          .NumWords  (NumSets),
          .DataWidth (TagEntryW),
          .ForceMacro(1'b1)
      ) u_tag (
          .clk_i  (clk_i),
          .req_i  (tm_req[gp][gw]),
          .we_i   (tm_we[gp][gw]),
          .addr_i (tm_addr[gp][gw]),
          .wdata_i(tm_wdata),
          .rdata_o(rdata_o[gp][gw])
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (TagEntryW > 256) begin : gen_chk_inj_width
    $fatal(1, "elm_dcache_tag: an injection bit position (8 bits) must reach every stored bit");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_snp_no_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(snp_req_i && cln_rd_i))
  else $error("elm_dcache_tag: clean sweep and snoop read tags in the same cycle");
  a_snp_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_gnt_o |-> snp_req_i)
  else $error("elm_dcache_tag: snoop read granted without a request");
  a_fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(fill_last_i))
  else $error("elm_dcache_tag: unknown tag write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_tag
