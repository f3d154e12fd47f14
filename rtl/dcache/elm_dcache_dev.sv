// elm_dcache_dev: device (non-cacheable, strongly ordered) access port of the data side.
//
// Function: one access at a time. A load is one AR (ID 0, len 0, size of the access, AxCACHE
//   device) and returns the doubleword holding the address from the 16-byte R beat; a store is
//   one AW and one W beat (data and strobes on the address's 16-byte lane) and returns the B
//   outcome. SLVERR/DECERR set rsp.err (a precise access fault in the LSU).
// Latency: AR/AW valid the cycle after the request is accepted; the response one cycle after
//   the R or B handshake.
// Handshakes: req_i.valid/ready_o (ready only when idle); AXI4 valid/ready, payloads from
//   registers.
module elm_dcache_dev
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t   // AXI4 response channels
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic        clk_i,      // clock
    input  logic        rst_ni,     // asynchronous reset, active low
    // ---- Request and response -------------------------------------------------------------------
    input  dc_dev_req_t req_i,      // access (valid held until ready)
    output logic        ready_o,    // idle: the request is taken
    output dc_dev_rsp_t rsp_o,      // one-cycle response
    // ---- Device AXI4 port -----------------------------------------------------------------------
    output axi_req_t    axi_req_o,  // AR, AW, W and R/B ready
    input  axi_rsp_t    axi_rsp_i   // R, B and AR/AW/W ready
);

  typedef enum logic [2:0] {
    DevIdle = 3'd0,  // no access
    DevAr   = 3'd1,  // AR valid
    DevR    = 3'd2,  // waiting for R
    DevAwW  = 3'd3,  // AW and/or W valid
    DevB    = 3'd4   // waiting for B
  } dev_state_e;

  dev_state_e state_q, state_d;
  /* verilator lint_off UNUSEDSIGNAL */  // valid and we of the held request are not needed
  dc_dev_req_t acc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_done_q, aw_done_d;
  logic w_done_q, w_done_d;
  dc_dev_rsp_t rsp_q, rsp_d;

  logic accept;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;

  assign ready_o = (state_q == DevIdle);
  assign accept  = req_i.valid && ready_o;

  always_comb begin : axi_out
    axi_req_o          = '0;
    axi_req_o.ar_valid = (state_q == DevAr);
    axi_req_o.ar.addr  = acc_q.addr;
    axi_req_o.ar.size  = {1'b0, acc_q.size};
    axi_req_o.ar.burst = elm_bus_pkg::AxiBurstIncr;
    axi_req_o.ar.cache = elm_bus_pkg::AxiCacheDevice;
    axi_req_o.ar.prot  = 3'b010;
    axi_req_o.aw_valid = (state_q == DevAwW) && !aw_done_q;
    axi_req_o.aw.addr  = acc_q.addr;
    axi_req_o.aw.size  = {1'b0, acc_q.size};
    axi_req_o.aw.burst = elm_bus_pkg::AxiBurstIncr;
    axi_req_o.aw.cache = elm_bus_pkg::AxiCacheDevice;
    axi_req_o.aw.prot  = 3'b010;
    axi_req_o.w_valid  = (state_q == DevAwW) && !w_done_q;
    axi_req_o.w.data   = {acc_q.wdata, acc_q.wdata};
    axi_req_o.w.strb   = acc_q.addr[3] ? {acc_q.be, 8'h00} : {8'h00, acc_q.be};
    axi_req_o.w.last   = 1'b1;
    axi_req_o.r_ready  = (state_q == DevR);
    axi_req_o.b_ready  = (state_q == DevB);
  end

  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign r_fire  = (state_q == DevR) && axi_rsp_i.r_valid;
  assign b_fire  = (state_q == DevB) && axi_rsp_i.b_valid;

  always_comb begin : fsm
    state_d   = state_q;
    aw_done_d = aw_done_q;
    w_done_d  = w_done_q;
    unique case (state_q)
      DevIdle: begin
        if (accept) begin
          state_d   = req_i.we ? DevAwW : DevAr;
          aw_done_d = 1'b0;
          w_done_d  = 1'b0;
        end
      end
      DevAr: if (ar_fire) state_d = DevR;
      DevR: if (r_fire) state_d = DevIdle;
      DevAwW: begin
        aw_done_d = aw_done_q | aw_fire;
        w_done_d  = w_done_q | w_fire;
        if ((aw_done_q || aw_fire) && (w_done_q || w_fire)) state_d = DevB;
      end
      DevB: if (b_fire) state_d = DevIdle;
      default: state_d = DevIdle;
    endcase
  end

  always_comb begin : rsp_next
    rsp_d = '0;
    if (r_fire) begin
      rsp_d.valid = 1'b1;
      rsp_d.rdata = acc_q.addr[3] ? axi_rsp_i.r.data[127:64] : axi_rsp_i.r.data[63:0];
      rsp_d.err   = axi_rsp_i.r.resp[1];
    end
    if (b_fire) begin
      rsp_d.valid = 1'b1;
      rsp_d.we    = 1'b1;
      rsp_d.err   = axi_rsp_i.b.resp[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q   <= DevIdle;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
      rsp_q     <= '0;
    end else begin
      state_q   <= state_d;
      aw_done_q <= aw_done_d;
      w_done_q  <= w_done_d;
      rsp_q     <= rsp_d;
    end
  end

  always_ff @(posedge clk_i) begin : acc_regs
    if (accept) acc_q <= req_i;
  end

  assign rsp_o = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i.valid && !ready_o) |=> req_i.valid && $stable(
      req_i
  ))
  else $error("elm_dcache_dev: request dropped or changed before ready");
  a_r_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> axi_rsp_i.r.last)
  else $error("elm_dcache_dev: device read returned more than one beat");
  a_no_stray_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> (state_q == DevR))
  else $error("elm_dcache_dev: R beat without an outstanding read");
  a_no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> (state_q == DevB))
  else $error("elm_dcache_dev: B response without an outstanding write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : elm_dcache_dev
