// elm_fe_gshare: gshare direction predictor, Cfg.gshare_entries two-bit counters.
//
// Function: the counter index is pc[G:1] ^ ghist (G = log2 of the entries); its upper bits pick a
//   row of the counters of one fetch window (Cfg.fetch_bytes / 2), the lowest row bit picks one of
//   two one-port banks. Fetch reads one row per cycle. Training (bp_update_i, conditional branches)
//   enters a 4-entry queue (an update arriving with the queue full is dropped) and is a
//   read-modify-write done in the bank fetch does not use in that cycle, one update at a time:
//   fetch never waits. After reset both banks are swept to weakly not-taken; reads return that
//   value meanwhile.
// Latency: row_o is valid in the cycle after rd_en_i (F1) and holds until the next read.
module elm_fe_gshare
  import elm_pkg::*;
  import elm_fe_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                       clk_i,       // core clock
    input  logic                       rst_ni,      // asynchronous reset, active low
    // ---- Fetch read (F0) -----------------------------------------------------------------------
    input  logic                       rd_en_i,     // read the row of this block
    input  xlen_t                      rd_pc_i,     // fetch address
    input  ghist_t                     rd_ghist_i,  // history for the index
    output logic       [GsRowBits-1:0] row_o,       // counters of the window (F1), low bits
    // ---- Training ------------------------------------------------------------------------------
    input  bp_update_t                 upd_i        // resolved branch
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned GhistWidth = elm_cfg_pkg::ghist_width(Cfg);
  localparam int unsigned ColWidth = $clog2(Cfg.fetch_bytes) - 1;  // parcel in a window
  localparam int unsigned RowBits = 2 * (2 ** ColWidth);  // counters of one row
  localparam int unsigned RowIdxWidth = GhistWidth - ColWidth;
  localparam int unsigned BankRows = 2 ** (RowIdxWidth - 1);
  localparam int unsigned BankAddrWidth = RowIdxWidth - 1;
  localparam int unsigned UpdQueueDepth = 4;
  localparam logic [RowBits-1:0] InitRow = {(2 ** ColWidth) {2'b01}};  // weakly not taken

  typedef logic [RowIdxWidth-1:0] row_idx_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  typedef struct packed {
    row_idx_t            row;
    logic [ColWidth-1:0] col;
    logic                taken;
  } upd_t;

  typedef enum logic [1:0] {
    UpdIdle  = 2'd0,  // nothing read
    UpdRead  = 2'd1,  // row read last cycle, data on the bank output
    UpdWrite = 2'd2   // new row waiting for a free bank
  } upd_state_e;

  // Index of a counter: {row, col}. Uses pc[G:1] only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GhistWidth-1:0] gs_index(xlen_t pc, ghist_t h);
    return pc[GhistWidth:1] ^ h[GhistWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------------------------
  logic       init_q;  // sweep running
  bank_addr_t init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : init_reg
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      init_q      <= (init_addr_q != bank_addr_t'(BankRows - 1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fetch read
  // ---------------------------------------------------------------------------------------------
  logic     [GhistWidth-1:0]              rd_idx;
  row_idx_t                               rd_row;
  logic                                   rd_bank;
  logic                                   f1_bank_q;
  logic                                   f1_init_q;
  logic     [           1:0][RowBits-1:0] bank_rdata;

  assign rd_idx  = gs_index(rd_pc_i, rd_ghist_i);
  assign rd_row  = rd_idx[GhistWidth-1:ColWidth];
  assign rd_bank = rd_row[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin : f1_reg
    if (!rst_ni) begin
      f1_bank_q <= 1'b0;
      f1_init_q <= 1'b1;
    end else if (rd_en_i) begin
      f1_bank_q <= rd_bank;
      f1_init_q <= init_q;
    end
  end

  assign row_o = GsRowBits'(f1_init_q ? InitRow : bank_rdata[f1_bank_q]);

  // ---------------------------------------------------------------------------------------------
  // Training: queue and read-modify-write engine
  // ---------------------------------------------------------------------------------------------
  logic q_ready;
  logic [$clog2(UpdQueueDepth+1)-1:0] unused_q_count;
  upd_t q_in;
  upd_t q_head;
  logic q_valid;
  logic q_pop;
  logic q_push;
  logic [GhistWidth-1:0] upd_idx;
  upd_state_e st_q;
  upd_state_e st_d;
  upd_t cur_q;  // update in the engine
  logic [RowBits-1:0] new_row_q;
  logic [RowBits-1:0] new_row_d;
  logic cur_bank;
  logic bank_free;  // the engine's bank is not read by fetch this cycle
  logic [RowBits-1:0] mod_row;

  assign upd_idx    = gs_index(upd_i.pc, upd_i.ghist);
  assign q_in.row   = upd_idx[GhistWidth-1:ColWidth];
  assign q_in.col   = upd_idx[ColWidth-1:0];
  assign q_in.taken = upd_i.taken;
  assign q_push     = upd_i.valid && (upd_i.cf_kind == CfCond) && q_ready;  // full: dropped

  elm_fifo #(
      .T    (upd_t),
      .Depth(UpdQueueDepth)
  ) u_upd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(q_push),
      .push_ready_o(q_ready),
      .push_data_i (q_in),
      .pop_valid_o (q_valid),
      .pop_ready_i (q_pop),
      .pop_data_o  (q_head),
      .count_o     (unused_q_count)
  );

  // Saturating update of one counter in the row read from the engine's bank.
  always_comb begin : modify
    logic [1:0] ctr;
    mod_row = bank_rdata[cur_q.row[0]];
    ctr     = mod_row[2*cur_q.col+:2];
    if (cur_q.taken && ctr != 2'b11) begin
      ctr = ctr + 2'b01;
    end else if (!cur_q.taken && ctr != 2'b00) begin
      ctr = ctr - 2'b01;
    end
    mod_row[2*cur_q.col+:2] = ctr;
  end

  logic q_bank_free;

  assign cur_bank    = cur_q.row[0];
  assign bank_free   = !(rd_en_i && rd_bank == cur_bank) && !init_q;
  assign q_bank_free = !(rd_en_i && rd_bank == q_head.row[0]) && !init_q;

  // Engine: UpdIdle reads the head row when its bank is free; UpdRead modifies and writes at
  // once if the bank is free, else parks the row; UpdWrite retries the write.
  logic eng_rd;
  logic eng_wr;

  always_comb begin : engine
    st_d      = st_q;
    new_row_d = new_row_q;
    q_pop     = 1'b0;
    eng_rd    = 1'b0;
    eng_wr    = 1'b0;
    unique case (st_q)
      UpdIdle: begin
        if (q_valid && q_bank_free) begin
          q_pop  = 1'b1;
          eng_rd = 1'b1;
          st_d   = UpdRead;
        end
      end
      UpdRead: begin
        new_row_d = mod_row;
        if (bank_free) begin
          eng_wr = 1'b1;
          st_d   = UpdIdle;
        end else begin
          st_d = UpdWrite;
        end
      end
      UpdWrite: begin
        if (bank_free) begin
          eng_wr = 1'b1;
          st_d   = UpdIdle;
        end
      end
      default: st_d = UpdIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : engine_reg
    if (!rst_ni) begin
      st_q <= UpdIdle;
    end else begin
      st_q <= st_d;
    end
  end

  always_ff @(posedge clk_i) begin : engine_data_reg
    if (q_pop) begin
      cur_q <= q_head;
    end
    new_row_q <= new_row_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  logic [RowBits-1:0] wr_row;

  assign wr_row = (st_q == UpdRead) ? mod_row : new_row_q;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic       req;
    logic       we;
    bank_addr_t addr;

    always_comb begin : ctrl
      req  = 1'b0;
      we   = 1'b0;
      addr = rd_row[RowIdxWidth-1:1];
      if (init_q) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = init_addr_q;
      end else if (rd_en_i && rd_bank == 1'(b)) begin
        req = 1'b1;
      end else if (eng_wr && cur_bank == 1'(b)) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = cur_q.row[RowIdxWidth-1:1];
      end else if (eng_rd && q_head.row[0] == 1'(b)) begin
        req  = 1'b1;
        addr = q_head.row[RowIdxWidth-1:1];
      end
    end

    elm_ram_1p #(
        .NumWords  (BankRows),
        .DataWidth (RowBits),
        .ForceMacro(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(init_q ? InitRow : wr_row),
        .rdata_o(bank_rdata[b])
    );
  end

  // Fields of the update not used for training the counters.
  logic unused_upd;
  assign unused_upd = ^{upd_i.target, upd_i.mispredict, upd_i.rvc, upd_i.br_mask,
                        rd_idx[ColWidth-1:0]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (GhistWidth > MaxGhistWidth || GhistWidth < ColWidth + 2) begin : gen_chk_size
    $fatal(1, "Cfg.gshare_entries must be between 32 and 2**MaxGhistWidth");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_no_bank_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (eng_wr || eng_rd) |-> !(rd_en_i && rd_bank == (eng_wr ? cur_bank : q_head.row[0])))
  else $error("elm_fe_gshare: training access in the bank fetch reads");
`endif

endmodule
