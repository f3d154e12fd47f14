// elm_dcache_ptw: walker port of the D-cache: page-table reads and A/D compare-and-set of the
// MMU's walkers as lookups in the AG slots of the last address pipe.
//
// Function: sits on the lookup ports between the LSU and elm_dcache. Cfg.num_walkers request
//   slots; each walks its own sequence, so a second walk is served while the first waits for
//   its D-cache miss. A read is one doubleword load lookup; a select register decided in the
//   cycle before gives it the last pipe's AG slot (that slot's LSU lookup is not sent and
//   answers DcConflict in DC2). A compare-and-set locks the PTE doubleword: an LSU lookup of its
//   page offset (the LSU's page arrives in DC1) is found in DC1 from registered values, killed
//   in DC2 and answered DcConflict. It waits three cycles for older writes to leave DC3, reads,
//   compares all 64 bits and, if equal, writes swap_data with a store lookup; the lock ends when
//   the write has left DC3. The lock is taken only with lock_gnt_i (no snoop open), and the
//   snoops wait while it is held (lock_valid_o); it lasts ten cycles when both lookups hit.
//   A write step that is not a DcHit without poison starts again from the read under the lock.
//   No lookup is sent while hold_i (head sequencer, FENCE.I) or clean_req_i is high; a lock not
//   in the pipe is dropped by hold_i. The clean request passes with no walker lookup in DC1..DC3.
// Latency: a read hit answers three cycles after the request is taken; a compare-and-set about
//   nine. Input-to-output paths: the port muxes only, selected by registers.
// Handshakes: ptw_req_i valid/ready (ready while a slot is free); ptw_rsp_o one cycle, one per
//   request, in any order between slots; lock_gnt_i a same-cycle permission, lock_valid_o a level.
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
  typedef logic [TagLsb-1:DwLsb] off_t;  // doubleword page offset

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

  // Walker lookup select of the last pipe's AG slot, decided in the cycle before.
  logic                       sel_q;  // the AG slot carries the walker lookup of sel_slot_q
  logic                       sel_d;
  slot_t                      sel_slot_q;
  slot_t                      sel_slot_d;

  // LSU lookups answered DcConflict in DC2: displaced from the last pipe's AG slot by the walker
  // (not sent), or of the locked doubleword's page offset (sent, found in DC1, killed in DC2).
  logic        [ NumAgus-1:0] lsu_sent;  // AG: the LSU lookup goes to the D-cache
  logic        [ NumAgus-1:0] disp_ag;  // AG: the LSU lookup is displaced by the walker's
  logic        [ NumAgus-1:0] disp1_q;
  logic        [ NumAgus-1:0] disp2_q;
  logic        [ NumAgus-1:0] dc1_lsu_q;  // DC1: an LSU lookup in the D-cache
  off_t        [ NumAgus-1:0] dc1_off_q;  // DC1: its PA[11:3]
  logic                       dc1_lock_q;  // DC1: the lock was effective in the lookups' AG
  off_t                       dc1_lock_off_q;  // DC1: the locked doubleword's PA[11:3] then
  logic        [ NumAgus-1:0] conf_dc1;  // DC1: an LSU lookup of the locked page offset
  logic        [ NumAgus-1:0] conf2_q;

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
  // Lock and walker select of the last pipe's AG slot
  // ---------------------------------------------------------------------------------------------
  // The lock also covers the walker's own write until it has left DC3, so that no LSU lookup
  // reads the doubleword before the new value is in the array.
  assign lock_eff = lock_q || dc1_wr_q || dc2_wr_q || dc3_wr_q;

  // A slot is ready to send: reads at once; a compare-and-set step only while it holds the lock
  // and the lock wait has run out. slot_rdy is this cycle's (assertions), slot_rdy_nx the next
  // cycle's from the next state (a request taken now is in req_q then).
  logic [NumSlots-1:0] slot_rdy;
  logic [NumSlots-1:0] slot_rdy_nx;

  always_comb begin : send_ready
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_rdy[s] = (st_q[s] == SlSend) && ((req_q[s].op == elm_mmu_pkg::PtwRead) ||
                    (lock_q && (lock_slot_q == slot_t'(s)) && (lock_wait_q == '0)));
    end
  end

  always_comb begin : send_ready_next
    for (int unsigned s = 0; s < NumSlots; s++) begin
      elm_mmu_pkg::ptw_op_e op_nx;
      op_nx = req_we[s] ? ptw_req_i.op : req_q[s].op;
      slot_rdy_nx[s] = (st_d[s] == SlSend) && ((op_nx == elm_mmu_pkg::PtwRead) ||
                       (lock_d && (lock_slot_d == slot_t'(s)) && (lock_wait_d == '0)));
    end
  end

  // The select for the next cycle: the lock's slot first (a snoop waits while the lock is held,
  // so its duration must not depend on the LSU's traffic), then the lowest ready slot. The
  // walker takes the slot without looking at the LSU's lookup of that cycle, so that the AG
  // multiplexer into dc_req_o has a registered select; none while the pipes are held or the
  // clean sweep is requested (a hold of one cycle costs one cycle more).
  always_comb begin : send_select
    sel_d      = lock_d && slot_rdy_nx[lock_slot_d];
    sel_slot_d = lock_slot_d;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_rdy_nx[s] && !sel_d) begin
        sel_d      = 1'b1;
        sel_slot_d = slot_t'(s);
      end
    end
    if (hold_i || clean_req_i) sel_d = 1'b0;
  end

  // A hold or clean request that rises in the select's cycle cancels the lookup: the slot stays
  // in Send (these two gates sit only on the last pipe's valid bit).
  logic  send;
  slot_t send_slot;
  logic  sel_wr;  // the selected lookup is the write of a compare-and-set
  logic  send_wr;

  assign send = sel_q && !hold_i && !clean_req_i;
  assign send_slot = sel_slot_q;
  assign sel_wr    = (req_q[sel_slot_q].op == elm_mmu_pkg::PtwCas) &&
                     (step_q[sel_slot_q] == StepWrite);
  assign send_wr = send && sel_wr;

  // ---------------------------------------------------------------------------------------------
  // LSU lookups refused: displaced (AG) and locked page offset (DC1)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : lsu_ag
    for (int unsigned p = 0; p < NumAgus; p++) begin
      disp_ag[p]  = (p == Last) && sel_q && lsu_req_i[p].valid;
      lsu_sent[p] = lsu_req_i[p].valid && !((p == Last) && sel_q);
    end
  end

  // The LSU's page arrives only in DC1: every lookup of the locked doubleword's page offset is
  // refused (a superset of the doubleword, for the few cycles of a lock). The compare uses the
  // AG-to-DC1 registers only; the lock state is the one of the lookup's AG cycle.
  always_comb begin : lock_conflict
    for (int unsigned p = 0; p < NumAgus; p++) begin
      conf_dc1[p] = dc1_lsu_q[p] && dc1_lock_q && (dc1_off_q[p] == dc1_lock_off_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port multiplexing (every select a register; hold_i and clean_req_i gate one valid bit)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : port_mux
    dc_req_o  = lsu_req_i;
    dc_ppn_o  = lsu_ppn_i;
    dc_kill_o = lsu_kill_i;
    lsu_rsp_o = dc_rsp_i;
    if (sel_q) begin
      dc_req_o[Last]       = '0;
      dc_req_o[Last].valid = send;
      dc_req_o[Last].op    = sel_wr ? DcOpStore : DcOpLoad;
      dc_req_o[Last].pa    = req_q[sel_slot_q].pa;
      dc_req_o[Last].be    = '1;
      dc_req_o[Last].wdata = req_q[sel_slot_q].swap_data;
    end
    // The walker's lookup in DC1 carries the page of its held request.
    if (dc1_vld_q) dc_ppn_o[Last] = req_q[dc1_slot_q].pa[PAddrWidth-1:TagLsb];
    // DC2: a lookup of the locked page offset is killed (no allocation, no write); a refused
    // lookup gets DcConflict.
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (conf2_q[p]) dc_kill_o[p] = 1'b1;
      if (conf2_q[p] || disp2_q[p]) begin
        lsu_rsp_o[p]        = '0;
        lsu_rsp_o[p].valid  = 1'b1;
        lsu_rsp_o[p].status = DcConflict;
      end
    end
    // The walker's own lookup in DC2: not killed, its response not the LSU's.
    if (dc2_vld_q) begin
      dc_kill_o[Last] = 1'b0;
      if (!disp2_q[Last]) lsu_rsp_o[Last].valid = 1'b0;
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
    end else if (cas_want && (st_q[cas_slot] == SlSend) && !hold_i && !clean_req_i &&
                 lock_gnt_i) begin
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
      sel_q       <= 1'b0;
      sel_slot_q  <= '0;
      disp1_q     <= '0;
      disp2_q     <= '0;
      dc1_lsu_q   <= '0;
      dc1_lock_q  <= 1'b0;
      conf2_q     <= '0;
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
      sel_q       <= sel_d;
      sel_slot_q  <= sel_slot_d;
      disp1_q     <= disp_ag;
      disp2_q     <= disp1_q;
      dc1_lsu_q   <= lsu_sent;
      dc1_lock_q  <= lock_eff;
      conf2_q     <= conf_dc1;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (req_we[s]) req_q[s] <= ptw_req_i;
      if (mshr_we[s]) mshr_q[s] <= dc2_rsp.mshr_idx;
    end
    if (rsp_vld_d) rsp_q <= rsp_d;
    if (lock_take) lock_dw_q <= req_q[cas_slot].pa[PAddrWidth-1:DwLsb];
    for (int unsigned p = 0; p < NumAgus; p++) begin
      if (lsu_sent[p]) dc1_off_q[p] <= lsu_req_i[p].pa[TagLsb-1:DwLsb];
    end
    if (lock_eff) dc1_lock_off_q <= lock_dw_q[TagLsb-1:DwLsb];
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
  // The select register was decided from the next state: its slot is ready now.
  a_sel_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_q |-> slot_rdy[sel_slot_q])
  else $error("elm_dcache_ptw: walker select of a slot that is not ready to send");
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc2_vld_q |-> (st_q[dc2_slot_q] == SlLookup))
  else $error("elm_dcache_ptw: DC2 outcome for a slot without a lookup");
  // Lock rule, checked on the full doubleword: an LSU lookup that reached the D-cache while the
  // lock was effective in its AG cycle, with the locked doubleword as its address (page from
  // DC1), is killed in DC2 and answered DcConflict. Own registers, from the ports.
  logic     [NumAgus-1:0]             chk_sent1_q;  // DC1: an LSU lookup reached the D-cache
  logic     [NumAgus-1:0][TagLsb-1:0] chk_off1_q;
  logic                               chk_lock1_q;
  dw_addr_t                           chk_dw1_q;
  logic     [NumAgus-1:0]             chk_hit2_q;  // DC2: it is of the locked doubleword
  always_ff @(posedge clk_i or negedge rst_ni) begin : chk_lock_ctrl
    if (!rst_ni) begin
      chk_sent1_q <= '0;
      chk_lock1_q <= 1'b0;
      chk_hit2_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NumAgus; p++) begin
        chk_sent1_q[p] <= dc_req_o[p].valid && !((p == Last) && send);
        chk_hit2_q[p]  <= chk_sent1_q[p] && chk_lock1_q &&
                          ({lsu_ppn_i[p], chk_off1_q[p][TagLsb-1:DwLsb]} == chk_dw1_q);
      end
      chk_lock1_q <= lock_valid_o;
    end
  end
  always_ff @(posedge clk_i) begin : chk_lock_data
    for (int unsigned p = 0; p < NumAgus; p++) chk_off1_q[p] <= lsu_req_i[p].pa[TagLsb-1:0];
    chk_dw1_q <= lock_dw_q;
  end
  for (genvar gp = 0; gp < NumAgus; gp++) begin : gen_chk_refused
    a_locked_dw_refused :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_hit2_q[gp] |-> (dc_kill_o[gp] && lsu_rsp_o[gp].valid &&
                            (lsu_rsp_o[gp].status == DcConflict)))
    else $error("elm_dcache_ptw: an LSU lookup of the locked doubleword was not refused");
    // Every LSU lookup is answered in its DC2 cycle: by the D-cache or with DcConflict.
    a_lsu_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsu_req_i[gp].valid |-> ##2 lsu_rsp_o[gp].valid)
    else $error("elm_dcache_ptw: an LSU lookup got no response in DC2");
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
