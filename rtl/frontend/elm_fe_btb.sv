// elm_fe_btb: branch target buffer, Cfg.btb_entries entries in BtbWays ways.
//
// Function: a set per aligned fetch window (index above the window offset); an entry holds
//   valid, a partial tag, the parcel offset of the branch in its window, kind, a 16-bit flag and
//   a 39-bit target (sign-extended on read). A window reads every way of its set in F0; F1 sees
//   per way hit, offset, kind, size and target. Each way is two one-port RAM banks (even and
//   odd sets). Training (a mispredicted taken branch) reads its set's row of the location table
//   (one-port RAM: per way written-since-reset, offset, conditional) in TL, chooses the way in
//   TW (same offset, else a way not written, else a conditional's way from the round-robin way
//   on, else the round-robin way), writes the row back and enters a two-entry write buffer;
//   TW waits while the buffer is full, updates meanwhile wait in a 2-entry queue (dropped when
//   full). The oldest buffered write enters its bank in a cycle in which the lookup reads the
//   other bank (or none), so training never takes the port from a lookup; a lookup whose set
//   and way match a buffered write sees that entry (chosen in F0, registered). After reset the
//   ways and the location table are swept invalid; lookups miss and training is dropped.
// Latency: the F1 outputs are valid in the cycle after rd_en_i. Training: a buffered entry is
//   seen by lookups from the cycle after TW; TL is the update's cycle when the queue is empty.
module elm_fe_btb
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                     clk_i,     // core clock
    input  logic                     rst_ni,    // asynchronous reset, active low
    // ---- Lookup --------------------------------------------------------------------------------
    input  logic                     rd_en_i,   // look up this window (F0)
    input  xlen_t                    rd_pc_i,   // fetch address (F0)
    output logic       [BtbWays-1:0] hit_o,     // entry valid and tag equal, per way (F1)
    output wparcel_t   [BtbWays-1:0] off_o,     // parcel of the branch (F1)
    output cf_kind_e   [BtbWays-1:0] kind_o,    // kind of the branch (F1)
    output logic       [BtbWays-1:0] rvc_o,     // the branch is a 16-bit instruction (F1)
    output xlen_t      [BtbWays-1:0] target_o,  // target (F1)
    // ---- Training ------------------------------------------------------------------------------
    input  bp_update_t               upd_i,     // resolved branch
    input  logic                     upd_rvc_i  // it is a 16-bit instruction
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumEntries = Cfg.btb_entries;
  localparam int unsigned NumSets = NumEntries / BtbWays;
  localparam int unsigned IdxWidth = $clog2(NumSets);
  localparam int unsigned TagWidth = 15;
  localparam int unsigned IdxLsb = $clog2(Cfg.fetch_bytes);  // window offset bits
  localparam int unsigned OffWidth = IdxLsb - 1;  // parcel offset bits used
  localparam int unsigned TagLsb = IdxLsb + IdxWidth;
  localparam int unsigned WayWidth = $clog2(BtbWays);
  localparam int unsigned WbDepth = 2;  // write buffer entries
  localparam int unsigned TrainQueueDepth = 2;  // training updates waiting for the table
  localparam int unsigned NumBanks = 2;  // banks per way, by the set's lowest bit

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [IdxWidth-2:0] bidx_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [WayWidth-1:0] way_t;

  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    wparcel_t                  off;
    cf_kind_e                  kind;
    logic                      rvc;
    logic [BtbTargetWidth-1:0] target;
  } entry_t;

  typedef struct packed {
    logic   valid;
    idx_t   idx;
    way_t   way;
    entry_t entry;
  } wb_t;

  // Training update: its set and the entry to write.
  typedef struct packed {
    idx_t   idx;
    entry_t entry;
  } train_t;

  // Location table field of one way: what the training way choice needs.
  typedef struct packed {
    logic     valid;  // the way was written since reset
    wparcel_t off;    // parcel offset of the branch it holds
    logic     cond;   // it holds a conditional branch
  } loc_t;

  typedef loc_t [BtbWays-1:0] loc_row_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam int unsigned LocRowWidth = $bits(loc_row_t);

  // Field extraction from an address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t pc_idx(xlen_t pc);
    return pc[IdxLsb+:IdxWidth];
  endfunction

  function automatic tag_t pc_tag(xlen_t pc);
    return pc[TagLsb+:TagWidth];
  endfunction

  function automatic wparcel_t pc_off(xlen_t pc);
    return wparcel_t'(pc[IdxLsb-1:1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------------------------
  logic init_q;
  idx_t init_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : init_reg
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + 1'b1;
      init_q     <= (init_idx_q != idx_t'(NumSets - 1));
    end
  end

  // Write buffer (below): slot 0 is the oldest.
  wb_t [WbDepth-1:0] wb_q;
  wb_t [WbDepth-1:0] wb_d;
  wb_t wb_new;
  logic wb_drain;

  // ---------------------------------------------------------------------------------------------
  // Training: queue and location table read
  // ---------------------------------------------------------------------------------------------
  // A training write reads its set's row of the location table (one-port RAM) in one cycle
  // (TL) and, in the next (TW), chooses the way from it, enters the write buffer and writes
  // the row back. A table read is not issued in a TW cycle, so a later update of the same set
  // reads the row after the earlier one's write: no forwarding is needed. An update arriving
  // while the table is busy waits in a 2-entry queue (dropped when full).
  logic upd_wr;  // a resolved branch is to be written
  train_t upd_new;  // its set and entry
  logic q_ready;
  logic q_valid;
  logic q_push;
  logic q_pop;
  train_t q_head;
  logic lt_rd;  // TL: read the location row of lt_src
  train_t lt_src;
  logic tw_q;  // TW: the row of cur_q is on the table output
  logic tw_d;
  train_t cur_q;  // update whose row was read
  logic wb_push;  // TW: the update enters the write buffer and its row is written back
  logic [$clog2(TrainQueueDepth+1)-1:0] unused_q_count;

  assign upd_wr = upd_i.valid && upd_i.mispredict && upd_i.taken &&
                  (upd_i.cf_kind != CfNone) && !init_q;

  always_comb begin : upd_entry
    upd_new              = '0;
    upd_new.idx          = pc_idx(upd_i.pc);
    upd_new.entry.valid  = 1'b1;
    upd_new.entry.tag    = pc_tag(upd_i.pc);
    upd_new.entry.off    = pc_off(upd_i.pc);
    upd_new.entry.kind   = upd_i.cf_kind;
    upd_new.entry.rvc    = upd_rvc_i;
    upd_new.entry.target = upd_i.target[BtbTargetWidth-1:0];
  end

  // The queue head goes first; an update arriving with the queue empty and the table free is
  // read at once, as it arrives.
  assign lt_rd  = !init_q && !tw_q && (q_valid || upd_wr);
  assign lt_src = q_valid ? q_head : upd_new;
  assign q_pop  = lt_rd && q_valid;
  assign q_push = upd_wr && q_ready && !(lt_rd && !q_valid);

  elm_fifo #(
      .T    (train_t),
      .Depth(TrainQueueDepth)
  ) u_train_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(q_push),
      .push_ready_o(q_ready),
      .push_data_i (upd_new),
      .pop_valid_o (q_valid),
      .pop_ready_i (q_pop),
      .pop_data_o  (q_head),
      .count_o     (unused_q_count)
  );

  // TW lasts until the write buffer has room (its younger slot empty; not waiting for a drain
  // of the same cycle keeps the fetch address out of the table's write enable).
  assign wb_push = tw_q && !wb_q[WbDepth-1].valid;
  assign tw_d    = lt_rd || (tw_q && !wb_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin : train_ctrl_reg
    if (!rst_ni) begin
      tw_q <= 1'b0;
    end else begin
      tw_q <= tw_d;
    end
  end

  always_ff @(posedge clk_i) begin : train_data_reg
    if (lt_rd) begin
      cur_q <= lt_src;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training: way choice (TW, from the location row read in TL)
  // ---------------------------------------------------------------------------------------------
  loc_row_t               loc_rdata;  // row of cur_q's set (held by the RAM until its next read)
  loc_row_t               loc_wdata;  // row written back with the chosen way
  logic     [BtbWays-1:0] same;  // way holds this offset in this set
  logic     [BtbWays-1:0] empty;  // way not written in this set
  way_t                   upd_way;
  way_t                   rr_q;  // round-robin way
  way_t                   rr_d;

  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_sel
    assign same[w]  = loc_rdata[w].valid && (loc_rdata[w].off == cur_q.entry.off);
    assign empty[w] = !loc_rdata[w].valid;
  end

  always_comb begin : way_choice
    logic found;
    found   = 1'b0;
    upd_way = rr_q;
    for (int w = 0; w < BtbWays; w++) begin
      if (!found && same[w]) begin
        found   = 1'b1;
        upd_way = way_t'(w);
      end
    end
    for (int w = 0; w < BtbWays; w++) begin
      if (!found && empty[w]) begin
        found   = 1'b1;
        upd_way = way_t'(w);
      end
    end
    // Replacement: a conditional branch first (from the round-robin way on), so conditionals
    // of a window do not evict its jump, call or return.
    for (int k = 0; k < BtbWays; k++) begin
      if (!found && loc_rdata[way_t'(rr_q+way_t'(k))].cond) begin
        found   = 1'b1;
        upd_way = way_t'(rr_q + way_t'(k));
      end
    end
    rr_d = (wb_push && !(|same) && !(|empty)) ? rr_q + 1'b1 : rr_q;
  end

  always_comb begin : loc_row_next
    loc_wdata                = loc_rdata;
    loc_wdata[upd_way].valid = 1'b1;
    loc_wdata[upd_way].off   = cur_q.entry.off;
    loc_wdata[upd_way].cond  = (cur_q.entry.kind == CfCond);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rr_reg
    if (!rst_ni) begin
      rr_q <= '0;
    end else begin
      rr_q <= rr_d;
    end
  end

  // Location table: one row per set. Swept to all-invalid with the BTB after reset; a TL cycle
  // reads, a TW cycle that pushes writes (never both: TL waits while TW lasts).
  logic     loc_req;
  logic     loc_we;
  idx_t     loc_addr;
  loc_row_t loc_ram_wdata;

  assign loc_req       = init_q || lt_rd || wb_push;
  assign loc_we        = init_q || wb_push;
  assign loc_addr      = init_q ? init_idx_q : (wb_push ? cur_q.idx : lt_src.idx);
  assign loc_ram_wdata = init_q ? '0 : loc_wdata;

  elm_ram_1p #(
      .NumWords  (NumSets),
      .DataWidth (LocRowWidth),
      .ForceMacro(1'b1)
  ) u_loc_ram (
      .clk_i  (clk_i),
      .req_i  (loc_req),
      .we_i   (loc_we),
      .addr_i (loc_addr),
      .wdata_i(loc_ram_wdata),
      .rdata_o(loc_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Write buffer: slot 0 is the oldest. Drained into the RAM in a cycle without a lookup.
  // ---------------------------------------------------------------------------------------------
  idx_t rd_idx;  // set of the lookup

  assign rd_idx   = pc_idx(rd_pc_i);

  assign wb_drain = wb_q[0].valid && !(rd_en_i && rd_idx[0] == wb_q[0].idx[0]) && !init_q;

  always_comb begin : wb_entry
    wb_new       = '0;
    wb_new.valid = 1'b1;
    wb_new.idx   = cur_q.idx;
    wb_new.way   = upd_way;
    wb_new.entry = cur_q.entry;
  end

  always_comb begin : wb_next
    wb_d = wb_q;
    if (wb_drain) begin
      for (int k = 0; k < WbDepth - 1; k++) begin
        wb_d[k] = wb_q[k+1];
      end
      wb_d[WbDepth-1] = '0;
    end
    if (wb_push) begin
      if (!wb_d[0].valid) begin
        wb_d[0] = wb_new;
      end else begin
        wb_d[1] = wb_new;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : wb_reg
    if (!rst_ni) begin
      wb_q <= '0;
    end else begin
      wb_q <= wb_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ways and forwarding
  // ---------------------------------------------------------------------------------------------
  tag_t f1_tag_q;

  always_ff @(posedge clk_i) begin : f1_data_reg
    if (rd_en_i) begin
      f1_tag_q <= pc_tag(rd_pc_i);
    end
  end

  for (genvar w = 0; w < BtbWays; w++) begin : gen_way
    entry_t [NumBanks-1:0] bank_rdata;
    entry_t                ram_rdata;
    logic                  drain_here;  // the buffer's oldest write enters this way
    logic                  fwd;  // a buffered write for this set and way replaces the RAM data
    entry_t                fwd_entry;
    logic                  f1_fwd_q;
    entry_t                f1_fwd_entry_q;
    logic                  f1_read_q;  // the way was read (not swept) for the window in F1
    logic                  f1_bank_q;  // bank the window's set is in
    entry_t                rd;

    assign drain_here = wb_drain && (wb_q[0].way == way_t'(w));

    // Two banks per way by the set's lowest bit: a lookup reads one, a training write may
    // enter the other in the same cycle.
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic   rd_here;
      logic   wr_here;
      logic   ram_req;
      logic   ram_we;
      bidx_t  ram_addr;
      entry_t ram_wdata;

      assign rd_here = rd_en_i && (rd_idx[0] == 1'(b));
      assign wr_here = drain_here && (wb_q[0].idx[0] == 1'(b));
      assign ram_req = init_q || wr_here || rd_here;
      assign ram_we = init_q || wr_here;
      assign ram_addr  = init_q ? init_idx_q[IdxWidth-1:1] :
                         (wr_here ? wb_q[0].idx[IdxWidth-1:1] : rd_idx[IdxWidth-1:1]);
      assign ram_wdata = init_q ? '0 : wb_q[0].entry;

      elm_ram_1p #(
          .NumWords  (NumSets / NumBanks),
          .DataWidth (EntryWidth),
          .ForceMacro(1'b1)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(bank_rdata[b])
      );
    end

    assign ram_rdata = bank_rdata[f1_bank_q];

    // The youngest buffered write for this set and way (slot 1 is younger than slot 0).
    always_comb begin : fwd_sel
      fwd       = 1'b0;
      fwd_entry = '0;
      for (int k = 0; k < WbDepth; k++) begin
        if (wb_q[k].valid && wb_q[k].idx == rd_idx && wb_q[k].way == way_t'(w)) begin
          fwd       = 1'b1;
          fwd_entry = wb_q[k].entry;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : f1_ctrl_reg
      if (!rst_ni) begin
        f1_read_q <= 1'b0;
        f1_fwd_q  <= 1'b0;
        f1_bank_q <= 1'b0;
      end else if (rd_en_i) begin
        f1_read_q <= !init_q;
        f1_fwd_q  <= fwd;
        f1_bank_q <= rd_idx[0];
      end
    end

    always_ff @(posedge clk_i) begin : f1_fwd_reg
      if (rd_en_i && fwd) begin
        f1_fwd_entry_q <= fwd_entry;
      end
    end

    assign rd          = f1_fwd_q ? f1_fwd_entry_q : ram_rdata;
    assign hit_o[w]    = f1_read_q && rd.valid && (rd.tag == f1_tag_q);
    assign off_o[w]    = rd.off;
    assign kind_o[w]   = rd.kind;
    assign rvc_o[w]    = rd.rvc;
    assign target_o[w] = btb_sext(rd.target);
  end

  // Address bits outside index and tag, and training fields the BTB does not use.
  logic unused_bits;
  assign unused_bits = ^{upd_i.pc, upd_i.target[XLen-1:BtbTargetWidth], upd_i.ghist, upd_i.rvc,
                        upd_i.br_mask};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(NumEntries) || NumEntries < 2 * BtbWays) begin : gen_chk_entries
    $fatal(1, "Cfg.btb_entries must be a power of two, at least 2 * BtbWays");
  end
  if (OffWidth > WinParcelIdxWidth) begin : gen_chk_off
    $fatal(1, "elm_fe_btb: Cfg.fetch_bytes exceeds the widest window");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(hit_o))
  else $error("elm_fe_btb: unknown hit");
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tw_q |-> $onehot0(same))
  else $error("elm_fe_btb: one parcel offset held in two ways of a set");
  a_drain_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_drain |-> !(rd_en_i && rd_idx[0] == wb_q[0].idx[0]))
  else $error("elm_fe_btb: training write took the port of a lookup");
`endif

endmodule
