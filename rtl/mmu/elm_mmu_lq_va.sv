// elm_mmu_lq_va: virtual page numbers of the load-queue entries.
//
// Function: a load replays from the load queue with its physical address only; its completion
//   must still report the virtual address (trap value of a fault found on the replay, and the
//   retire trace). The first pass of a load writes VA[63:12] of its entry here (one write port
//   per address pipe); the DC2 stage of each pipe reads the entry of its load and rebuilds the
//   virtual address from this page number and the page offset of the physical address (the
//   offset is not translated). A load parked on a micro-TLB miss replays with a translation:
//   the AG stage reads its page number here (one read port per address pipe) for the lookup.
// Latency: write at the end of the AG cycle; read combinational.
// Handshakes: none. Two pipes never write one entry in the same cycle (each load has one
//   entry and one first pass).
module elm_mmu_lq_va
  import elm_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus  // address pipes
) (
    // ---- Clock ---------------------------------------------------------------------------------
    input  logic                                       clk_i,   // core clock
    input  logic                                       rst_ni,  // reset (assertions only)
    // ---- First pass (AG) -----------------------------------------------------------------------
    input  logic    [NumAgus-1:0]                      we_i,    // a first pass writes its entry
    input  lq_idx_t [NumAgus-1:0]                      widx_i,  // its entry
    input  xlen_t   [NumAgus-1:0]                      va_i,    // its virtual address
    // ---- Completion (DC2) ----------------------------------------------------------------------
    input  lq_idx_t [NumAgus-1:0]                      ridx_i,  // entry of the load in DC2
    input  logic    [NumAgus-1:0][PageOffsetWidth-1:0] off_i,   // page offset of its PA
    output xlen_t   [NumAgus-1:0]                      va_o,    // its virtual address
    // ---- Translated replay (AG) ----------------------------------------------------------------
    input  lq_idx_t [NumAgus-1:0]                      aidx_i,  // entry of the replay in AG
    input  logic    [NumAgus-1:0][PageOffsetWidth-1:0] aoff_i,  // page offset of its PA
    output xlen_t   [NumAgus-1:0]                      ava_o    // its virtual address
);

  localparam int unsigned NumLq = Cfg.lq_entries;
  localparam int unsigned IdxWidth = elm_cfg_pkg::idx_width(NumLq);
  localparam int unsigned PageWidth = XLen - PageOffsetWidth;

  typedef logic [PageWidth-1:0] page_t;

  page_t [NumLq-1:0] page_q;  // datapath: written with each first pass

  always_ff @(posedge clk_i) begin : page_regs
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (we_i[p]) page_q[widx_i[p][IdxWidth-1:0]] <= va_i[p][XLen-1:PageOffsetWidth];
    end
  end

  always_comb begin : page_read
    for (int unsigned p = 0; p < NumAgus; p++) begin
      va_o[p]  = {page_q[ridx_i[p][IdxWidth-1:0]], off_i[p]};
      ava_o[p] = {page_q[aidx_i[p][IdxWidth-1:0]], aoff_i[p]};
    end
  end

  // Entry numbers use the low index bits; the offset bits of va_i come from the PA.
  logic unused_bits;
  always_comb begin : unused_fold
    unused_bits = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      unused_bits ^= ^{widx_i[p], ridx_i[p], aidx_i[p], va_i[p][PageOffsetWidth-1:0]};
    end
    unused_bits ^= rst_ni;  // used by the assertions of two or more pipes
  end

`ifndef SYNTHESIS
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_sva
    for (genvar gq = gp + 1; gq < NumAgus; gq++) begin : gen_pair
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (we_i[gp] && we_i[gq]) |-> (widx_i[gp] != widx_i[gq]))
      else $error("elm_mmu_lq_va: two first passes write one entry");
    end
  end
`endif

endmodule : elm_mmu_lq_va
