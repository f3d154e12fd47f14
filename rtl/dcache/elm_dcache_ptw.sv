// elm_dcache_ptw: walker port of the D-cache: page-table reads of the MMU's walkers as load
// lookups in the free slots of the last address pipe.
//
// Function: sits on the lookup port of the last pipe between the LSU and elm_dcache. A walker
//   request (one at a time) is sent as a doubleword load lookup in a cycle where the LSU leaves
//   that port idle, so it reads the line as a load does: dirty data is returned, a miss
//   allocates or merges an MSHR. The DC2 outcome is taken from the port's response (the LSU
//   sent nothing in that slot and sees the response as not valid): a hit answers the walker;
//   a miss waits for the MSHR's chunk, no free MSHR waits for mshr_avail, a port conflict
//   retries. Compare-and-set (hardware A/D update) is not implemented on this port: it is
//   answered with err = 1 (the MMU then reports an access fault; the CSR file keeps hardware
//   A/D update off, so the walkers do not send it).
// Latency: a hit answers three cycles after the request is taken when the port is idle
//   (send, DC1, DC2 response registered).
// Handshakes: ptw_req_i valid/ready (ready while no request is held); ptw_rsp_o one cycle.
module elm_dcache_ptw
  import elm_pkg::*;
  import elm_mem_pkg::*;
  import elm_mmu_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    localparam int unsigned NumAgus = Cfg.num_agus  // address pipes
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input  logic                     clk_i,        // core clock
    input  logic                     rst_ni,       // asynchronous reset, active low
    // ---- Walker port (elm_mmu) -----------------------------------------------------------------
    input  ptw_req_t                 ptw_req_i,    // PTE read (or compare-and-set)
    output logic                     ptw_ready_o,  // request taken
    output ptw_rsp_t                 ptw_rsp_o,    // response
    // ---- Lookup ports, LSU side ----------------------------------------------------------------
    input  dc_req_t    [NumAgus-1:0] lsu_req_i,    // AG: requests of the LSU
    input  logic       [NumAgus-1:0] lsu_kill_i,   // DC2: kills of the LSU
    output dc_rsp_t    [NumAgus-1:0] lsu_rsp_o,    // DC2: responses to the LSU
    // ---- Lookup ports, D-cache side ------------------------------------------------------------
    output dc_req_t    [NumAgus-1:0] dc_req_o,     // AG: requests to the D-cache
    output logic       [NumAgus-1:0] dc_kill_o,    // DC2: kills to the D-cache
    input  dc_rsp_t    [NumAgus-1:0] dc_rsp_i,     // DC2: responses of the D-cache
    input  dc_status_t               dc_status_i   // MSHR state
);

  localparam int unsigned Last = NumAgus - 1;  // the pipe whose idle slots are used

  typedef enum logic [2:0] {
    PtwIdle      = 3'd0,  // no request held
    PtwSend      = 3'd1,  // waits for an idle slot of the port
    PtwLookup    = 3'd2,  // lookup in DC1 or DC2
    PtwWaitMshr  = 3'd3,  // missed: waits for the MSHR's chunk
    PtwWaitAvail = 3'd4,  // no MSHR: waits for mshr_avail
    PtwRespond   = 3'd5   // response registered, driven this cycle
  } ptw_state_e;

  ptw_state_e       st_q;
  ptw_state_e       st_d;
  ptw_req_t         req_q;  // the request held
  logic       [1:0] inflight_q;  // the lookup is in DC1 ([0]) or DC2 ([1])
  logic       [1:0] inflight_d;
  mshr_idx_t        mshr_q;
  logic             mshr_we;
  ptw_rsp_t         rsp_q;
  logic             rsp_we;
  ptw_rsp_t         rsp_d;

  logic             take;  // request taken
  logic             send;  // lookup sent this cycle
  logic             dc2;  // the lookup's response is on the port
  chunk_t           chunk;

  assign ptw_ready_o = (st_q == PtwIdle);
  assign take        = ptw_req_i.valid && ptw_ready_o;
  assign send        = (st_q == PtwSend) && !lsu_req_i[Last].valid;
  assign dc2         = inflight_q[1];
  assign chunk       = req_q.pa[SetIdxLsb-1:4];

  // ---------------------------------------------------------------------------------------------
  // Port multiplexing
  // ---------------------------------------------------------------------------------------------
  always_comb begin : port_mux
    dc_req_o  = lsu_req_i;
    dc_kill_o = lsu_kill_i;
    lsu_rsp_o = dc_rsp_i;
    if (send) begin
      dc_req_o[Last]       = '0;
      dc_req_o[Last].valid = 1'b1;
      dc_req_o[Last].op    = DcOpLoad;
      dc_req_o[Last].pa    = req_q.pa;
    end
    if (dc2) begin
      dc_kill_o[Last]       = 1'b0;
      lsu_rsp_o[Last].valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  always_comb begin : seq_next
    st_d       = st_q;
    inflight_d = {inflight_q[0], send};
    mshr_we    = 1'b0;
    rsp_we     = 1'b0;
    rsp_d      = '0;
    rsp_d.id   = req_q.id;
    unique case (st_q)
      PtwIdle: begin
        if (take) st_d = PtwSend;
      end
      PtwSend: begin
        if (req_q.op == PtwCas) begin
          // Compare-and-set is not implemented here (see the header).
          rsp_d.err = 1'b1;
          rsp_we    = 1'b1;
          st_d      = PtwRespond;
        end else if (send) begin
          st_d = PtwLookup;
        end
      end
      PtwLookup: begin
        if (dc2) begin
          unique case (dc_rsp_i[Last].status)
            DcHit: begin
              rsp_d.rdata = dc_rsp_i[Last].data;
              rsp_d.err   = dc_rsp_i[Last].ecc_err || dc_rsp_i[Last].poisoned;
              rsp_we      = 1'b1;
              st_d        = PtwRespond;
            end
            DcMiss: begin
              mshr_we = 1'b1;
              st_d    = PtwWaitMshr;
            end
            DcNoMshr: st_d = PtwWaitAvail;
            default:  st_d = PtwSend;
          endcase
        end
      end
      PtwWaitMshr: begin
        if (!dc_status_i.busy[mshr_q] || dc_status_i.chunk_done[mshr_q][chunk]) st_d = PtwSend;
      end
      PtwWaitAvail: begin
        if (dc_status_i.mshr_avail) st_d = PtwSend;
      end
      PtwRespond: st_d = PtwIdle;
      default:    st_d = PtwIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      st_q       <= PtwIdle;
      inflight_q <= '0;
    end else begin
      st_q       <= st_d;
      inflight_q <= inflight_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (take) req_q <= ptw_req_i;
    if (mshr_we) mshr_q <= dc_rsp_i[Last].mshr_idx;
    if (rsp_we) rsp_q <= rsp_d;
  end

  always_comb begin : rsp_out
    ptw_rsp_o        = rsp_q;
    ptw_rsp_o.valid  = (st_q == PtwRespond);
    ptw_rsp_o.cas_ok = 1'b0;
  end

  // Fields the port does not use: the request's valid bit is replaced by the state; compare and
  // swap data belong to the compare-and-set.
  logic unused_req;
  assign unused_req = ^{req_q.valid, req_q.cmp_data, req_q.swap_data, rsp_q.valid, rsp_q.cas_ok};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumAgus < 1) begin : gen_chk_agus
    $fatal(1, "elm_dcache_ptw: Cfg.num_agus must be at least 1");
  end

`ifndef SYNTHESIS
  a_send_idle_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> !lsu_req_i[Last].valid)
  else $error("elm_dcache_ptw: walker lookup sent on a busy port");
  a_rsp_valid_dc2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc2 |-> dc_rsp_i[Last].valid)
  else $error("elm_dcache_ptw: no D-cache response for the walker lookup");
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({send, inflight_q}))
  else $error("elm_dcache_ptw: two walker lookups in the pipe");
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(st_q))
  else $error("elm_dcache_ptw: unknown state");
`endif

endmodule : elm_dcache_ptw
