// elm_lsu_sq: store queue of the load-store unit.
//
// Function: Cfg.sq_entries stores in program order between head (oldest, draining), commit
//   pointer (first uncommitted) and tail. Entries are allocated at dispatch (uop.sq_idx), get
//   address, byte enables and data when the store executes (ex_*), become committed in order
//   (st_commit_i) and leave the head once written to the cache (drain_done_i) or, for entries
//   already performed before they retired (device and line-crossing stores, performed by the
//   head sequencer; SC and AMOs, whose entry holds no data), as soon as they are committed.
//   Provides the per-byte forwarding search (youngest older store per byte, DC1) and the
//   forwarded data (DC2), the in-order drain pointer with its wait state, the offer of the
//   oldest uncommitted entry when it must be performed at the ROB head (with its registered
//   ROB-head flag, elm_iq_head_flag), and deferred store completions.
// Latency: allocation and execute writes visible the next cycle; searches combinational.
// Handshakes: drain_valid_o/drain_take_i and hd_valid_o/hd_take_i (take in the same cycle);
//   cpl_valid_o/cpl_take_i.
module elm_lsu_sq
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_lsu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus,
    localparam int unsigned NumSq = Cfg.sq_entries,
    localparam int unsigned DecodeWidth = Cfg.decode_width
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset
    // ---- Dispatch -------------------------------------------------------------------------------
    input logic [DecodeWidth-1:0] dis_valid_i,  // dispatch slot valid
    input uop_t [DecodeWidth-1:0] dis_uops_i,  // dispatched micro-ops
    input qpos_t lq_tail_pos_i,  // LQ tail (load positions)
    output qpos_t tail_pos_o,  // SQ tail position
    output logic [SqIdxWidth:0] free_o,  // free entries (registered)
    // ---- Recovery and commit --------------------------------------------------------------------
    input br_update_t br_update_i,  // branch resolution
    input logic flush_i,  // drop uncommitted stores
    input logic st_commit_i,  // oldest uncommitted retires
    input rob_idx_t head_idx_i,  // ROB head (registered; checked against)
    input rob_idx_t head_idx_next_i,  // ROB head in the next cycle (registered flags)
    output logic [NumSq-1:0] ent_rob_head_o,  // entry's ROB index is the head (registered)
    // ---- Execute (AG) ---------------------------------------------------------------------------
    input logic [NumAgus-1:0] ex_valid_i,  // store resolved its address
    input sq_idx_t [NumAgus-1:0] ex_idx_i,  // its entry
    input paddr_t [NumAgus-1:0] ex_pa_i,  // physical address
    input be_t [NumAgus-1:0] ex_be_i,  // byte enables
    input word_t [NumAgus-1:0] ex_data_i,  // data aligned in the word
    input mem_size_e [NumAgus-1:0] ex_size_i,  // access size
    input logic [NumAgus-1:0] ex_dev_i,  // device store
    input logic [NumAgus-1:0] ex_hd_i,  // performed at the ROB head (device, line-crossing)
    input be_t [NumAgus-1:0] ex_be_hi_i,  // line-crossing: bytes of the next doubleword
    input logic [NumAgus-1:0] ex_nop_i,  // SC or AMO: no data, released at commit
    input xlen_t [NumAgus-1:0] ex_va_i,  // virtual address (its page number is kept)
    output qpos_t [NumSq-1:0] ent_lq_pos_o,  // first younger load
    output logic [NumSq-1:0] ent_unres_o,  // allocated, address not yet known
    output logic [NumSq-1:0] ent_phase_o,  // phase of the entry's position
    // ---- Forwarding -----------------------------------------------------------------------------
    input logic [NumAgus-1:0] fwd_valid_i,  // DC1: load searches
    input paddr_t [NumAgus-1:0] fwd_pa_i,  // DC1: load address
    input qpos_t [NumAgus-1:0] fwd_pos_i,  // DC1: first younger store
    output logic [NumAgus-1:0][WordBytes-1:0][NumSq-1:0] fwd_sel_o,  // DC1: store per byte
    input logic [NumAgus-1:0][WordBytes-1:0][NumSq-1:0] fwd_sel_i,  // DC2: registered select
    output word_t [NumAgus-1:0] fwd_data_o,  // DC2: forwarded bytes
    output be_t [NumAgus-1:0] fwd_mask_o,  // DC2: bytes forwarded
    // ---- Store drain ----------------------------------------------------------------------------
    output logic drain_valid_o,  // a cacheable store to drain
    output sq_idx_t drain_idx_o,  // its entry
    output paddr_t drain_pa_o,  // address
    output be_t drain_be_o,  // byte enables
    output word_t drain_data_o,  // data
    input logic drain_take_i,  // sent down the pipe (AG)
    input logic drain_fail_i,  // DC2: the oldest drain failed
    input sq_idx_t drain_fail_idx_i,  // its entry
    input dc_status_e drain_fail_st_i,  // why
    input mshr_idx_t drain_fail_mshr_i,  // MSHR to wait for
    input logic drain_done_i,  // DC3: head written
    input logic [MaxMshrs-1:0] mshr_busy_i,  // MSHR holds a line
    input logic mshr_avail_i,  // an MSHR and a write-back entry are free
    // ---- Stores performed at the ROB head -------------------------------------------------------
    output logic hd_valid_o,  // oldest uncommitted entry is one, and the SQ is drained
    output logic hd_dev_o,  // device store (else line-crossing)
    output rob_idx_t hd_rob_o,  // its ROB entry
    output logic hd_rob_head_o,  // ... is the ROB head index (registered flag)
    output paddr_t hd_pa_o,  // address
    output xlen_t hd_va_o,  // virtual address
    output be_t hd_be_o,  // byte enables (first doubleword)
    output be_t hd_be_hi_o,  // byte enables of the next doubleword (line-crossing)
    output word_t hd_data_o,  // data rotated to the byte offset
    output mem_size_e hd_size_o,  // size
    output qpos_t hd_lq_pos_o,  // first younger load
    input logic hd_take_i,  // taken by the head sequencer: released when committed
    // ---- Deferred store completions -------------------------------------------------------------
    input logic [NumAgus-1:0] cpl_defer_i,  // DC2: completion deferred
    input sq_idx_t [NumAgus-1:0] cpl_defer_idx_i,  // its entry
    output logic cpl_valid_o,  // a deferred completion waits
    output rob_idx_t cpl_rob_o,  // its ROB entry
    output xlen_t cpl_va_o,  // virtual address (trace)
    output xlen_t cpl_wdata_o,  // store data (trace)
    input logic cpl_take_i,  // sent this cycle
    // ---- State for FENCE and commit -------------------------------------------------------------
    output logic [QIdxWidth-1:0] head_idx_o,  // oldest entry
    output logic empty_o,  // no entry
    output logic full_o,  // every entry in use
    output rob_idx_t head_rob_o,  // ROB entry of the head
    output logic drained_o  // no committed store left
);

  localparam int unsigned IdxW = elm_cfg_pkg::idx_width(NumSq);
  localparam int unsigned VPageW = XLen - PageOffsetWidth;

  typedef logic [VPageW-1:0] vpage_t;

  typedef enum logic [1:0] {
    BlkNone  = 2'd0,  // the drain may go
    BlkMshr  = 2'd1,  // wait for MSHR blk_mshr to finish
    BlkAvail = 2'd2   // wait for a free MSHR
  } blk_e;

  // Entry state (flops, reset)
  logic [NumSq-1:0] valid_q, valid_d;
  logic [NumSq-1:0] committed_q, committed_d;
  logic [NumSq-1:0] addr_valid_q, addr_valid_d;
  logic [NumSq-1:0] dev_q, dev_d;
  logic [NumSq-1:0] hd_q, hd_d;  // performed at the ROB head
  logic [NumSq-1:0] perf_q, perf_d;  // performed (or no data): released once committed
  logic [NumSq-1:0] cpl_pend_q, cpl_pend_d;
  br_mask_t [NumSq-1:0] mask_q, mask_d;
  // Entry payload (flops, no reset)
  logic [NumSq-1:0] phase_q;
  qpos_t [NumSq-1:0] lq_pos_q;
  rob_idx_t [NumSq-1:0] rob_q;
  paddr_t [NumSq-1:0] pa_q;
  be_t [NumSq-1:0] be_q;
  word_t [NumSq-1:0] data_q;
  be_t [NumSq-1:0] be_hi_q;
  mem_size_e [NumSq-1:0] size_q;
  vpage_t [NumSq-1:0] vpage_q;  // VA[63:12]; the page offset is the PA's
  // Pointers
  qpos_t head_q, head_d;
  qpos_t cmt_q, cmt_d;
  qpos_t tail_q, tail_d;
  qpos_t ptr_q, ptr_d;  // drain pointer
  blk_e blk_q, blk_d;
  mshr_idx_t blk_mshr_q, blk_mshr_d;
  logic [SqIdxWidth:0] free_q, free_d;

  logic [DecodeWidth-1:0] alloc;
  logic [      NumSq-1:0] killed;
  logic [       IdxW-1:0] cpl_idx;
  logic                   release_head;  // committed, performed head entry leaves
  logic                   mispredict;

  assign mispredict = br_update_i.valid && br_update_i.mispredict;

  localparam logic [QIdxWidth:0] QSize = (QIdxWidth + 1)'(NumSq);
  localparam logic [QIdxWidth:0] QSize1 = (QIdxWidth + 1)'(1);

  // Index of a position (the phase bit is not needed).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IdxW-1:0] ix(qpos_t p);
    return p[IdxW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Age masks: positions in circular order from a start index, selected by priority encoders
  // ---------------------------------------------------------------------------------------------
  typedef logic [NumSq-1:0] sq_vec_t;

  // Entries with an index at or above start (a thermometer mask).
  function automatic sq_vec_t from_mask(logic [IdxW-1:0] start);
    sq_vec_t m;
    for (int unsigned e = 0; e < NumSq; e++) m[e] = (IdxW'(e) >= start);
    return m;
  endfunction

  function automatic sq_vec_t lowest_one(sq_vec_t v);
    return v & (~v + 1'b1);
  endfunction

  function automatic sq_vec_t highest_one(sq_vec_t v);
    return {<<{lowest_one({<<{v}})}};
  endfunction

  // The first set entry in circular order from start (the oldest from a head position).
  function automatic sq_vec_t first_from(sq_vec_t v, logic [IdxW-1:0] start);
    sq_vec_t up;
    up = v & from_mask(start);
    return (up != '0) ? lowest_one(up) : lowest_one(v);
  endfunction

  // The last set entry in circular order before start (the youngest below a position).
  function automatic sq_vec_t last_before(sq_vec_t v, logic [IdxW-1:0] start);
    sq_vec_t down;
    down = v & ~from_mask(start);
    return (down != '0) ? highest_one(down) : highest_one(v);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dispatch and kill
  // ---------------------------------------------------------------------------------------------
  always_comb begin : alloc_slots
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      alloc[s] = dis_valid_i[s] && !flush_i && !br_killed(dis_uops_i[s].br_mask, br_update_i) &&
          uses_sq(dis_uops_i[s].fu, dis_uops_i[s].amo_op);
    end
    for (int unsigned e = 0; e < NumSq; e++) begin
      killed[e] = valid_q[e] && !committed_q[e] && br_killed(mask_q[e], br_update_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------------------------
  always_comb begin : pointers
    int unsigned n_alloc;
    head_d  = head_q;
    cmt_d   = cmt_q;
    tail_d  = tail_q;
    ptr_d   = ptr_q;
    n_alloc = 0;
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      n_alloc += int'(alloc[s]);
    end
    if (drain_done_i || release_head) begin
      head_d = pos_add(head_q, QSize1, QSize);
    end
    if (st_commit_i) begin
      cmt_d = pos_add(cmt_q, QSize1, QSize);
    end
    // Drain pointer: a failure returns it to the failed entry (every later drain in the pipe is
    // squashed); a performed entry moves it with the head.
    if (drain_fail_i) begin
      ptr_d = {phase_q[drain_fail_idx_i[IdxW-1:0]], QIdxWidth'(drain_fail_idx_i)};
    end else if (drain_take_i || release_head) begin
      ptr_d = pos_add(ptr_q, QSize1, QSize);
    end
    if (flush_i) begin
      tail_d = cmt_d;
    end else if (mispredict && killed[ix(qpos_t'(br_update_i.sq_idx))]) begin
      tail_d = {phase_q[ix(qpos_t'(br_update_i.sq_idx))], QIdxWidth'(br_update_i.sq_idx)};
    end else begin
      tail_d = pos_add(tail_q, (QIdxWidth + 1)'(n_alloc), QSize);
    end
    free_d = (SqIdxWidth + 1)'(NumSq) - (SqIdxWidth + 1)'(pos_count(head_d, tail_d, QSize));
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : entry_next
    valid_d      = valid_q;
    committed_d  = committed_q;
    addr_valid_d = addr_valid_q;
    dev_d        = dev_q;
    hd_d         = hd_q;
    perf_d       = perf_q;
    cpl_pend_d   = cpl_pend_q;
    for (int unsigned e = 0; e < NumSq; e++) begin
      mask_d[e] = br_mask_update(mask_q[e], br_update_i);
    end
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      if (alloc[s]) begin
        valid_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b1;
        committed_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        addr_valid_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        dev_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        hd_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        perf_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        cpl_pend_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = 1'b0;
        mask_d[dis_uops_i[s].sq_idx[IdxW-1:0]] = br_mask_update(dis_uops_i[s].br_mask, br_update_i);
      end
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (ex_valid_i[p]) begin
        addr_valid_d[ex_idx_i[p][IdxW-1:0]] = !ex_nop_i[p];
        dev_d[ex_idx_i[p][IdxW-1:0]]        = ex_dev_i[p];
        hd_d[ex_idx_i[p][IdxW-1:0]]         = ex_hd_i[p] && !ex_nop_i[p];
        perf_d[ex_idx_i[p][IdxW-1:0]]       = ex_nop_i[p];
      end
      if (cpl_defer_i[p]) cpl_pend_d[cpl_defer_idx_i[p][IdxW-1:0]] = 1'b1;
    end
    if (cpl_take_i) cpl_pend_d[cpl_idx] = 1'b0;
    if (st_commit_i) committed_d[ix(cmt_q)] = 1'b1;
    if (hd_take_i) perf_d[ix(cmt_q)] = 1'b1;
    if (drain_done_i || release_head) valid_d[ix(head_q)] = 1'b0;
    for (int unsigned e = 0; e < NumSq; e++) begin
      if (killed[e] || (flush_i && !committed_d[e])) begin
        valid_d[e]    = 1'b0;
        cpl_pend_d[e] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ROB-head flags: per entry, whether its ROB index is the ROB head index, registered from
  // commit's next-cycle head and the index each entry holds in the next cycle (the one an
  // allocation writes). The head sequencer's take of the offered entry and the micro-TLB's
  // nonspec of an issued store read them instead of a compare against this cycle's head.
  // ---------------------------------------------------------------------------------------------
  rob_ref_t [      NumSq-1:0]           rob_ref;  // the ROB index of each entry
  rob_ref_t [DecodeWidth-1:0]           alloc_ref;  // the ROB index each allocation writes
  logic     [DecodeWidth-1:0][IdxW-1:0] alloc_idx;  // the entry it writes
  logic     [      NumSq-1:0]           rob_head;  // entry's ROB index is the head (flop)

  always_comb begin : rob_head_ports
    for (int unsigned e = 0; e < NumSq; e++) rob_ref[e].rob_idx = rob_q[e];
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      alloc_ref[s].rob_idx = dis_uops_i[s].rob_idx;
      alloc_idx[s] = dis_uops_i[s].sq_idx[IdxW-1:0];
    end
  end

  elm_iq_head_flag #(
      .NumEntries(NumSq),
      .NumAlloc  (DecodeWidth),
      .entry_t   (rob_ref_t)
  ) u_rob_head (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_valid_i     (1'b1),
      .head_idx_i       (head_idx_i),
      .head_valid_next_i(1'b1),
      .head_idx_next_i  (head_idx_next_i),
      .entry_valid_i    (valid_q),
      .entry_uop_i      (rob_ref),
      .alloc_valid_i    (alloc),
      .alloc_idx_i      (alloc_idx),
      .alloc_uop_i      (alloc_ref),
      .head_ok_o        (rob_head)
  );

  assign ent_rob_head_o = rob_head;

  // ---------------------------------------------------------------------------------------------
  // Drain wait state and device stores
  // ---------------------------------------------------------------------------------------------
  always_comb begin : drain_block
    blk_d      = blk_q;
    blk_mshr_d = blk_mshr_q;
    unique case (blk_q)
      BlkMshr: begin
        // A store waits for the whole refill: a line is written only once it is valid.
        if (!mshr_busy_i[blk_mshr_q]) begin
          blk_d = BlkNone;
        end
      end
      BlkAvail: if (mshr_avail_i) blk_d = BlkNone;
      default:  blk_d = BlkNone;
    endcase
    if (drain_fail_i) begin
      blk_mshr_d = drain_fail_mshr_i;
      unique case (drain_fail_st_i)
        DcMiss:   blk_d = BlkMshr;
        DcNoMshr: blk_d = BlkAvail;
        default:  blk_d = BlkNone;
      endcase
    end
  end

  assign drain_valid_o = valid_q[ix(
      ptr_q
  )] && committed_q[ix(
      ptr_q
  )] && addr_valid_q[ix(
      ptr_q
  )] && !hd_q[ix(
      ptr_q
  )] && !perf_q[ix(
      ptr_q
  )] && (blk_q == BlkNone);
  assign drain_idx_o = sq_idx_t'(ix(ptr_q));
  assign drain_pa_o = pa_q[ix(ptr_q)];
  assign drain_be_o = be_q[ix(ptr_q)];
  assign drain_data_o = data_q[ix(ptr_q)];

  // A performed entry leaves when it is committed and no drain of an older entry is in flight
  // (the drain pointer is at the head).
  assign release_head = valid_q[ix(
      head_q
  )] && committed_q[ix(
      head_q
  )] && perf_q[ix(
      head_q
  )] && (ptr_q == head_q);

  // The oldest uncommitted entry is offered to the head sequencer once every older store is
  // written (head == commit pointer); the sequencer checks that it is at the ROB head.
  assign hd_valid_o = valid_q[ix(
      cmt_q
  )] && !committed_q[ix(
      cmt_q
  )] && (cmt_q != tail_q) && addr_valid_q[ix(
      cmt_q
  )] && hd_q[ix(
      cmt_q
  )] && !perf_q[ix(
      cmt_q
  )] && (head_q == cmt_q);
  assign hd_dev_o = dev_q[ix(cmt_q)];
  assign hd_rob_o = rob_q[ix(cmt_q)];
  assign hd_rob_head_o = rob_head[ix(cmt_q)];
  assign hd_pa_o = pa_q[ix(cmt_q)];
  assign hd_va_o = {vpage_q[ix(cmt_q)], pa_q[ix(cmt_q)][PageOffsetWidth-1:0]};
  assign hd_be_o = be_q[ix(cmt_q)];
  assign hd_be_hi_o = be_hi_q[ix(cmt_q)];
  assign hd_data_o = data_q[ix(cmt_q)];
  assign hd_size_o = size_q[ix(cmt_q)];
  assign hd_lq_pos_o = lq_pos_q[ix(cmt_q)];

  // ---------------------------------------------------------------------------------------------
  // Deferred completions: the oldest pending entry from the head
  // ---------------------------------------------------------------------------------------------
  always_comb begin : cpl_select
    sq_vec_t first;
    first       = first_from(cpl_pend_q, ix(head_q));
    cpl_valid_o = |cpl_pend_q;
    cpl_idx     = '0;
    for (int unsigned e = 0; e < NumSq; e++) cpl_idx |= {IdxW{first[e]}} & IdxW'(e);
  end

  assign cpl_rob_o   = rob_q[cpl_idx];
  assign cpl_va_o    = {vpage_q[cpl_idx], pa_q[cpl_idx][PageOffsetWidth-1:0]};
  assign cpl_wdata_o = store_value(data_q[cpl_idx], pa_q[cpl_idx][2:0], size_q[cpl_idx]);

  // Store value as the program wrote it (trace): shifted down and cut to the size.
  function automatic xlen_t store_value(word_t data, logic [2:0] off, mem_size_e size);
    xlen_t v;
    v = data >> (8 * off);
    unique case (size)
      SizeByte: v = {56'b0, v[7:0]};
      SizeHalf: v = {48'b0, v[15:0]};
      SizeWord: v = {32'b0, v[31:0]};
      default:  v = v;
    endcase
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Forwarding search: per byte the youngest store older than the load that writes it: the
  // last candidate in circular order before the load's position (an age mask from that index
  // and a leading-one priority encoder).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : fwd_search
    for (int unsigned p = 0; p < NumAgus; p++) begin
      logic [NumSq-1:0] match;
      logic [ IdxW-1:0] lo;
      lo = ix(fwd_pos_i[p]);
      for (int unsigned e = 0; e < NumSq; e++) begin
        qpos_t pos;
        pos = {phase_q[e], QIdxWidth'(e)};
        // Entries performed at the ROB head do not forward: the loads they overlap are marked
        // for refetch when they are performed.
        match[e] = fwd_valid_i[p] && valid_q[e] && addr_valid_q[e] && !hd_q[e] &&
            pos_older(pos, fwd_pos_i[p]) &&
            (pa_q[e][PAddrWidth-1:BankLsb] == fwd_pa_i[p][PAddrWidth-1:BankLsb]);
      end
      for (int unsigned b = 0; b < WordBytes; b++) begin
        sq_vec_t cand;
        for (int unsigned e = 0; e < NumSq; e++) cand[e] = match[e] && be_q[e][b];
        fwd_sel_o[p][b] = last_before(cand, lo);
      end
    end
  end

  always_comb begin : fwd_data
    for (int unsigned p = 0; p < NumAgus; p++) begin
      for (int unsigned b = 0; b < WordBytes; b++) begin
        fwd_data_o[p][8*b+:8] = '0;
        fwd_mask_o[p][b]      = |fwd_sel_i[p][b];
        for (int unsigned e = 0; e < NumSq; e++) begin
          fwd_data_o[p][8*b+:8] |= {8{fwd_sel_i[p][b][e]}} & data_q[e][8*b+:8];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      valid_q      <= '0;
      committed_q  <= '0;
      addr_valid_q <= '0;
      dev_q        <= '0;
      hd_q         <= '0;
      perf_q       <= '0;
      cpl_pend_q   <= '0;
      mask_q       <= '0;
      head_q       <= '0;
      cmt_q        <= '0;
      tail_q       <= '0;
      ptr_q        <= '0;
      blk_q        <= BlkNone;
      blk_mshr_q   <= '0;
      free_q       <= (SqIdxWidth + 1)'(NumSq);
    end else begin
      valid_q      <= valid_d;
      committed_q  <= committed_d;
      addr_valid_q <= addr_valid_d;
      dev_q        <= dev_d;
      hd_q         <= hd_d;
      perf_q       <= perf_d;
      cpl_pend_q   <= cpl_pend_d;
      mask_q       <= mask_d;
      head_q       <= head_d;
      cmt_q        <= cmt_d;
      tail_q       <= tail_d;
      ptr_q        <= ptr_d;
      blk_q        <= blk_d;
      blk_mshr_q   <= blk_mshr_d;
      free_q       <= free_d;
    end
  end

  always_ff @(posedge clk_i) begin : payload_regs
    for (int unsigned s = 0; s < DecodeWidth; s++) begin
      if (alloc[s]) begin
        phase_q[dis_uops_i[s].sq_idx[IdxW-1:0]] <= pos_of_idx(
            QIdxWidth'(dis_uops_i[s].sq_idx), tail_q
        ) [QIdxWidth];
        lq_pos_q[dis_uops_i[s].sq_idx[IdxW-1:0]] <= pos_of_idx(
            QIdxWidth'(dis_uops_i[s].lq_idx), lq_tail_pos_i
        );
        rob_q[dis_uops_i[s].sq_idx[IdxW-1:0]] <= dis_uops_i[s].rob_idx;
      end
    end
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (ex_valid_i[p]) begin
        pa_q[ex_idx_i[p][IdxW-1:0]] <= ex_pa_i[p];
        be_q[ex_idx_i[p][IdxW-1:0]] <= ex_be_i[p];
        data_q[ex_idx_i[p][IdxW-1:0]] <= ex_data_i[p];
        be_hi_q[ex_idx_i[p][IdxW-1:0]] <= ex_be_hi_i[p];
        size_q[ex_idx_i[p][IdxW-1:0]] <= ex_size_i[p];
        vpage_q[ex_idx_i[p][IdxW-1:0]] <= ex_va_i[p][XLen-1:PageOffsetWidth];
      end
    end
  end

  // The page offset of a virtual address equals the physical address's.
  logic unused_va_off;
  always_comb begin : unused_fold
    unused_va_off = 1'b0;
    for (int unsigned p = 0; p < NumAgus; p++) begin
      unused_va_off ^= ^ex_va_i[p][PageOffsetWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign tail_pos_o = tail_q;
  assign free_o = free_q;
  assign ent_lq_pos_o = lq_pos_q;
  assign ent_unres_o = valid_q & ~addr_valid_q & ~perf_q;
  assign ent_phase_o = phase_q;
  assign head_idx_o = head_q[QIdxWidth-1:0];
  assign empty_o = (head_q == tail_q);
  assign full_o       = (head_q[QIdxWidth] != tail_q[QIdxWidth]) &&
                        (head_q[QIdxWidth-1:0] == tail_q[QIdxWidth-1:0]);
  assign head_rob_o = rob_q[ix(head_q)];
  assign drained_o = (head_q == cmt_q);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumSq < 2 || NumSq > elm_cfg_pkg::MaxSqEntries) begin : gen_chk_sq
    $fatal(1, "elm_lsu_sq: Cfg.sq_entries must be in 2..MaxSqEntries");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  for (genvar gs = 0; gs < DecodeWidth; gs++) begin : gen_chk_alloc
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc[gs] |-> !valid_q[dis_uops_i[gs].sq_idx[IdxW-1:0]])
    else $error("elm_lsu_sq: allocation into a used entry");
  end
  a_commit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_commit_i |-> valid_q[ix(
      cmt_q
  )] && (cmt_q != tail_q))
  else $error("elm_lsu_sq: commit of a store that is not in the queue");
  a_drain_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_i |-> valid_q[ix(
      head_q
  )] && committed_q[ix(
      head_q
  )])
  else $error("elm_lsu_sq: drain done for an entry that is not the committed head");
  a_done_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drain_done_i && release_head))
  else $error("elm_lsu_sq: drain and release of a performed entry in one cycle");
  a_hd_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_take_i |-> hd_valid_o)
  else $error("elm_lsu_sq: at-head store taken without an offer");
  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q <= (SqIdxWidth + 1)'(NumSq))
  else $error("elm_lsu_sq: free count above the queue size");
  // The registered ROB-head flag of the offered entry equals the compare it replaces in every
  // cycle (allocation and flushes included): the head sequencer takes it as the compare would.
  a_hd_rob_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[ix(
      cmt_q
  )] |-> (hd_rob_head_o == (rob_q[ix(
      cmt_q
  )] == head_idx_i)))
  else $error("elm_lsu_sq: ROB-head flag of the offered entry differs from the head compare");
  a_cmt_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmt_q == tail_q) || pos_older(
      cmt_q, tail_q
  ))
  else $error("elm_lsu_sq: commit pointer beyond the tail");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_lsu_sq
