// elm_fe_btb: branch target buffer, Cfg.btb_entries entries in two banks.
//
// Function: entry = valid, partial tag, parcel offset of the branch in its 16-byte block, kind
//   and a 39-bit target (sign-extended on read). The two banks form a two-way set at index
//   pc[11:4] (Application sizes): a fetch block reads both entries and the front end matches
//   each entry's offset, so any two branches of a block can both be predicted. Read in F0, tag
//   compare in F1. Written from branch resolution when a taken branch mispredicted (not for
//   returns, which the return stack predicts) into the bank chosen from a flop table of the
//   offsets held per index (see the training section), in the cycle of the update; the write
//   takes that bank's one RAM port, so the block fetched in that cycle sees no hit from it.
//   After reset every entry is swept invalid (Cfg.btb_entries / 2 cycles); lookups miss and
//   training is dropped meanwhile.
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
  // Reset sweep
  // ---------------------------------------------------------------------------------------------
  logic init_q;
  idx_t init_idx_q;
  tag_t f1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : init_reg
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + 1'b1;
      init_q     <= (init_idx_q != idx_t'(BankEntries - 1));
    end
  end

  always_ff @(posedge clk_i) begin : f1_data_reg
    if (rd_en_i) begin
      f1_tag_q <= pc_tag(rd_pc_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training write and bank choice
  // ---------------------------------------------------------------------------------------------
  // The two banks form a two-way set per index; the parcel offset is part of each entry and
  // fetch matches it. A flop table beside the RAMs holds, per index and bank, whether the entry
  // has been written since reset and its parcel offset, so the bank is chosen in the cycle of
  // the update without reading the RAMs: the bank holding the same offset at this index (the
  // same branch, or the branch at that parcel of an aliasing block), else a bank not yet
  // written, else the round-robin bank. One parcel offset is therefore in at most one bank, and
  // two branches of one block, at any parcels, are both kept until a branch at a third parcel
  // offset of the same index (this block or an aliasing one) is written.
  logic wr;  // a resolved branch is written
  idx_t wr_idx;
  parcel_idx_t wr_off;
  entry_t wr_entry;
  logic [BtbBanks-1:0] same;  // bank holds this parcel offset at this index
  logic [BtbBanks-1:0] empty;  // bank not written at this index
  logic wr_bank;  // bank written
  logic rr_q;  // round-robin bank when both hold other offsets
  logic rr_d;
  logic [BankEntries-1:0][BtbBanks-1:0] loc_valid_q;  // entry written since reset
  logic [BankEntries-1:0][BtbBanks-1:0] loc_valid_d;
  parcel_idx_t [BankEntries-1:0][BtbBanks-1:0] loc_off_q;  // its parcel offset
  entry_t [BtbBanks-1:0] rd_entry;  // RAM read data, per bank

  assign wr = upd_i.valid && upd_i.mispredict && upd_i.taken && (upd_i.cf_kind != CfNone) &&
              (upd_i.cf_kind != CfReturn) && !init_q;
  assign wr_idx = pc_idx(upd_i.pc);
  assign wr_off = upd_i.pc[IdxLsb-1:1];

  always_comb begin : wr_entry_build
    wr_entry        = '0;
    wr_entry.valid  = 1'b1;
    wr_entry.tag    = pc_tag(upd_i.pc);
    wr_entry.off    = wr_off;
    wr_entry.kind   = upd_i.cf_kind;
    wr_entry.target = upd_i.target[BtbTargetWidth-1:0];
  end

  for (genvar b = 0; b < BtbBanks; b++) begin : gen_way_sel
    assign same[b]  = loc_valid_q[wr_idx][b] && (loc_off_q[wr_idx][b] == wr_off);
    assign empty[b] = !loc_valid_q[wr_idx][b];
  end

  always_comb begin : bank_sel
    rr_d = rr_q;
    if (same[0]) begin
      wr_bank = 1'b0;
    end else if (same[1]) begin
      wr_bank = 1'b1;
    end else if (empty[0]) begin
      wr_bank = 1'b0;
    end else if (empty[1]) begin
      wr_bank = 1'b1;
    end else begin
      wr_bank = rr_q;
      rr_d    = wr ? !rr_q : rr_q;
    end
  end

  always_comb begin : loc_next
    loc_valid_d = loc_valid_q;
    if (wr) begin
      loc_valid_d[wr_idx][wr_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : loc_ctrl_reg
    if (!rst_ni) begin
      loc_valid_q <= '0;
      rr_q        <= 1'b0;
    end else begin
      loc_valid_q <= loc_valid_d;
      rr_q        <= rr_d;
    end
  end

  always_ff @(posedge clk_i) begin : loc_data_reg
    if (wr) begin
      loc_off_q[wr_idx][wr_bank] <= wr_off;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < BtbBanks; b++) begin : gen_bank
    logic   bank_wr;
    logic   ram_req;
    logic   ram_we;
    idx_t   ram_addr;
    entry_t ram_wdata;
    logic   f1_read_q;  // the bank was read for the block in F1

    assign bank_wr   = wr && (wr_bank == 1'(b));
    assign ram_req   = init_q || bank_wr || rd_en_i;
    assign ram_we    = init_q || bank_wr;
    assign ram_addr  = init_q ? init_idx_q : (bank_wr ? wr_idx : pc_idx(rd_pc_i));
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
        .rdata_o(rd_entry[b])
    );

    // A write takes the port: the fetch block sees no hit from the bank.
    always_ff @(posedge clk_i or negedge rst_ni) begin : f1_ctrl_reg
      if (!rst_ni) begin
        f1_read_q <= 1'b0;
      end else if (rd_en_i) begin
        f1_read_q <= !ram_we;
      end
    end

    assign hit_o[b]    = f1_read_q && rd_entry[b].valid && (rd_entry[b].tag == f1_tag_q);
    assign off_o[b]    = rd_entry[b].off;
    assign kind_o[b]   = rd_entry[b].kind;
    assign target_o[b] = btb_sext(rd_entry[b].target);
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
  if (BtbBanks != 2) begin : gen_chk_banks
    $fatal(1, "elm_fe_btb chooses between exactly two banks");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(hit_o))
  else $error("elm_fe_btb: unknown hit");
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr |-> !(&same))
  else $error("elm_fe_btb: one parcel offset held in both banks of an index");
  a_hit_one_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (&hit_o) |-> (off_o[0] != off_o[1]))
  else $error("elm_fe_btb: both banks hit with the same parcel offset");
`endif

endmodule
