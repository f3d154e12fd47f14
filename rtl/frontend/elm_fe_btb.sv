// elm_fe_btb: branch target buffer, Cfg.btb_entries entries in two banks.
//
// Function: entry = valid, partial tag, parcel offset of the branch in its 16-byte block, kind
//   and a 39-bit target (sign-extended on read). A branch lives in bank btb_bank(offset) at
//   index pc[11:4] (Application sizes), so one fetch block reads two entries, one per bank,
//   and two branches of a block can both be predicted. Read in F0, tag compare in F1. Written
//   from branch resolution when a taken branch mispredicted (not for returns, which the return
//   stack predicts); the write takes the bank's one RAM port, so that bank is not read in the
//   same cycle and the block sees no hit from it. After reset every entry is swept invalid
//   (Cfg.btb_entries / 2 cycles); lookups miss meanwhile.
// Latency: hit_o and the entry fields are valid in the cycle after rd_en_i (F1).
module elm_fe_btb
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                       clk_i,     // core clock
    input  logic                       rst_ni,    // asynchronous reset, active low
    // ---- Lookup --------------------------------------------------------------------------------
    input  logic                       rd_en_i,   // look up this fetch block (F0)
    input  xlen_t                      rd_pc_i,   // fetch address (F0)
    output logic        [BtbBanks-1:0] hit_o,     // entry valid and tag equal, per bank (F1)
    output parcel_idx_t [BtbBanks-1:0] off_o,     // parcel of the branch (F1)
    output cf_kind_e    [BtbBanks-1:0] kind_o,    // kind of the branch (F1)
    output xlen_t       [BtbBanks-1:0] target_o,  // target (F1)
    // ---- Training ------------------------------------------------------------------------------
    input  bp_update_t                 upd_i      // resolved branch
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumEntries = Cfg.btb_entries;
  localparam int unsigned BankEntries = NumEntries / BtbBanks;
  localparam int unsigned IdxWidth = $clog2(BankEntries);
  localparam int unsigned TagWidth = 16;
  localparam int unsigned IdxLsb = $clog2(FetchBlockBytes);
  localparam int unsigned TagLsb = IdxLsb + IdxWidth;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    parcel_idx_t               off;
    cf_kind_e                  kind;
    logic [BtbTargetWidth-1:0] target;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // Field extraction from an address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t pc_idx(xlen_t pc);
    return pc[IdxLsb+:IdxWidth];
  endfunction

  function automatic tag_t pc_tag(xlen_t pc);
    return pc[TagLsb+:TagWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Reset sweep and write port
  // ---------------------------------------------------------------------------------------------
  logic   init_q;
  idx_t   init_idx_q;
  logic   wr;
  logic   wr_bank;
  entry_t wr_entry;
  tag_t   f1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : init_reg
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + 1'b1;
      init_q     <= (init_idx_q != idx_t'(BankEntries - 1));
    end
  end

  assign wr = upd_i.valid && upd_i.mispredict && upd_i.taken && (upd_i.cf_kind != CfNone) &&
              (upd_i.cf_kind != CfReturn);
  assign wr_bank = btb_bank(upd_i.pc[IdxLsb-1:1]);

  always_comb begin : wr_entry_build
    wr_entry        = '0;
    wr_entry.valid  = 1'b1;
    wr_entry.tag    = pc_tag(upd_i.pc);
    wr_entry.off    = upd_i.pc[IdxLsb-1:1];
    wr_entry.kind   = upd_i.cf_kind;
    wr_entry.target = upd_i.target[BtbTargetWidth-1:0];
  end

  always_ff @(posedge clk_i) begin : f1_data_reg
    if (rd_en_i) begin
      f1_tag_q <= pc_tag(rd_pc_i);
    end
  end

  for (genvar b = 0; b < BtbBanks; b++) begin : gen_bank
    logic   bank_wr;
    logic   ram_req;
    logic   ram_we;
    idx_t   ram_addr;
    entry_t ram_wdata;
    entry_t rd_entry;
    logic   f1_read_q;  // the bank was read for the block in F1

    assign bank_wr   = wr && (wr_bank == 1'(b));
    assign ram_req   = init_q || bank_wr || rd_en_i;
    assign ram_we    = init_q || bank_wr;
    assign ram_addr  = init_q ? init_idx_q : (bank_wr ? pc_idx(upd_i.pc) : pc_idx(rd_pc_i));
    assign ram_wdata = init_q ? '0 : wr_entry;

    elm_ram_1p #(
        .NumWords (BankEntries),
        .DataWidth(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(rd_entry)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin : f1_ctrl_reg
      if (!rst_ni) begin
        f1_read_q <= 1'b0;
      end else if (rd_en_i) begin
        f1_read_q <= !ram_we;
      end
    end

    assign hit_o[b]    = f1_read_q && rd_entry.valid && (rd_entry.tag == f1_tag_q);
    assign off_o[b]    = rd_entry.off;
    assign kind_o[b]   = rd_entry.kind;
    assign target_o[b] = btb_sext(rd_entry.target);
  end

  // Address bits outside index and tag, and training fields the BTB does not use.
  logic unused_bits;
  assign unused_bits = ^{upd_i.pc[0], upd_i.target[XLen-1:BtbTargetWidth], upd_i.ghist};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(NumEntries) || NumEntries < 4) begin : gen_chk_entries
    $fatal(1, "Cfg.btb_entries must be a power of two, at least 4");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(hit_o))
  else $error("elm_fe_btb: unknown hit");
`endif

endmodule
