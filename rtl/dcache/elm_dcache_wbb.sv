// elm_dcache_wbb: write-back buffer of the L1 data cache and its write-back AXI port.
//
// Function: Cfg.wbb_entries dirty lines on their way to memory. An entry is reserved when an
//   MSHR picks a dirty victim (reserve_*), receives the victim's eight SECDED code words from
//   the data macros (fill_*), then sends one AW (ID = entry index, INCR, 4 x 16 bytes) and its
//   four W beats, each beat decoded by two SECDED decoders (a single-bit error is corrected,
//   every error is reported on err_o). The entry is freed by its B response; SLVERR or DECERR
//   pulses bus_err_o. Entries send one at a time, so W follows AW order: the oldest capture
//   first (an age matrix written at each fill), and never while another entry of the same line
//   waits for its B (the AXI IDs differ, so two write-backs of one line in flight at once could
//   reach memory in either order). Write-backs of one line leave oldest first, one at a time.
// Latency: AW at the earliest one cycle after the fill; one W beat per cycle after AW.
// Handshakes: AXI4 AW/W/B valid/ready; payloads come from registers and are stable until ready.
module elm_dcache_wbb
  import elm_pkg::*;
  import elm_mem_pkg::*;
#(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp,  // configuration
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI4 request channels
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI4 response channels
    localparam int unsigned NumWbb = Cfg.wbb_entries,
    localparam int unsigned WbbW = elm_cfg_pkg::idx_width(Cfg.wbb_entries),
    localparam int unsigned LineW = PAddrWidth - SetIdxLsb
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // ---- Reservation (MSHR allocation with a dirty victim) -------------------------------------
    input logic reserve_valid_i,  // reserve free_idx_o
    input logic [LineW-1:0] reserve_line_i,  // victim line address
    output logic free_o,  // an entry is free
    output logic [WbbW-1:0] free_idx_o,  // lowest free entry
    // ---- Victim data (the cycle after the readout) ----------------------------------------------
    input logic fill_valid_i,  // victim codes are on fill_code_i
    input logic [WbbW-1:0] fill_idx_i,  // entry receiving them
    input logic [LineWords-1:0][CodeWidth-1:0] fill_code_i,  // code words, bank order
    // ---- Lines held (refills of the same line wait) ---------------------------------------------
    output logic [NumWbb-1:0] busy_o,  // entry holds a line
    output logic [NumWbb-1:0][LineW-1:0] line_o,  // its line address
    output logic [NumWbb-1:0] done_o,  // entry's B response received this cycle
    output logic done_err_o,  // that B is SLVERR/DECERR
    // ---- Events ---------------------------------------------------------------------------------
    output logic bus_err_o,  // B with SLVERR/DECERR (pulse)
    output array_err_t err_o,  // SECDED event on a sent word
    // ---- Write-back AXI4 port -------------------------------------------------------------------
    output axi_req_t axi_req_o,  // AW, W and B ready
    /* verilator lint_off UNUSEDSIGNAL */  // the write-back port uses only AW, W and B
    input axi_rsp_t axi_rsp_i  // B and AW, W ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    WbbIdle = 2'd0,  // free
    WbbWait = 2'd1,  // reserved, victim not read yet
    WbbFull = 2'd2,  // data held, not sent
    WbbResp = 2'd3   // AW and W sent, waiting for B
  } wbb_state_e;

  typedef enum logic [1:0] {
    SendIdle = 2'd0,  // no entry being sent
    SendAw   = 2'd1,  // AW valid
    SendW    = 2'd2   // W beats
  } send_state_e;

  wbb_state_e [NumWbb-1:0] state_q, state_d;
  logic [NumWbb-1:0][    LineW-1:0]                line_q;
  logic [NumWbb-1:0][LineWords-1:0][CodeWidth-1:0] code_q;
  send_state_e send_q, send_d;
  logic [WbbW-1:0] cur_q, cur_d;
  chunk_t beat_q, beat_d;

  logic [      NumWbb-1:0]             free_vec;
  logic [      NumWbb-1:0]             full_vec;
  logic [      NumWbb-1:0]             line_busy;  // another entry of its line waits for its B
  logic [      NumWbb-1:0]             send_req;  // full entries that may send
  logic [      NumWbb-1:0]             send_oldest;  // the oldest of them (one-hot)
  logic [      NumWbb-1:0][NumWbb-1:0] older;  // [i][j]: entry i captured before entry j
  logic [        WbbW-1:0]             full_idx;
  logic                                full_any;
  logic                                aw_fire;
  logic                                w_fire;
  logic                                b_fire;
  logic [        WbbW-1:0]             b_idx;

  logic [WordsPerBeat-1:0][      63:0] w_word;
  logic [WordsPerBeat-1:0][       7:0] w_syn;
  logic [WordsPerBeat-1:0]             w_single;
  logic [WordsPerBeat-1:0]             w_double;

  always_comb begin : vectors
    for (int unsigned e = 0; e < NumWbb; e++) begin
      free_vec[e] = (state_q[e] == WbbIdle);
      full_vec[e] = (state_q[e] == WbbFull);
      busy_o[e]   = (state_q[e] != WbbIdle);
    end
  end

  elm_prio_enc #(
      .N(NumWbb)
  ) u_free_enc (
      .in_i   (free_vec),
      .idx_o  (free_idx_o),
      .valid_o(free_o)
  );

  // Same-line order: an entry waits while another entry of its line is in WbbResp. The compares
  // are between registers (about 0.5 ns), then the age select (about 0.3 ns), into the send
  // registers.
  always_comb begin : same_line
    for (int unsigned e = 0; e < NumWbb; e++) begin
      line_busy[e] = 1'b0;
      for (int unsigned f = 0; f < NumWbb; f++) begin
        if ((f != e) && (state_q[f] == WbbResp) && (line_q[f] == line_q[e])) line_busy[e] = 1'b1;
      end
    end
    send_req = full_vec & ~line_busy;
  end

  elm_age_matrix #(
      .NumEntries(NumWbb),
      .NumAlloc  (1),
      .NumReq    (1)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(fill_valid_i),
      .alloc_idx_i  ($clog2(NumWbb)'(fill_idx_i)),
      .req_i        (send_req),
      .oldest_o     (send_oldest),
      .older_o      (older)
  );

  elm_onehot_to_bin #(
      .N(NumWbb)
  ) u_send_idx (
      .onehot_i(send_oldest),
      .bin_o   (full_idx)
  );

  assign full_any = |send_req;

  assign line_o   = line_q;

  // B of this cycle, for a snoop answered from the entry.
  always_comb begin : done_out
    done_o = '0;
    if (b_fire) done_o[b_idx] = 1'b1;
  end

  assign done_err_o = b_fire && axi_rsp_i.b.resp[1];

  // ---------------------------------------------------------------------------------------------
  // W data: two decoders on the current beat
  // ---------------------------------------------------------------------------------------------
  for (genvar gw = 0; gw < WordsPerBeat; gw++) begin : gen_dec
    elm_secded72_dec u_dec (
        .code_i      (code_q[cur_q][WordsPerBeat*beat_q+gw]),
        .data_o      (w_word[gw]),
        .syndrome_o  (w_syn[gw]),
        .single_err_o(w_single[gw]),
        .double_err_o(w_double[gw])
    );
  end

  assign aw_fire = (send_q == SendAw) && axi_rsp_i.aw_ready;
  assign w_fire  = (send_q == SendW) && axi_rsp_i.w_ready;
  assign b_fire  = axi_rsp_i.b_valid;
  assign b_idx   = axi_rsp_i.b.id[WbbW-1:0];

  always_comb begin : axi_out
    axi_req_o          = '0;
    axi_req_o.aw_valid = (send_q == SendAw);
    axi_req_o.aw.id    = elm_bus_pkg::axi_id_t'(cur_q);
    axi_req_o.aw.addr  = {line_q[cur_q], 6'b000000};
    axi_req_o.aw.len   = 8'(LineBeats - 1);
    axi_req_o.aw.size  = 3'($clog2(BeatBytes));
    axi_req_o.aw.burst = elm_bus_pkg::AxiBurstIncr;
    axi_req_o.aw.cache = elm_bus_pkg::AxiCacheWriteBack;
    axi_req_o.aw.prot  = 3'b010;
    axi_req_o.w_valid  = (send_q == SendW);
    axi_req_o.w.data   = w_word;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = (beat_q == chunk_t'(LineBeats - 1));
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.r_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : send_next
    send_d = send_q;
    cur_d  = cur_q;
    beat_d = beat_q;
    unique case (send_q)
      SendIdle: begin
        if (full_any) begin
          send_d = SendAw;
          cur_d  = full_idx;
          beat_d = '0;
        end
      end
      SendAw: begin
        if (aw_fire) send_d = SendW;
      end
      SendW: begin
        if (w_fire) begin
          beat_d = beat_q + 1'b1;
          if (beat_q == chunk_t'(LineBeats - 1)) send_d = SendIdle;
        end
      end
      default: send_d = SendIdle;
    endcase
  end

  always_comb begin : entry_next
    state_d = state_q;
    if (reserve_valid_i) state_d[free_idx_o] = WbbWait;
    if (fill_valid_i) state_d[fill_idx_i] = WbbFull;
    if ((send_q == SendIdle) && full_any) state_d[full_idx] = WbbResp;
    if (b_fire) state_d[b_idx] = WbbIdle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      state_q <= {NumWbb{WbbIdle}};
      send_q  <= SendIdle;
      cur_q   <= '0;
      beat_q  <= '0;
    end else begin
      state_q <= state_d;
      send_q  <= send_d;
      cur_q   <= cur_d;
      beat_q  <= beat_d;
    end
  end

  always_ff @(posedge clk_i) begin : data_regs
    if (reserve_valid_i) line_q[free_idx_o] <= reserve_line_i;
    if (fill_valid_i) code_q[fill_idx_i] <= fill_code_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  logic bus_err_q;
  array_err_t err_q, err_d;

  always_comb begin : err_next
    err_d = '0;
    for (int gw = WordsPerBeat - 1; gw >= 0; gw--) begin
      if (w_fire && (w_single[gw] || w_double[gw]) && !(err_d.valid && err_d.uncorrectable)) begin
        err_d.valid         = 1'b1;
        err_d.uncorrectable = w_double[gw];
        err_d.addr          = {line_q[cur_q], beat_q, 1'(gw), 3'b000};
        err_d.syndrome      = w_syn[gw];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : event_regs
    if (!rst_ni) begin
      bus_err_q <= 1'b0;
      err_q     <= '0;
    end else begin
      bus_err_q <= b_fire && axi_rsp_i.b.resp[1];
      err_q     <= err_d;
    end
  end

  assign bus_err_o = bus_err_q;
  assign err_o     = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumWbb < 2 || NumWbb > MaxWbbEntries) begin : gen_chk_wbb
    $fatal(1, "elm_dcache_wbb: Cfg.wbb_entries must be in 2..MaxWbbEntries (age order)");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_reserve_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_valid_i |-> free_o)
  else $error("elm_dcache_wbb: reservation without a free entry");
  // Write-backs of one line leave one at a time, oldest first: no entry is selected while
  // another entry of its line waits for its B or an older entry of its line waits to send.
  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (send_q == SendIdle) && full_any |-> line_order_ok(
      full_idx
  ))
  else $error("elm_dcache_wbb: a write-back of a line overtakes or overlaps another of it");
  a_fill_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i |-> (state_q[fill_idx_i] == WbbWait))
  else $error("elm_dcache_wbb: victim data for an entry that does not wait for it");
  a_b_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire |-> (32'(b_idx) < NumWbb) && (state_q[b_idx] == WbbResp) &&
               !((send_q != SendIdle) && (cur_q == b_idx)))
  else $error("elm_dcache_wbb: B response for an entry that is not waiting for it");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("elm_dcache_wbb: AW payload changed before ready");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (axi_req_o.w_valid && !axi_rsp_i.w_ready) |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("elm_dcache_wbb: W payload changed before ready");
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic line_order_ok(logic [WbbW-1:0] idx);
    logic ok;
    ok = full_vec[idx];
    for (int unsigned f = 0; f < NumWbb; f++) begin
      if ((WbbW'(f) != idx) && (line_q[f] == line_q[idx])) begin
        if (state_q[f] == WbbResp) ok = 1'b0;
        if ((state_q[f] == WbbFull) && older[f][idx]) ok = 1'b0;
      end
    end
    return ok;
  endfunction
`endif

endmodule : elm_dcache_wbb
