// elm_dcache_data: data arrays of the L1 data cache and the arbitration of their ports.
//
// Function: one 64 x 72 single-port macro per (bank, way), each word a Hsiao (72,64) SECDED
//   code. Port priority on each macro: the DC3 write (drain or scrub) > a refill beat (two
//   words, encoded here) > a line readout (victim, clean sweep or snoop: eight banks of one way)
//   > the lookup reads of the pipes (bank PA[5:3] in every way; the lower pipe owns a bank read
//   at another set). blocked_o tells each pipe which ways' ports it lost in AG. Fault
//   injection: while inj_i.arm is high, the next word written (the DC3 word, else the refill
//   beat's lower word) has bit inj_i.bit0 (and inj_i.bit1 with double_flip) inverted after its
//   check bits are computed; inj_fire_o is high in the cycle of that write.
// Latency: read data on rdata_o one cycle after the request; readout codes on rd_code_o one
//   cycle after rd_valid_i.
// Handshakes: none; a lookup that loses a port sees it in blocked_o.
module elm_dcache_data
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumWays = Cfg.dcache_ways,
    localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg),
    localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays),
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned BankW = $clog2(LineWords)
) (
    // ---- Clock ----------------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // ---- Lookup reads (AG) ----------------------------------------------------------------------
    input dc_req_t [NumAgus-1:0] req_i,  // per pipe
    output logic [NumAgus-1:0][NumWays-1:0] blocked_o,  // ports lost per way
    // ---- DC3 write ------------------------------------------------------------------------------
    input logic dc3_valid_i,  // write a word
    input logic [SetW-1:0] dc3_set_i,  // set
    input logic [WayW-1:0] dc3_way_i,  // way
    input logic [BankW-1:0] dc3_bank_i,  // bank
    input logic [CodeWidth-1:0] dc3_code_i,  // code word
    // ---- Refill beat ----------------------------------------------------------------------------
    input logic fill_valid_i,  // write a beat
    input logic [SetW-1:0] fill_set_i,  // set
    input logic [WayW-1:0] fill_way_i,  // way
    input chunk_t fill_chunk_i,  // banks 2c, 2c+1
    input logic [8*BeatBytes-1:0] fill_data_i,  // beat data
    // ---- Line readout ---------------------------------------------------------------------------
    input logic rd_valid_i,  // read a line
    input logic [SetW-1:0] rd_set_i,  // set
    input logic [WayW-1:0] rd_way_i,  // way
    output logic [LineWords-1:0][CodeWidth-1:0] rd_code_o,  // its codes (t + 1)
    // ---- Read data ------------------------------------------------------------------------------
    output logic [LineWords-1:0][NumWays-1:0][CodeWidth-1:0] rdata_o,  // every macro
    // ---- Fault injection ------------------------------------------------------------------------
    input elm_safety_pkg::inj_req_t inj_i,  // injection request
    output logic inj_fire_o  // corrupted word written
);

  typedef logic [SetW-1:0] set_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [CodeWidth-1:0] code_t;

  logic  [   LineWords-1:0][NumWays-1:0] dm_req;
  logic  [   LineWords-1:0][NumWays-1:0] dm_we;
  set_t  [   LineWords-1:0][NumWays-1:0] dm_addr;
  code_t [   LineWords-1:0][NumWays-1:0] dm_wdata;
  code_t [WordsPerBeat-1:0]              fill_code;
  code_t                                 inj_mask;
  set_t  [     NumAgus-1:0]              ag_set;
  bank_t [     NumAgus-1:0]              ag_bank;
  way_t                                  rd_way_q;

  always_comb begin : ag_fields
    for (int unsigned p = 0; p < NumAgus; p++) begin
      ag_set[p]  = req_i[p].pa[SetIdxLsb+:SetW];
      ag_bank[p] = req_i[p].pa[BankLsb+:BankW];
    end
  end

  for (genvar gw = 0; gw < WordsPerBeat; gw++) begin : gen_fill_enc
    elm_secded72_enc u_enc (
        .data_i(fill_data_i[64*gw+:64]),
        .code_o(fill_code[gw])
    );
  end

  // Injection mask over the stored word; a position past the word flips nothing.
  for (genvar gb = 0; gb < CodeWidth; gb++) begin : gen_inj_mask
    assign inj_mask[gb] = inj_i.arm && ((inj_i.bit0 == 8'(gb)) ||
                                        (inj_i.double_flip && (inj_i.bit1 == 8'(gb))));
  end

  assign inj_fire_o = inj_i.arm && (dc3_valid_i || fill_valid_i);

  always_comb begin : data_port_arb
    for (int unsigned b = 0; b < LineWords; b++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        dm_req[b][w]   = 1'b0;
        dm_we[b][w]    = 1'b0;
        dm_addr[b][w]  = '0;
        dm_wdata[b][w] = '0;
        if (dc3_valid_i && (dc3_bank_i == bank_t'(b)) && (dc3_way_i == way_t'(w))) begin
          dm_req[b][w]   = 1'b1;
          dm_we[b][w]    = 1'b1;
          dm_addr[b][w]  = dc3_set_i;
          dm_wdata[b][w] = dc3_code_i ^ inj_mask;
        end else if (fill_valid_i && (fill_way_i == way_t'(w)) &&
                     (fill_chunk_i == chunk_t'(b / WordsPerBeat))) begin
          dm_req[b][w]   = 1'b1;
          dm_we[b][w]    = 1'b1;
          dm_addr[b][w]  = fill_set_i;
          dm_wdata[b][w] = fill_code[b%WordsPerBeat];
          if (!dc3_valid_i && (b % WordsPerBeat == 0)) dm_wdata[b][w] = dm_wdata[b][w] ^ inj_mask;
        end else if (rd_valid_i && (rd_way_i == way_t'(w))) begin
          dm_req[b][w]  = 1'b1;
          dm_addr[b][w] = rd_set_i;
        end else begin
          for (int p = NumAgus - 1; p >= 0; p--) begin
            if (req_i[p].valid && (ag_bank[p] == bank_t'(b))) begin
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
      for (int unsigned w = 0; w < NumWays; w++) begin
        blocked_o[p][w] = dm_we[ag_bank[p]][w] || (rd_valid_i && (rd_way_i == way_t'(w)));
      end
      // A lower pipe reading the same bank at another set owns every way's port.
      for (int unsigned q = 0; q < p; q++) begin
        if (req_i[q].valid && (ag_bank[q] == ag_bank[p]) && (ag_set[q] != ag_set[p])) begin
          blocked_o[p] = '1;
        end
      end
    end
  end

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
          .rdata_o(rdata_o[gb][gw])
      );
    end
  end

  // Line readout: the codes of the way read in the previous cycle.
  always_ff @(posedge clk_i) begin : rd_way_reg
    if (rd_valid_i) rd_way_q <= rd_way_i;
  end

  always_comb begin : rd_data
    for (int unsigned b = 0; b < LineWords; b++) begin
      rd_code_o[b] = rdata_o[b][rd_way_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (CodeWidth > 256) begin : gen_chk_inj_width
    $fatal(1, "elm_dcache_data: an injection bit position (8 bits) must reach every stored bit");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_rd_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> !(dc3_valid_i && (dc3_way_i == rd_way_i)) &&
                   !(fill_valid_i && (fill_way_i == rd_way_i)))
  else $error("elm_dcache_data: line readout in a cycle that writes its way");
  a_inj_fire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_fire_o |-> inj_i.arm)
  else $error("elm_dcache_data: injection fired without a request");
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dc3_valid_i, fill_valid_i, rd_valid_i}
  ))
  else $error("elm_dcache_data: unknown write or readout request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_data
