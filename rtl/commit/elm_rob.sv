// elm_rob: reorder buffer storage, pointers and completion state.
//
// Function: Cfg.rob_entries entries in a circular buffer, banked by dispatch slot (entry e in
//   bank e mod DecodeWidth). Dispatch writes up to DecodeWidth entries at the tail; every
//   completion port marks its entry done; a mispredict moves the tail to the branch + 1; the
//   commit logic retires retire_cnt_i entries at the head or empties the buffer with flush_i.
//   The oldest exception raised in execution is kept in one record (cause and tval). A
//   completion with an exception is registered first and enters the entry status and the
//   record's age select in the next cycle, from flops; the record is cleared when its entry
//   retires, is killed by a mispredict, or on flush_i.
// Latency: slot_o shows the head entries from registers and the payload banks (read one cycle
//   ahead with the next head). trace_data_o carries the trace data of the slots of the previous
//   cycle. tail_o, free_o, head_valid_o and head_idx_o are registers; head_*_next_o are their
//   next values, combinational from retire_cnt_i, dispatch and flush_i.
// Handshakes: none; dispatch is accepted unconditionally (rename checks free_o).
module elm_rob
  import elm_pkg::*;
  import elm_commit_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // reset, active low, async
    // ---- Dispatch -------------------------------------------------------------------------------
    input logic [Cfg.decode_width-1:0] dis_valid_i,  // slot valid (contiguous)
    input uop_t [Cfg.decode_width-1:0] dis_uops_i,  // renamed micro-ops
    output rob_idx_t tail_o,  // entry of dispatch slot 0
    output logic [RobIdxWidth:0] free_o,  // free entries (registered)
    // ---- Completion and branch resolution -------------------------------------------------------
    input complete_t [Cfg.num_alus-1:0] int_cpl_i,  // ALU, branch, mul, div, CSR
    input complete_t [Cfg.num_agus-1:0] mem_cpl_i,  // address pipes
    input fpu_result_t [1:0] fpu_res_i,  // FPU result ports
    input br_update_t br_update_i,  // branch resolution
    // ---- Retirement -----------------------------------------------------------------------------
    input logic [$clog2(Cfg.retire_width+1)-1:0] retire_cnt_i,  // entries retired this cycle
    input logic flush_i,  // empty at the end of cycle
    input logic hold_i,  // flush cycle: ignore inputs
    output logic head_valid_o,  // not empty
    output rob_idx_t head_idx_o,  // oldest entry
    output logic head_valid_next_o,  // not empty in the next cycle
    output rob_idx_t head_idx_next_o,  // oldest entry in the next cycle
    output rob_slot_t [Cfg.retire_width-1:0] slot_o,  // entries head .. head+W-1
    output bp_meta_t head_bp_meta_o,  // predictor state before the head (slot 0)
    output rob_exc_t exc_o,  // oldest execution exception
    output rob_trace_data_t [Cfg.retire_width-1:0] trace_data_o,  // data of last cycle's slots
    output logic [Cfg.retire_width-1:0] trace_mem_o  // ... from an address pipe
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumEntries = Cfg.rob_entries;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned RetireWidth = Cfg.retire_width;
  localparam int unsigned NumAlus = Cfg.num_alus;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumFpuPorts = 2;
  localparam int unsigned NumPorts = NumAlus + NumAgus + NumFpuPorts;  // completion ports
  localparam int unsigned FirstMemPort = NumAlus;
  localparam int unsigned FirstFpuPort = NumAlus + NumAgus;
  localparam int unsigned NumCand = NumPorts + 1;  // exception candidates: ports and record
  localparam int unsigned IdxWidth = elm_cfg_pkg::idx_width(NumEntries);
  localparam int unsigned NumBanks = DecodeWidth;
  localparam int unsigned BankWidth = elm_cfg_pkg::idx_width(NumBanks);
  localparam int unsigned NumRows = NumEntries / NumBanks;
  localparam int unsigned RowWidth = IdxWidth - BankWidth;
  localparam int unsigned PortWidth = elm_cfg_pkg::idx_width(NumPorts);
  localparam int unsigned PayloadWidth = $bits(rob_payload_t);
  localparam int unsigned BpMetaWidth = $bits(bp_meta_t);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [IdxWidth:0] count_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [PortWidth-1:0] port_t;

  // ---------------------------------------------------------------------------------------------
  // Index arithmetic modulo NumEntries (no divider: add, compare, subtract)
  // ---------------------------------------------------------------------------------------------
  function automatic idx_t wrap_add(idx_t idx, count_t n);
    count_t sum;
    sum = count_t'(idx) + n;
    if (sum >= count_t'(NumEntries)) begin
      sum = sum - count_t'(NumEntries);
    end
    return idx_t'(sum);
  endfunction

  // Distance from the head: 0 for the oldest entry.
  function automatic idx_t age_of(idx_t idx, idx_t head);
    count_t diff;
    diff = count_t'(idx) - count_t'(head);
    if (idx < head) begin
      diff = diff + count_t'(NumEntries);
    end
    return idx_t'(diff);
  endfunction

  // The index functions below each read one bit field of their argument.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bank_t bank_of(idx_t idx);
    return idx[BankWidth-1:0];
  endfunction

  function automatic row_t row_of(idx_t idx);
    return idx[IdxWidth-1:BankWidth];
  endfunction

  // Row of bank b among the NumBanks consecutive entries starting at idx.
  function automatic row_t bank_row(idx_t idx, bank_t b);
    row_t row;
    row = row_of(idx);
    if (b < bank_of(idx)) begin
      row = (row == row_t'(NumRows - 1)) ? '0 : row + row_t'(1);
    end
    return row;
  endfunction

  function automatic rob_payload_t payload_of(uop_t uop);
    rob_payload_t p;
    p.pc         = uop.pc;
    p.insn       = uop.insn;
    p.is_rvc     = uop.is_rvc;
    p.rd_type    = uop.rd_type;
    p.rd         = uop.rd;
    p.pdst       = uop.pdst;
    p.stale_pdst = uop.stale_pdst;
    p.sys_op     = uop.sys_op;
    p.is_csr     = (uop.fu == FuCsr);
    p.is_load    = uses_lq(uop.fu, uop.amo_op);
    p.is_store   = uses_sq(uop.fu, uop.amo_op);
    p.is_mem     = (uop.iq == IqMem);
    p.at_head    = uop.at_head;
    p.mem_size   = uop.mem_size;
    p.dec_exc    = uop.exc_valid;
    p.dec_cause  = uop.exc_cause;
    p.dec_exc_hi = uop.exc_hi;
    return p;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // Pointers and status registers
  // ---------------------------------------------------------------------------------------------
  idx_t head_q;
  idx_t head_d;
  idx_t tail_q;
  idx_t tail_d;
  count_t count_q;
  count_t count_d;
  count_t free_q;
  count_t free_d;

  logic [NumEntries-1:0] done_q;
  logic [NumEntries-1:0] done_d;
  logic [NumEntries-1:0] cexc_q;  // exception from execution
  logic [NumEntries-1:0] cexc_d;
  logic [NumEntries-1:0] refetch_q;
  logic [NumEntries-1:0] refetch_d;
  logic [NumEntries-1:0] devld_q;  // completed as a device load
  logic [NumEntries-1:0] devld_d;
  fflags_t fflags_q[NumEntries];
  fflags_t fflags_d[NumEntries];
  port_t port_q[NumEntries];  // completion port (selects the trace RAM)
  port_t port_d[NumEntries];

  rob_exc_t exc_q;
  rob_exc_t exc_d;

  // ---------------------------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------------------------
  logic br_kill;  // mispredict this cycle
  logic dis_en;  // dispatch is taken this cycle
  idx_t [DecodeWidth-1:0] dis_idx;  // entry of each slot
  count_t dis_cnt;  // valid slots

  // The checkpoint and LQ/SQ fields of a branch update concern other units.
  logic unused_br_update;
  assign unused_br_update = ^{br_update_i.br_tag, br_update_i.lq_idx, br_update_i.sq_idx,
                              br_update_i.rob_idx};

  assign br_kill = br_update_i.valid && br_update_i.mispredict && !hold_i;
  assign dis_en = !hold_i && !br_kill;

  always_comb begin : dispatch_index
    dis_cnt = '0;
    for (int k = 0; k < DecodeWidth; k++) begin
      dis_idx[k] = wrap_add(tail_q, count_t'(k));
      dis_cnt    = dis_cnt + count_t'(dis_valid_i[k]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion ports, gathered
  // ---------------------------------------------------------------------------------------------
  logic       [NumPorts-1:0] cpl_valid;
  idx_t       [NumPorts-1:0] cpl_idx;
  logic       [NumPorts-1:0] cpl_exc;
  exc_cause_e [NumPorts-1:0] cpl_cause;
  xlen_t      [NumPorts-1:0] cpl_tval;
  logic       [NumPorts-1:0] cpl_refetch;
  logic       [NumPorts-1:0] cpl_devld;
  fflags_t    [NumPorts-1:0] cpl_fflags;
  xlen_t      [NumPorts-1:0] cpl_wdata;

  always_comb begin : gather_cpl
    for (int p = 0; p < NumAlus; p++) begin
      cpl_valid[p]   = int_cpl_i[p].valid && !hold_i;
      cpl_idx[p]     = idx_t'(int_cpl_i[p].rob_idx);
      cpl_exc[p]     = int_cpl_i[p].exc_valid;
      cpl_cause[p]   = int_cpl_i[p].exc_cause;
      cpl_tval[p]    = int_cpl_i[p].tval;
      cpl_refetch[p] = int_cpl_i[p].refetch;
      cpl_devld[p]   = int_cpl_i[p].dev_ld;
      cpl_fflags[p]  = int_cpl_i[p].fflags;
      cpl_wdata[p]   = int_cpl_i[p].wdata;
    end
    for (int p = 0; p < NumAgus; p++) begin
      cpl_valid[FirstMemPort+p]   = mem_cpl_i[p].valid && !hold_i;
      cpl_idx[FirstMemPort+p]     = idx_t'(mem_cpl_i[p].rob_idx);
      cpl_exc[FirstMemPort+p]     = mem_cpl_i[p].exc_valid;
      cpl_cause[FirstMemPort+p]   = mem_cpl_i[p].exc_cause;
      cpl_tval[FirstMemPort+p]    = mem_cpl_i[p].tval;
      cpl_refetch[FirstMemPort+p] = mem_cpl_i[p].refetch;
      cpl_devld[FirstMemPort+p]   = mem_cpl_i[p].dev_ld;
      cpl_fflags[FirstMemPort+p]  = mem_cpl_i[p].fflags;
      cpl_wdata[FirstMemPort+p]   = mem_cpl_i[p].wdata;
    end
    for (int p = 0; p < NumFpuPorts; p++) begin
      cpl_valid[FirstFpuPort+p]   = fpu_res_i[p].valid && !hold_i;
      cpl_idx[FirstFpuPort+p]     = idx_t'(fpu_res_i[p].rob_idx);
      cpl_exc[FirstFpuPort+p]     = fpu_res_i[p].illegal;
      cpl_cause[FirstFpuPort+p]   = ExcIllegalInsn;
      cpl_tval[FirstFpuPort+p]    = '0;  // the head substitutes the instruction bits
      cpl_refetch[FirstFpuPort+p] = 1'b0;
      cpl_devld[FirstFpuPort+p]   = 1'b0;
      cpl_fflags[FirstFpuPort+p]  = fpu_res_i[p].fflags;
      cpl_wdata[FirstFpuPort+p]   = fpu_res_i[p].data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Excepting completions, registered: they reach the status and the exception record one
  // cycle later, so that the record's age select starts from flops. Such an entry shows done
  // only together with its record, so the head never sees it done before the record has it.
  // A registered completion whose entry was killed meanwhile (mispredict, flush) is dropped.
  // ---------------------------------------------------------------------------------------------
  logic       [NumPorts-1:0] xcpl_vld_q;
  idx_t       [NumPorts-1:0] xcpl_idx_q;
  exc_cause_e [NumPorts-1:0] xcpl_cause_q;
  xlen_t      [NumPorts-1:0] xcpl_tval_q;
  logic       [NumPorts-1:0] xcpl_refetch_q;
  logic       [NumPorts-1:0] xcpl_devld_q;
  fflags_t    [NumPorts-1:0] xcpl_fflags_q;
  logic       [NumPorts-1:0] xcpl_live;  // registered, and its entry is still in the buffer

  always_comb begin : xcpl_check
    for (int p = 0; p < NumPorts; p++) begin
      xcpl_live[p] = xcpl_vld_q[p] && !hold_i &&
          (count_t'(age_of(xcpl_idx_q[p], head_q)) < count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : xcpl_ctrl_regs
    if (!rst_ni) begin
      xcpl_vld_q <= '0;
    end else begin
      xcpl_vld_q <= cpl_valid & cpl_exc & {NumPorts{!flush_i}};
    end
  end

  always_ff @(posedge clk_i) begin : xcpl_data_regs
    for (int p = 0; p < NumPorts; p++) begin
      if (cpl_valid[p] && cpl_exc[p]) begin
        xcpl_idx_q[p]     <= cpl_idx[p];
        xcpl_cause_q[p]   <= cpl_cause[p];
        xcpl_tval_q[p]    <= cpl_tval[p];
        xcpl_refetch_q[p] <= cpl_refetch[p];
        xcpl_devld_q[p]   <= cpl_devld[p];
        xcpl_fflags_q[p]  <= cpl_fflags[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry status: initialized at dispatch, set by completion. A completion never targets an
  // entry dispatched in the same cycle (that micro-op has not issued yet).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status_next
    done_d    = done_q;
    cexc_d    = cexc_q;
    refetch_d = refetch_q;
    devld_d   = devld_q;
    fflags_d  = fflags_q;
    port_d    = port_q;
    for (int k = 0; k < DecodeWidth; k++) begin
      if (dis_en && dis_valid_i[k]) begin
        done_d[dis_idx[k]]    = (dis_uops_i[k].iq == IqNone) || dis_uops_i[k].exc_valid;
        cexc_d[dis_idx[k]]    = 1'b0;
        refetch_d[dis_idx[k]] = 1'b0;
        devld_d[dis_idx[k]]   = 1'b0;
        fflags_d[dis_idx[k]]  = '0;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (cpl_valid[p] && !cpl_exc[p]) begin
        done_d[cpl_idx[p]]    = 1'b1;
        cexc_d[cpl_idx[p]]    = 1'b0;
        refetch_d[cpl_idx[p]] = cpl_refetch[p];
        devld_d[cpl_idx[p]]   = cpl_devld[p];
        fflags_d[cpl_idx[p]]  = cpl_fflags[p];
        port_d[cpl_idx[p]]    = port_t'(p);
      end
      if (xcpl_live[p]) begin
        done_d[xcpl_idx_q[p]]    = 1'b1;
        cexc_d[xcpl_idx_q[p]]    = 1'b1;
        refetch_d[xcpl_idx_q[p]] = xcpl_refetch_q[p];
        devld_d[xcpl_idx_q[p]]   = xcpl_devld_q[p];
        fflags_d[xcpl_idx_q[p]]  = xcpl_fflags_q[p];
        port_d[xcpl_idx_q[p]]    = port_t'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Oldest exception record: the record and every registered excepting completion compete by
  // age; a mispredict removes candidates younger than the branch, and the record is removed
  // once its entry is no longer in the buffer (retired).
  // ---------------------------------------------------------------------------------------------
  logic       [NumCand-1:0] cand_valid;
  idx_t       [NumCand-1:0] cand_idx;
  idx_t       [NumCand-1:0] cand_age;
  exc_cause_e [NumCand-1:0] cand_cause;
  xlen_t      [NumCand-1:0] cand_tval;
  logic       [NumCand-1:0] cand_win;
  idx_t                     br_age;

  assign br_age = age_of(idx_t'(br_update_i.rob_idx), head_q);

  always_comb begin : exc_candidates
    for (int c = 0; c < NumPorts; c++) begin
      cand_valid[c] = xcpl_live[c];
      cand_idx[c]   = xcpl_idx_q[c];
      cand_cause[c] = xcpl_cause_q[c];
      cand_tval[c]  = xcpl_tval_q[c];
    end
    // The record's entry left the buffer (it retired in the previous cycle): the record goes.
    // Checked from flops, one cycle after the retirement, long before the index is reused.
    cand_valid[NumPorts] = exc_q.valid && (count_t'(age_of(idx_t'(exc_q.idx), head_q)) < count_q);
    cand_idx[NumPorts]   = idx_t'(exc_q.idx);
    cand_cause[NumPorts] = exc_q.cause;
    cand_tval[NumPorts]  = exc_q.tval;
    for (int c = 0; c < NumCand; c++) begin
      cand_age[c] = age_of(cand_idx[c], head_q);
      if (br_kill && (cand_age[c] > br_age)) begin
        cand_valid[c] = 1'b0;
      end
    end
  end

  // Pairwise age matrix: a candidate wins when it is older than every other valid one (ties,
  // the same entry twice, go to the lower candidate number).
  always_comb begin : exc_select
    for (int c = 0; c < NumCand; c++) begin
      cand_win[c] = cand_valid[c];
      for (int o = 0; o < NumCand; o++) begin
        if (o != c && cand_valid[o]) begin
          if ((o < c) ? (cand_age[o] <= cand_age[c]) : (cand_age[o] < cand_age[c])) begin
            cand_win[c] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin : exc_next
    exc_d = '0;
    for (int c = 0; c < NumCand; c++) begin
      if (cand_win[c]) begin
        exc_d.valid = 1'b1;
        exc_d.idx   = rob_idx_t'(cand_idx[c]);
        exc_d.cause = cand_cause[c];
        exc_d.tval  = cand_tval[c];
      end
    end
    if (flush_i) begin
      exc_d = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------------------------
  always_comb begin : pointers_next
    head_d  = wrap_add(head_q, count_t'(retire_cnt_i));
    tail_d  = tail_q;
    count_d = count_q - count_t'(retire_cnt_i);
    if (br_kill) begin
      // The branch stays; every younger entry is dropped, including this cycle's dispatch.
      tail_d  = wrap_add(idx_t'(br_update_i.rob_idx), count_t'(1));
      count_d = count_t'(br_age) + count_t'(1) - count_t'(retire_cnt_i);
    end else if (dis_en) begin
      tail_d  = wrap_add(tail_q, dis_cnt);
      count_d = count_q + dis_cnt - count_t'(retire_cnt_i);
    end
    if (flush_i) begin
      head_d  = '0;
      tail_d  = '0;
      count_d = '0;
    end
    free_d = count_t'(NumEntries) - count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pointer_regs
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      free_q  <= count_t'(NumEntries);
      exc_q   <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      free_q  <= free_d;
      exc_q   <= exc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : status_regs
    if (!rst_ni) begin
      done_q    <= '0;
      cexc_q    <= '0;
      refetch_q <= '0;
      devld_q   <= '0;
    end else begin
      done_q    <= done_d;
      cexc_q    <= cexc_d;
      refetch_q <= refetch_d;
      devld_q   <= devld_d;
    end
  end

  // Flags and port numbers are only read for valid, done entries: datapath registers.
  always_ff @(posedge clk_i) begin : status_data_regs
    fflags_q <= fflags_d;
    port_q   <= port_d;
  end

  assign tail_o = rob_idx_t'(tail_q);
  assign free_o = (RobIdxWidth + 1)'(free_q);
  assign head_valid_o = (count_q != '0);
  assign head_idx_o = rob_idx_t'(head_q);
  assign exc_o = exc_q;

  // Next-cycle head for the consumers that register their at-head checks. Emptiness is derived
  // without the branch kill: a mispredicted branch is in the buffer and does not retire in its
  // resolution cycle, so the buffer stays non-empty after a kill whatever the dispatch.
  assign head_valid_next_o = !flush_i && ((count_q != count_t'(retire_cnt_i)) ||
                                          (!hold_i && dis_valid_i[0]));
  assign head_idx_next_o = rob_idx_t'(head_d);

  // ---------------------------------------------------------------------------------------------
  // Payload banks: written at dispatch, read one cycle ahead with the next head
  // ---------------------------------------------------------------------------------------------
  rob_payload_t [NumBanks-1:0] bank_rdata;
  bp_meta_t     [NumBanks-1:0] bank_bp_meta;

  for (genvar gb = 0; gb < NumBanks; gb++) begin : gen_bank
    logic wr_en;
    row_t wr_row;
    rob_payload_t wr_data;
    bp_meta_t wr_bp_meta;
    row_t rd_row;

    // Slot k = (b - tail bank) mod NumBanks writes this bank.
    always_comb begin : bank_write
      bank_t slot;
      slot       = bank_t'(gb) - bank_of(tail_q);
      wr_en      = dis_en && dis_valid_i[slot];
      wr_row     = row_of(dis_idx[slot]);
      wr_data    = payload_of(dis_uops_i[slot]);
      wr_bp_meta = dis_uops_i[slot].bp_meta;
    end

    assign rd_row = bank_row(head_d, bank_t'(gb));

    elm_rob_bank #(
        .NumWords (NumRows),
        .DataWidth(PayloadWidth)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_addr_i(rd_row),
        .rd_data_o(bank_rdata[gb]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_row),
        .wr_data_i(wr_data)
    );

    // Predictor state, read only for slot 0: a bank of its own keeps the payload banks' shape.
    elm_rob_bank #(
        .NumWords (NumRows),
        .DataWidth(BpMetaWidth)
    ) u_bp_meta_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_addr_i(rd_row),
        .rd_data_o(bank_bp_meta[gb]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_row),
        .wr_data_i(wr_bp_meta)
    );
  end

  assign head_bp_meta_o = bank_bp_meta[bank_of(head_q)];

  // ---------------------------------------------------------------------------------------------
  // Head view
  // ---------------------------------------------------------------------------------------------
  idx_t [RetireWidth-1:0] slot_idx;

  always_comb begin : head_view
    for (int k = 0; k < RetireWidth; k++) begin
      bank_t b;
      slot_idx[k]       = wrap_add(head_q, count_t'(k));
      b                 = bank_of(head_q) + bank_t'(k);
      slot_o[k].valid   = (count_t'(k) < count_q);
      slot_o[k].done    = done_q[slot_idx[k]];
      slot_o[k].payload = bank_rdata[b];
      slot_o[k].exc     = cexc_q[slot_idx[k]] || bank_rdata[b].dec_exc;
      slot_o[k].refetch = refetch_q[slot_idx[k]];
      slot_o[k].dev_ld  = devld_q[slot_idx[k]];
      slot_o[k].fflags  = fflags_q[slot_idx[k]];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trace data: one RAM per completion port and bank, written by that port only, read in the
  // retire cycle at the head rows. An entry completed at the edge before it can retire, so the
  // read always sees its data.
  // ---------------------------------------------------------------------------------------------
  xlen_t [NumPorts-1:0][NumBanks-1:0] trc_wdata;
  xlen_t [ NumAgus-1:0][NumBanks-1:0] trc_addr;
  xlen_t [ NumAgus-1:0][NumBanks-1:0] trc_sdata;

  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_trc_port
    localparam bit IsMem = (gp >= FirstMemPort) && (gp < FirstFpuPort);
    localparam int unsigned Width = IsMem ? 3 * XLen : XLen;
    for (genvar gb = 0; gb < NumBanks; gb++) begin : gen_trc_bank
      logic [Width-1:0] wr_data;
      logic [Width-1:0] rd_data;
      logic             wr_en;

      assign wr_en = cpl_valid[gp] && (bank_of(cpl_idx[gp]) == bank_t'(gb));

      if (IsMem) begin : gen_mem
        assign wr_data = {
          mem_cpl_i[gp-FirstMemPort].mem_wdata, mem_cpl_i[gp-FirstMemPort].mem_addr, cpl_wdata[gp]
        };
        assign trc_sdata[gp-FirstMemPort][gb] = rd_data[3*XLen-1:2*XLen];
        assign trc_addr[gp-FirstMemPort][gb] = rd_data[2*XLen-1:XLen];
      end else begin : gen_res
        assign wr_data = cpl_wdata[gp];
      end
      assign trc_wdata[gp][gb] = rd_data[XLen-1:0];

      // A RAM macro whatever the size: written by one port, read at the head rows every cycle,
      // and its data only feeds the trace port multiplexer.
      elm_ram_2p #(
          .NumWords  (NumRows),
          .DataWidth (Width),
          .ForceMacro(1'b1)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (1'b1),
          .rd_addr_i(bank_row(head_q, bank_t'(gb))),
          .rd_data_o(rd_data),
          .wr_en_i  (wr_en),
          .wr_addr_i(row_of(cpl_idx[gp])),
          .wr_data_i(wr_data)
      );
    end
  end

  // The port and bank of each slot, kept for the cycle in which the RAM data arrives.
  port_t [RetireWidth-1:0] trc_port_q;
  bank_t                   trc_bank_q;

  always_ff @(posedge clk_i) begin : trace_sel_regs
    for (int k = 0; k < RetireWidth; k++) begin
      trc_port_q[k] <= port_q[slot_idx[k]];
    end
    trc_bank_q <= bank_of(head_q);
  end

  always_comb begin : trace_data_mux
    for (int k = 0; k < RetireWidth; k++) begin
      bank_t b;
      b               = trc_bank_q + bank_t'(k);
      trace_data_o[k] = '0;
      trace_mem_o[k]  = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (trc_port_q[k] == port_t'(p)) begin
          trace_data_o[k].wdata = trc_wdata[p][b];
        end
      end
      for (int p = 0; p < NumAgus; p++) begin
        if (trc_port_q[k] == port_t'(FirstMemPort + p)) begin
          trace_data_o[k].mem_addr  = trc_addr[p][b];
          trace_data_o[k].mem_wdata = trc_sdata[p][b];
          trace_mem_o[k]            = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (!elm_cfg_pkg::is_pow2(NumBanks) || NumBanks < 2) begin : gen_chk_banks
    $fatal(1, "elm_rob: Cfg.decode_width must be a power of two, at least 2");
  end
  if (NumBanks * NumRows != NumEntries) begin : gen_chk_rows
    $fatal(1, "elm_rob: Cfg.rob_entries must be a multiple of Cfg.decode_width");
  end
  if (RetireWidth > NumBanks) begin : gen_chk_retire
    $fatal(1, "elm_rob: Cfg.retire_width must not exceed Cfg.decode_width");
  end
  if (NumEntries > elm_cfg_pkg::MaxRobEntries) begin : gen_chk_entries
    $fatal(1, "elm_rob: Cfg.rob_entries exceeds MaxRobEntries");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  // Valid dispatch slots are contiguous from slot 0.
  a_dis_contig :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((dis_valid_i & (dis_valid_i + 1'b1)) == '0))
  else $error("elm_rob: dispatch slots not contiguous from slot 0");

  for (genvar gk = 0; gk < DecodeWidth; gk++) begin : gen_chk_dis
    a_dis_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dis_en && dis_valid_i[gk]) |-> (idx_t'(dis_uops_i[gk].rob_idx) == dis_idx[gk]))
    else $error("elm_rob: dispatch slot %0d rob_idx differs from tail + slot", gk);
  end

  a_dis_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dis_en |-> (dis_cnt <= free_q))
  else $error("elm_rob: dispatch beyond the free entries");

  a_retire_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(retire_cnt_i) <= count_q)
  else $error("elm_rob: retiring more entries than valid");

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(NumEntries))
  else $error("elm_rob: count beyond the entries");

  for (genvar gp = 0; gp < NumPorts; gp++) begin : gen_chk_cpl
    a_cpl_valid_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_valid[gp] |-> (count_t'(age_of(
        cpl_idx[gp], head_q
    )) < count_q))
    else $error("elm_rob: completion port %0d targets an entry outside the ROB", gp);
  end

  a_br_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) br_kill |-> (count_t'(br_age) < count_q))
  else $error("elm_rob: mispredict of a branch outside the ROB");

  a_exc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand_win))
  else $error("elm_rob: exception select not one-hot");

  // The next-cycle emptiness without the branch kill equals the count's.
  a_head_valid_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_next_o == (count_d != '0))
  else $error("elm_rob: next-cycle head valid differs from the next count");
`endif

endmodule : elm_rob
