// elm_ic_refill: miss entries (MSHRs) and the AXI4 read port of the L1 instruction cache.
//
// Function: Cfg.icache_misses entries, each one line refill: one AR (WRAP, 4 beats of 16 bytes,
//   critical block first, ID = entry index), R beats of any entry in any interleaving. Each R
//   beat is registered and presented on the write port in the next cycle (the cache steals its
//   RAM port for that cycle: busy_o). The first beat of a line asks the cache to invalidate the
//   victim way, the last good beat to write the tag. A beat with SLVERR/DECERR marks the entry
//   failed; its remaining beats are drained without writes; a failed demand line is reported on
//   fault_line_o when its last beat arrives.
// Handshakes: AR valid/ready (payload from registers, stable while waiting); R ready always
//   high; AW and W never valid, B ready high.
// Latency: R beat in cycle c -> RAM write in c + 1 -> block readable by a request in c + 2.
module elm_ic_refill
  import elm_pkg::*;
  import elm_bus_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI4 response channels
    parameter int unsigned LineAddrWidth = 50,  // line tag: PA[55:6], above it cache-only bits
    parameter int unsigned WayIdxWidth = 2  // way index bits
) (
    // ---- Clock and reset -----------------------------------------------------------------------
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Allocation from the lookup (F1) -------------------------------------------------------
    input logic alloc_valid_i,  // allocate a free entry
    input logic [LineAddrWidth-1:0] alloc_line_i,  // line address
    input logic [1:0] alloc_blk_i,  // critical block in the line
    input logic [WayIdxWidth-1:0] alloc_way_i,  // victim way
    input logic alloc_prefetch_i,  // next-line prefetch
    output logic free_o,  // an entry is free
    // ---- Entry state for the lookup ------------------------------------------------------------
    output logic [Cfg.icache_misses-1:0] mshr_valid_o,  // entry busy
    output logic [Cfg.icache_misses-1:0][LineAddrWidth-1:0] mshr_line_o,  // line address
    output logic [Cfg.icache_misses-1:0][WayIdxWidth-1:0] mshr_way_o,  // victim way
    output logic [Cfg.icache_misses-1:0][3:0] mshr_mask_o,  // blocks written and readable
    // ---- RAM write port (cycle after the R beat) -----------------------------------------------
    output logic busy_o,  // a beat is written this cycle
    output logic wr_valid_o,  // write the data RAM
    output logic [LineAddrWidth-1:0] wr_line_o,  // line of the beat
    output logic [WayIdxWidth-1:0] wr_way_o,  // way written
    output logic [1:0] wr_blk_o,  // block in the line
    output logic [127:0] wr_data_o,  // beat data
    output logic wr_first_o,  // first beat: drop the victim
    output logic wr_last_o,  // last good beat: write the tag
    output logic wr_prefetch_o,  // the beat belongs to a next-line prefetch
    output logic fault_valid_o,  // a demand line failed
    output logic [LineAddrWidth-1:0] fault_line_o,  // its line address
    output logic [elm_cfg_pkg::idx_width(Cfg.icache_misses)-1:0] fault_idx_o,  // its entry
    output logic idle_o,  // no entry busy, no beat held
    // ---- AXI4 port -----------------------------------------------------------------------------
    output axi_req_t axi_req_o,  // AR channel, R ready
    input axi_rsp_t axi_rsp_i  // AR ready, R channel
);

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumMshrs = Cfg.icache_misses;
  localparam int unsigned MshrIdxWidth = elm_cfg_pkg::idx_width(NumMshrs);
  localparam logic [1:0] LastBeat = 2'd3;
  localparam int unsigned PaLineWidth = AxiAddrWidth - 6;  // physical line address PA[55:6]

  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;

  typedef struct packed {
    logic                     valid;     // refill in progress
    logic [LineAddrWidth-1:0] line;      // physical line address
    logic [WayIdxWidth-1:0]   way;       // victim way
    logic [1:0]               crit;      // first block of the WRAP burst
    logic [1:0]               beats;     // beats received
    logic [3:0]               mask;      // blocks written
    logic                     ar_pend;   // AR not yet accepted
    logic                     failed;    // a beat answered SLVERR or DECERR
    logic                     prefetch;  // next-line prefetch (no fault recorded)
  } mshr_t;

  mshr_t     [NumMshrs-1:0] mshr_q;
  mshr_t     [NumMshrs-1:0] mshr_d;

  // Registered R beat.
  logic                     beat_valid_q;
  mshr_idx_t                beat_id_q;
  logic      [       127:0] beat_data_q;
  logic                     beat_err_q;

  // ---------------------------------------------------------------------------------------------
  // Free entry and AR selection (lowest index first)
  // ---------------------------------------------------------------------------------------------
  logic      [NumMshrs-1:0] free_vec;
  mshr_idx_t                free_idx;  // lowest free entry
  logic      [NumMshrs-1:0] ar_vec;
  mshr_idx_t                ar_first;  // lowest entry waiting for its AR
  logic                     ar_any;
  mshr_idx_t                ar_idx;  // entry presented on AR
  logic                     ar_wait_q;  // AR presented and not accepted: keep the entry
  mshr_idx_t                ar_wait_idx_q;

  for (genvar m = 0; m < NumMshrs; m++) begin : gen_vec
    assign free_vec[m]     = !mshr_q[m].valid;
    assign ar_vec[m]       = mshr_q[m].valid && mshr_q[m].ar_pend;
    assign mshr_valid_o[m] = mshr_q[m].valid;
    assign mshr_line_o[m]  = mshr_q[m].line;
    assign mshr_way_o[m]   = mshr_q[m].way;
    assign mshr_mask_o[m]  = mshr_q[m].failed ? 4'b0 : mshr_q[m].mask;
  end

  elm_prio_enc #(
      .N(NumMshrs)
  ) u_free_enc (
      .in_i   (free_vec),
      .idx_o  (free_idx),
      .valid_o(free_o)
  );

  elm_prio_enc #(
      .N(NumMshrs)
  ) u_ar_enc (
      .in_i   (ar_vec),
      .idx_o  (ar_first),
      .valid_o(ar_any)
  );

  // AXI requires a stable AR payload until it is accepted: an entry allocated meanwhile with a
  // lower index waits.
  assign ar_idx = ar_wait_q ? ar_wait_idx_q : ar_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ar_wait_reg
    if (!rst_ni) begin
      ar_wait_q     <= 1'b0;
      ar_wait_idx_q <= '0;
    end else begin
      ar_wait_q     <= ar_any && !axi_rsp_i.ar_ready;
      ar_wait_idx_q <= ar_idx;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI channels
  // ---------------------------------------------------------------------------------------------
  logic ar_fire;

  always_comb begin : axi_out
    axi_req_o          = '0;
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.ar_valid = ar_any;
    axi_req_o.ar.id    = axi_id_t'(ar_idx);
    axi_req_o.ar.addr  = {mshr_q[ar_idx].line[PaLineWidth-1:0], mshr_q[ar_idx].crit, 4'b0000};
    axi_req_o.ar.len   = 8'd3;
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.ar.burst = AxiBurstWrap;
    axi_req_o.ar.lock  = 1'b0;
    axi_req_o.ar.cache = AxiCacheWriteBack;
    axi_req_o.ar.prot  = 3'b101;  // instruction, secure, privileged
    axi_req_o.ar.qos   = 4'd0;
  end

  assign ar_fire = ar_any && axi_rsp_i.ar_ready;

  // ---------------------------------------------------------------------------------------------
  // R beat register (datapath under enable, valid reset)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : beat_valid_reg
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= axi_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin : beat_data_reg
    if (axi_rsp_i.r_valid) begin
      beat_id_q   <= mshr_idx_t'(axi_rsp_i.r.id);
      beat_data_q <= axi_rsp_i.r.data;
      beat_err_q  <= (axi_rsp_i.r.resp == AxiRespSlverr) || (axi_rsp_i.r.resp == AxiRespDecerr);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write port of the beat held in the register
  // ---------------------------------------------------------------------------------------------
  mshr_t beat_mshr;
  logic  beat_fail;
  logic  beat_last;

  assign beat_mshr     = mshr_q[beat_id_q];
  assign beat_fail     = beat_err_q || beat_mshr.failed;
  assign beat_last     = (beat_mshr.beats == LastBeat);

  assign busy_o        = beat_valid_q;
  assign wr_valid_o    = beat_valid_q && !beat_fail;
  assign wr_line_o     = beat_mshr.line;
  assign wr_way_o      = beat_mshr.way;
  assign wr_blk_o      = beat_mshr.crit + beat_mshr.beats;
  assign wr_data_o     = beat_data_q;
  assign wr_first_o    = beat_valid_q && (beat_mshr.beats == 2'd0);
  assign wr_last_o     = beat_valid_q && !beat_fail && beat_last;
  assign fault_valid_o = beat_valid_q && beat_fail && beat_last && !beat_mshr.prefetch;
  assign fault_line_o  = beat_mshr.line;
  assign fault_idx_o   = beat_id_q;
  assign wr_prefetch_o = beat_mshr.prefetch;
  assign idle_o        = !beat_valid_q && (free_vec == '1);

  // Channels and fields the read-only port does not use.
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.last, beat_mshr.mask};

  // ---------------------------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : mshr_next
    mshr_d = mshr_q;
    if (ar_fire) begin
      mshr_d[ar_idx].ar_pend = 1'b0;
    end
    if (beat_valid_q) begin
      mshr_d[beat_id_q].beats = beat_mshr.beats + 2'd1;
      if (beat_fail) begin
        mshr_d[beat_id_q].failed = 1'b1;
      end else begin
        mshr_d[beat_id_q].mask[wr_blk_o] = 1'b1;
      end
      if (beat_last) begin
        mshr_d[beat_id_q].valid = 1'b0;
      end
    end
    if (alloc_valid_i) begin
      mshr_d[free_idx].valid    = 1'b1;
      mshr_d[free_idx].line     = alloc_line_i;
      mshr_d[free_idx].way      = alloc_way_i;
      mshr_d[free_idx].crit     = alloc_blk_i;
      mshr_d[free_idx].beats    = 2'd0;
      mshr_d[free_idx].mask     = 4'b0;
      mshr_d[free_idx].ar_pend  = 1'b1;
      mshr_d[free_idx].failed   = 1'b0;
      mshr_d[free_idx].prefetch = alloc_prefetch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : mshr_reg
    if (!rst_ni) begin
      mshr_q <= '0;
    end else begin
      mshr_q <= mshr_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (LineAddrWidth < PaLineWidth) begin : gen_chk_line
    $fatal(1, "elm_ic_refill: LineAddrWidth must hold the physical line address");
  end
  if (NumMshrs < 2 || NumMshrs > 16) begin : gen_chk_mshrs
    $fatal(1, "Cfg.icache_misses must be between 2 and 16");
  end
  if (!elm_cfg_pkg::is_pow2(NumMshrs)) begin : gen_chk_mshrs_pow2
    $fatal(1, "Cfg.icache_misses must be a power of two");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_o)
  else $error("elm_ic_refill: allocation without a free entry");
  a_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> (32'(axi_rsp_i.r.id) < NumMshrs))
  else $error("elm_ic_refill: R beat with an unknown ID");
  a_beat_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q |-> (beat_mshr.valid && !beat_mshr.ar_pend))
  else $error("elm_ic_refill: R beat for an entry without an accepted AR");
  a_last_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> (axi_rsp_i.r.last == (mshr_q[mshr_idx_t'(axi_rsp_i.r.id)].beats
                                                 + 2'(beat_valid_q &&
                                                      beat_id_q == mshr_idx_t'(axi_rsp_i.r.id))
                                                 == LastBeat)))
  else $error("elm_ic_refill: RLAST does not match the fourth beat");
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> $stable(
      axi_req_o.ar
  ))
  else $error("elm_ic_refill: AR payload changed while waiting");
`endif

endmodule
