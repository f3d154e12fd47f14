// elm_dcache_ptw: walker port of the D-cache: page-table reads and A/D compare-and-set of the
// MMU's walkers as lookups in the free slots of the last address pipe.
//
// Function: sits on the lookup ports between the LSU and elm_dcache. Cfg.num_walkers request
//   slots; each walks its own sequence, so a second walk is served while the first waits for
//   its D-cache miss. A read is one doubleword load lookup sent in a cycle where the LSU leaves
//   the last pipe idle (dirty data is returned, a miss allocates or merges an MSHR). A
//   compare-and-set locks the PTE doubleword (every LSU lookup of the same page offset answers
//   DcConflict and its slot is free for the walker: the LSU's page arrives only in DC1, after
//   the slot is decided), waits three cycles for older writes to leave DC3, reads,
//   compares all 64 bits and, if equal, writes swap_data with a store lookup; the lock ends when
//   the write has left DC3. The lock is taken only with lock_gnt_i (no snoop open), and the
//   snoops wait while it is held (lock_valid_o); its two lookups take the last pipe's slot
//   before an LSU lookup (which answers DcConflict), so it lasts ten cycles when both hit.
//   Another miss may evict the PTE line between the read and the write, so a write step that
//   is not a DcHit without poison starts again from the read step under the same lock.
//   No lookup is sent while hold_i (head sequencer, FENCE.I) is high; a lock not in the pipe
//   is then dropped and the compare-and-set starts again afterwards.
//   The clean request reaches the D-cache only when no walker lookup is in DC1..DC3.
// Latency: a read hit answers three cycles after the request is taken when the port is idle;
//   a compare-and-set hit about nine.
// Handshakes: ptw_req_i valid/ready (ready while a slot is free); ptw_rsp_o one cycle, one per
//   request, in any order between slots; lock_gnt_i a same-cycle permission, lock_valid_o a
//   level.
module elm_dcache_ptw
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type ptw_req_t = elm_mmu_pkg::ptw_req_t,  // walker request
    parameter type ptw_rsp_t = elm_mmu_pkg::ptw_rsp_t,  // walker response
    localparam int unsigned NumAgus = Cfg.num_agus  // address pipes
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                     clk_i,         // core clock
    input  logic                     rst_ni,        // asynchronous reset, active low
    // ---- Walker port (elm_mmu) -----------------------------------------------------------------
    input  ptw_req_t                 ptw_req_i,     // PTE read or compare-and-set
    output logic                     ptw_ready_o,   // request taken
    output ptw_rsp_t                 ptw_rsp_o,     // response
    // ---- Pipe holds (LSU) ----------------------------------------------------------------------
    input  logic                     hold_i,        // head sequencer or FENCE.I holds the pipes
    input  logic                     clean_req_i,   // LSU: clean sweep request (level)
    output logic                     clean_req_o,   // to the D-cache: no walker lookup in flight
    // ---- Line held for an A/D update (D-cache snoop logic) -------------------------------------
    input  logic                     lock_gnt_i,    // the lock may be taken (no snoop open)
    output logic                     lock_valid_o,  // a compare-and-set holds the line
    output paddr_t                   lock_line_o,   // its line address (low six bits zero)
    // ---- Lookup ports, LSU side ----------------------------------------------------------------
    input  dc_req_t    [NumAgus-1:0] lsu_req_i,     // AG: requests of the LSU (PA[11:0])
    // verilog_format: off
    input  logic [NumAgus-1:0][TagWidth-1:0] lsu_ppn_i,  // DC1: their PA[55:12]
    // verilog_format: on
    input  logic       [NumAgus-1:0] lsu_kill_i,    // DC2: kills of the LSU
    output dc_rsp_t    [NumAgus-1:0] lsu_rsp_o,     // DC2: responses to the LSU
    // ---- Lookup ports, D-cache side ------------------------------------------------------------
    output dc_req_t    [NumAgus-1:0] dc_req_o,      // AG: requests to the D-cache
    // verilog_format: off
    output logic [NumAgus-1:0][TagWidth-1:0] dc_ppn_o,  // DC1: their PA[55:12]
    // verilog_format: on
    output logic       [NumAgus-1:0] dc_kill_o,     // DC2: kills to the D-cache
    input  dc_rsp_t    [NumAgus-1:0] dc_rsp_i,      // DC2: responses of the D-cache
    input  dc_status_t               dc_status_i    // MSHR state
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Last = NumAgus - 1;  // the pipe whose idle slots are used
  localparam int unsigned NumSlots = Cfg.num_walkers;  // one request slot per walker
  localparam int unsigned SlotW = elm_cfg_pkg::idx_width(NumSlots);
  localparam int unsigned LockWait = 3;  // cycles from the lock to the read (AG..DC3 drained)
  localparam int unsigned DwLsb = 3;  // doubleword address bits [55:3]

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [PAddrWidth-1:DwLsb] dw_addr_t;  // doubleword address
  typedef logic [1:0] wait_cnt_t;

  typedef enum logic [2:0] {
    SlIdle      = 3'd0,  // free
    SlSend      = 3'd1,  // waits for a free slot of the last pipe (and for the lock wait)
    SlLookup    = 3'd2,  // lookup in DC1 or DC2
    SlWaitMshr  = 3'd3,  // missed: waits for the MSHR (chunk written or free)
    SlWaitAvail = 3'd4   // no MSHR: waits for mshr_avail
  } slot_state_e;

  // Step of a compare-and-set: read under the lock, then the conditional write.
  typedef enum logic {
    StepRead  = 1'b0,
    StepWrite = 1'b1
  } cas_step_e;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  slot_state_e [NumSlots-1:0] st_q;
  slot_state_e [NumSlots-1:0] st_d;
  cas_step_e   [NumSlots-1:0] step_q;
  cas_step_e   [NumSlots-1:0] step_d;
  ptw_req_t    [NumSlots-1:0] req_q;  // the request held per slot
  logic        [NumSlots-1:0] req_we;
  mshr_idx_t   [NumSlots-1:0] mshr_q;
  logic        [NumSlots-1:0] mshr_we;

  // Lookups of the walker in the pipe: DC1, DC2 and (writes) DC3.
  logic                       dc1_vld_q;
  slot_t                      dc1_slot_q;
  logic                       dc1_wr_q;
  logic                       dc2_vld_q;
  slot_t                      dc2_slot_q;
  logic                       dc2_wr_q;
  logic                       dc3_wr_q;

  // Lock of one doubleword for a compare-and-set.
  logic                       lock_q;  // held by slot lock_slot_q
  logic                       lock_d;
  slot_t                      lock_slot_q;
  slot_t                      lock_slot_d;
  wait_cnt_t                  lock_wait_q;  // cycles left before the read may be sent
  wait_cnt_t                  lock_wait_d;
  dw_addr_t                   lock_dw_q;  // the locked doubleword
  logic                       lock_eff;  // LSU lookups of the doubleword are refused

  // Response register.
  logic                       rsp_vld_q;
  logic                       rsp_vld_d;
  ptw_rsp_t                   rsp_q;
  ptw_rsp_t                   rsp_d;

  // LSU lookups refused by the lock (its doubleword's offset, or the slot the lock's own
  // lookup takes): answered DcConflict in DC2.
  logic        [ NumAgus-1:0] blk_ag;
  logic        [ NumAgus-1:0] ref_ag;
  logic        [ NumAgus-1:0] blk1_q;
  logic        [ NumAgus-1:0] blk2_q;

  // ---------------------------------------------------------------------------------------------
  // Request acceptance: lowest free slot
  // ---------------------------------------------------------------------------------------------
  logic                       free_any;
  slot_t                      free_slot;

  always_comb begin : free_select
    free_any  = 1'b0;
    free_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if ((st_q[s] == SlIdle) && !free_any) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
    end
  end

  assign ptw_ready_o = free_any;

  always_comb begin : req_write
    req_we = '0;
    if (ptw_req_i.valid && free_any) req_we[free_slot] = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Lock: refused LSU lookups and the slot that may send
  // ---------------------------------------------------------------------------------------------
  // The lock also covers the walker's own write until it has left DC3, so that no LSU lookup
  // reads the doubleword before the new value is in the array.
  assign lock_eff = lock_q || dc1_wr_q || dc2_wr_q || dc3_wr_q;

  // An LSU request carries only its page offset in AG: every lookup of the locked doubleword's
  // offset is refused (a superset of the doubleword, for the few cycles of a lock), so that the
  // slot decision does not wait for the LSU's translation.
  always_comb begin : lock_refuse
    for (int unsigned p = 0; p < NumAgus; p++) begin
      blk_ag[p] = lock_eff && lsu_req_i[p].valid &&
                  (lsu_req_i[p].pa[TagLsb-1:DwLsb] == lock_dw_q[TagLsb-1:DwLsb]);
    end
  end

  // A slot is ready to send: reads at once; a compare-and-set step only while it holds the lock
  // and the lock wait has run out.
  logic  [NumSlots-1:0] slot_rdy;
  logic                 port_free;  // the last pipe's slot is free this cycle
  logic                 send;
  slot_t                send_slot;

  always_comb begin : send_ready
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_rdy[s] = (st_q[s] == SlSend) && ((req_q[s].op == elm_mmu_pkg::PtwRead) ||
                    (lock_q && (lock_slot_q == slot_t'(s)) && (lock_wait_q == '0)));
    end
  end

  assign port_free = (!lsu_req_i[Last].valid || blk_ag[Last]) && !hold_i && !clean_req_i;

  // The lock's lookups go first, also before an LSU lookup: a snoop waits while the lock is
  // held, so its duration must not depend on the LSU's traffic.
  logic lock_go;
  assign lock_go = lock_q && slot_rdy[lock_slot_q] && !hold_i && !clean_req_i;

  always_comb begin : send_select
    send      = lock_go;
    send_slot = lock_slot_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_rdy[s] && port_free && !send) begin
        send      = 1'b1;
        send_slot = slot_t'(s);
      end
    end
  end

  always_comb begin : refuse
    ref_ag       = blk_ag;
    ref_ag[Last] = blk_ag[Last] || (lock_go && lsu_req_i[Last].valid);
  end

  logic send_wr;  // the lookup sent is the write of a compare-and-set
  assign send_wr = send && (req_q[send_slot].op == elm_mmu_pkg::PtwCas) &&
                   (step_q[send_slot] == StepWrite);

  // ---------------------------------------------------------------------------------------------
  // Port multiplexing
  // ---------------------------------------------------------------------------------------------
  always_comb begin : port_mux
    dc_req_o  = lsu_req_i;
    dc_ppn_o  = lsu_ppn_i;
    dc_kill_o = lsu_kill_i;
    lsu_rsp_o = dc_rsp_i;
    if (send) begin
      dc_req_o[Last]       = '0;
      dc_req_o[Last].valid = 1'b1;
      dc_req_o[Last].op    = send_wr ? DcOpStore : DcOpLoad;
      dc_req_o[Last].pa    = req_q[send_slot].pa;
      dc_req_o[Last].be    = '1;
      dc_req_o[Last].wdata = req_q[send_slot].swap_data;
    end
    // The walker's lookup in DC1 carries the page of its held request.
    if (dc1_vld_q) dc_ppn_o[Last] = req_q[dc1_slot_q].pa[PAddrWidth-1:TagLsb];
    if (dc2_vld_q) begin
      dc_kill_o[Last]       = 1'b0;
      lsu_rsp_o[Last].valid = 1'b0;
    end
    // A refused LSU lookup (its slot possibly taken by the walker) gets DcConflict in DC2.
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (ref_ag[p] && !(send && (p == Last))) dc_req_o[p].valid = 1'b0;
      if (blk2_q[p]) begin
        lsu_rsp_o[p]        = '0;
        lsu_rsp_o[p].valid  = 1'b1;
        lsu_rsp_o[p].status = DcConflict;
        if (!(dc2_vld_q && (p == Last))) dc_kill_o[p] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot sequences
  // ---------------------------------------------------------------------------------------------
  dc_rsp_t dc2_rsp;
  logic    dc2_err;
  logic    cas_equal;

  assign dc2_rsp   = dc_rsp_i[Last];
  assign dc2_err   = dc2_rsp.ecc_err || dc2_rsp.poisoned;
  assign cas_equal = (dc2_rsp.data == req_q[dc2_slot_q].cmp_data);

  // DC2 outcome of the slot's lookup: respond, write, wait or resend.
  always_comb begin : slot_next
    rsp_vld_d = 1'b0;
    rsp_d     = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      st_d[s]    = st_q[s];
      step_d[s]  = step_q[s];
      mshr_we[s] = 1'b0;
      unique case (st_q[s])
        SlIdle: begin
          step_d[s] = StepRead;
          if (req_we[s]) st_d[s] = SlSend;
        end
        SlSend: begin
          if (send && (send_slot == slot_t'(s))) st_d[s] = SlLookup;
        end
        SlLookup: begin
          if (dc2_vld_q && (dc2_slot_q == slot_t'(s))) begin
            // A write step that is not performed (the line left the cache since the read, a
            // conflict, or the line was refetched poisoned) compares again: read step first.
            if ((step_q[s] == StepWrite) && ((dc2_rsp.status != DcHit) || dc2_rsp.poisoned)) begin
              step_d[s] = StepRead;
            end
            unique case (dc2_rsp.status)
              DcHit: begin
                if ((req_q[s].op == elm_mmu_pkg::PtwCas) && (step_q[s] == StepRead) &&
                    !dc2_err && cas_equal) begin
                  // Equal under the lock: send the write.
                  step_d[s] = StepWrite;
                  st_d[s]   = SlSend;
                end else if ((step_q[s] == StepWrite) && dc2_rsp.poisoned) begin
                  st_d[s] = SlSend;
                end else begin
                  rsp_vld_d    = 1'b1;
                  rsp_d.valid  = 1'b1;
                  rsp_d.id     = req_q[s].id;
                  rsp_d.rdata  = (step_q[s] == StepWrite) ? req_q[s].cmp_data : dc2_rsp.data;
                  rsp_d.err    = (step_q[s] == StepRead) && dc2_err;
                  rsp_d.cas_ok = (step_q[s] == StepWrite);
                  st_d[s]      = SlIdle;
                end
              end
              DcMiss: begin
                mshr_we[s] = 1'b1;
                st_d[s]    = SlWaitMshr;
              end
              DcNoMshr: st_d[s] = SlWaitAvail;
              default:  st_d[s] = SlSend;
            endcase
          end
        end
        SlWaitMshr: begin
          // A read may go on when its chunk is written; a write only when the line is valid.
          if (!dc_status_i.busy[mshr_q[s]] ||
              ((step_q[s] == StepRead) &&
               dc_status_i.chunk_done[mshr_q[s]][req_q[s].pa[SetIdxLsb-1:4]])) begin
            st_d[s] = SlSend;
          end
        end
        SlWaitAvail: begin
          if (dc_status_i.mshr_avail) st_d[s] = SlSend;
        end
        default: st_d[s] = SlIdle;
      endcase
      // A lock dropped for a hold restarts the compare-and-set with its read.
      if (lock_q && (lock_slot_q == slot_t'(s)) && hold_i && (st_q[s] != SlLookup)) begin
        step_d[s] = StepRead;
      end
    end
  end

  // The compare-and-set write that the D-cache performs (DC2 hit of the write step; written in
  // DC3). Named for the assertions and for the testbench's memory image (an implicit store).
  logic   ad_write;
  paddr_t ad_write_pa;
  word_t  ad_write_data;

  assign ad_write      = dc2_vld_q && dc2_wr_q && (dc2_rsp.status == DcHit) && !dc2_rsp.poisoned;
  assign ad_write_pa   = req_q[dc2_slot_q].pa;
  assign ad_write_data = req_q[dc2_slot_q].swap_data;

  // ---------------------------------------------------------------------------------------------
  // Lock sequence
  // ---------------------------------------------------------------------------------------------
  // A compare-and-set slot waiting to send takes the lock when it is free and the pipes are not
  // held; the lock ends with its response, or is dropped by a hold outside the pipe.
  logic  cas_want;
  slot_t cas_slot;

  always_comb begin : lock_request
    cas_want = 1'b0;
    cas_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if ((st_q[s] != SlIdle) && (req_q[s].op == elm_mmu_pkg::PtwCas) && !cas_want) begin
        cas_want = 1'b1;
        cas_slot = slot_t'(s);
      end
    end
  end

  always_comb begin : lock_next
    lock_d      = lock_q;
    lock_slot_d = lock_slot_q;
    lock_wait_d = lock_wait_q;
    if (lock_q) begin
      if (lock_wait_q != '0) lock_wait_d = lock_wait_q - wait_cnt_t'(1);
      if (st_d[lock_slot_q] == SlIdle) begin
        lock_d = 1'b0;
      end else if (hold_i && (st_q[lock_slot_q] != SlLookup)) begin
        lock_d = 1'b0;
      end
    end else if (cas_want && (st_q[cas_slot] == SlSend) && !hold_i && !clean_req_i && lock_gnt_i) begin
      lock_d      = 1'b1;
      lock_slot_d = cas_slot;
      lock_wait_d = wait_cnt_t'(LockWait);
    end
  end

  logic lock_take;
  assign lock_take = !lock_q && lock_d;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      st_q        <= '{default: SlIdle};
      step_q      <= '{default: StepRead};
      dc1_vld_q   <= 1'b0;
      dc1_wr_q    <= 1'b0;
      dc2_vld_q   <= 1'b0;
      dc2_wr_q    <= 1'b0;
      dc3_wr_q    <= 1'b0;
      dc1_slot_q  <= '0;
      dc2_slot_q  <= '0;
      lock_q      <= 1'b0;
      lock_slot_q <= '0;
      lock_wait_q <= '0;
      rsp_vld_q   <= 1'b0;
      blk1_q      <= '0;
      blk2_q      <= '0;
    end else begin
      st_q        <= st_d;
      step_q      <= step_d;
      dc1_vld_q   <= send;
      dc1_wr_q    <= send_wr;
      dc2_vld_q   <= dc1_vld_q;
      dc2_wr_q    <= dc1_wr_q;
      dc3_wr_q    <= ad_write;
      dc1_slot_q  <= send_slot;
      dc2_slot_q  <= dc1_slot_q;
      lock_q      <= lock_d;
      lock_slot_q <= lock_slot_d;
      lock_wait_q <= lock_wait_d;
      rsp_vld_q   <= rsp_vld_d;
      blk1_q      <= ref_ag;
      blk2_q      <= blk1_q;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (req_we[s]) req_q[s] <= ptw_req_i;
      if (mshr_we[s]) mshr_q[s] <= dc2_rsp.mshr_idx;
    end
    if (rsp_vld_d) rsp_q <= rsp_d;
    if (lock_take) lock_dw_q <= req_q[cas_slot].pa[PAddrWidth-1:DwLsb];
  end

  always_comb begin : rsp_out
    ptw_rsp_o       = rsp_q;
    ptw_rsp_o.valid = rsp_vld_q;
  end

  // The clean sweep starts only when no walker lookup is in DC1..DC3.
  assign clean_req_o  = clean_req_i && !dc1_vld_q && !dc2_vld_q && !dc3_wr_q;

  assign lock_valid_o = lock_eff;
  assign lock_line_o  = {lock_dw_q[PAddrWidth-1:SetIdxLsb], {SetIdxLsb{1'b0}}};

  // Fields the port does not use: the request's valid bit is replaced by the slot state.
  logic unused_req;
  always_comb begin : unused_fields
    unused_req = rsp_q.valid ^ dc2_rsp.valid ^ dc2_rsp.sc_fail ^ (^ad_write_pa[DwLsb-1:0]);
    for (int unsigned s = 0; s < NumSlots; s++) unused_req ^= req_q[s].valid;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1) begin : gen_chk_agus
    $fatal(1, "elm_dcache_ptw: Cfg.num_agus must be at least 1");
  end
  if (NumSlots < 1 || NumSlots > elm_mmu_pkg::MaxWalkers) begin : gen_chk_slots
    $fatal(1, "elm_dcache_ptw: Cfg.num_walkers must be 1..MaxWalkers");
  end

`ifndef SYNTHESIS
  a_send_free_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send |-> ((!lsu_req_i[Last].valid || ref_ag[Last]) && !hold_i && !clean_req_i))
  else $error("elm_dcache_ptw: walker lookup sent on a busy or held port");
  a_no_send_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !send && !lock_take)
  else $error("elm_dcache_ptw: walker lookup or lock while the pipes are held");
  a_lock_take_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_take |-> lock_gnt_i)
  else $error("elm_dcache_ptw: lock taken while a snoop is open");
  a_rsp_valid_dc2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc2_vld_q |-> dc_rsp_i[Last].valid)
  else $error("elm_dcache_ptw: no D-cache response for the walker lookup");
  a_no_lookup_in_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clean_req_o |-> !send)
  else $error("elm_dcache_ptw: walker lookup during the clean sweep");
  a_lock_cas :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_q |-> ((req_q[lock_slot_q].op == elm_mmu_pkg::PtwCas) && (st_q[lock_slot_q] != SlIdle)))
  else $error("elm_dcache_ptw: lock held without a compare-and-set");
  a_write_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_wr |-> (lock_q && !hold_i))
  else $error("elm_dcache_ptw: compare-and-set write sent without the lock");
  a_ad_write_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ad_write |-> (lock_q && (ad_write_pa[PAddrWidth-1:DwLsb] == lock_dw_q) &&
                    !$isunknown(
      ad_write_data
  )))
  else $error("elm_dcache_ptw: A/D write outside the locked doubleword");
  a_lookup_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc2_vld_q |-> (st_q[dc2_slot_q] == SlLookup))
  else $error("elm_dcache_ptw: DC2 outcome for a slot without a lookup");
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_refused
    a_refused_not_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        blk2_q[gp] |-> (!dc_rsp_i[gp].valid || ((gp == Last) && dc2_vld_q)))
    else $error("elm_dcache_ptw: a refused LSU lookup reached the D-cache");
  end
  // A write step follows a read step of its slot that hit with equal data, and no write-step
  // answer came in between: a write that missed or conflicted is preceded by a new compare.
  logic [NumSlots-1:0] cmp_ok_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : cmp_track
    if (!rst_ni) begin
      cmp_ok_q <= '0;
    end else if (dc2_vld_q) begin
      if (!dc2_wr_q) begin
        cmp_ok_q[dc2_slot_q] <= (dc2_rsp.status == DcHit) && !dc2_err && cas_equal;
      end else begin
        cmp_ok_q[dc2_slot_q] <= 1'b0;
      end
    end
  end
  a_cas_write_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_wr |-> cmp_ok_q[send_slot])
  else $error("elm_dcache_ptw: compare-and-set write without a new equal read");
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({st_q, lock_q, rsp_vld_q}))
  else $error("elm_dcache_ptw: unknown state");
`endif

endmodule : elm_dcache_ptw
