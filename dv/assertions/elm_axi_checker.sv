// elm_axi_checker: AXI4 protocol checker for one master-slave link, from the AMBA AXI4
// specification (handshake process, burst rules, write and read response dependencies).
//
// Function: concurrent assertions on handshake stability and payload legality, and a
//   transaction tracker that checks WLAST and RLAST positions, write strobes within the beat's
//   byte lanes, no B response before the write address and the last write beat, and response
//   IDs only for outstanding transactions. Bound to the core's master port in the testbench.
//   With Fatal = 0 a violation is counted in num_errors instead of stopping the simulation
//   (used by the checker's own negative test).
// Latency and handshakes: passive; open_o counts the transactions not yet answered
//   (read bursts without their last beat, writes without their B), plus valid requests not yet
//   accepted.
module elm_axi_checker #(
    parameter type req_t = elm_bus_pkg::elm_axi_req_t,  // master-to-slave channels
    parameter type rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // slave-to-master channels
    parameter int unsigned NumIds = 16,  // IDs the master may use (ID < NumIds)
    parameter int unsigned BusBytes = 16,  // data bus width in bytes
    parameter bit Fatal = 1'b1  // stop at the first violation
) (
    input  logic        clk_i,   // bus clock
    input  logic        rst_ni,  // asynchronous reset, active low
    input  req_t        req_i,   // master-to-slave channels
    input  rsp_t        rsp_i,   // slave-to-master channels
    output int unsigned open_o   // open transactions
);
  import elm_bus_pkg::*;

  int unsigned num_errors = 0;

  function automatic void fail(string msg);
    num_errors++;
    if (Fatal) $error("AXI protocol: %s", msg);
    else $display("AXI protocol (counted): %s", msg);
  endfunction

  // Legal address-channel payload (AXI4: burst type, size, WRAP length and alignment, INCR and
  // FIXED length limits, no 4 KiB crossing for INCR, ID range).
  function automatic string ax_error(axi_ax_t ax);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned aligned = 64'(ax.addr) & ~(bytes - 1);
    longint unsigned last = aligned + bytes * (64'(ax.len) + 1) - 1;
    if (ax.burst == 2'b11) return "reserved burst type";
    if (bytes > BusBytes) return "size wider than the bus";
    if (int'(ax.id) >= NumIds) return $sformatf("ID %0d beyond the %0d IDs", ax.id, NumIds);
    if (ax.burst == AxiBurstWrap) begin
      if (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return "WRAP length not 2, 4, 8 or 16";
      if (64'(ax.addr) != aligned) return "WRAP start address not aligned to the size";
    end
    if (ax.burst == AxiBurstFixed && ax.len > 15) return "FIXED burst longer than 16";
    if (ax.burst == AxiBurstIncr && (aligned >> 12) != (last >> 12)) return "INCR crosses 4 KiB";
    return "";
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Handshake stability: once valid, a payload stays until the handshake
  // ---------------------------------------------------------------------------------------------
  property p_stable(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_stable :
  assert property (p_stable(req_i.aw_valid, rsp_i.aw_ready, 512'(req_i.aw)))
  else fail("AW payload changed or AWVALID dropped before AWREADY");
  a_w_stable :
  assert property (p_stable(req_i.w_valid, rsp_i.w_ready, 512'(req_i.w)))
  else fail("W payload changed or WVALID dropped before WREADY");
  a_ar_stable :
  assert property (p_stable(req_i.ar_valid, rsp_i.ar_ready, 512'(req_i.ar)))
  else fail("AR payload changed or ARVALID dropped before ARREADY");
  a_r_stable :
  assert property (p_stable(rsp_i.r_valid, req_i.r_ready, 512'(rsp_i.r)))
  else fail("R payload changed or RVALID dropped before RREADY");
  a_b_stable :
  assert property (p_stable(rsp_i.b_valid, req_i.b_ready, 512'(rsp_i.b)))
  else fail("B payload changed or BVALID dropped before BREADY");

  // Valid signals are known out of reset, payloads are known while valid.
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_i.aw_valid,
        req_i.w_valid,
        req_i.ar_valid,
        req_i.b_ready,
        req_i.r_ready,
        rsp_i.aw_ready,
        rsp_i.w_ready,
        rsp_i.ar_ready,
        rsp_i.b_valid,
        rsp_i.r_valid
      }
  ))
  else fail("valid or ready unknown");
  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.aw_valid |-> !$isunknown(req_i.aw))
  else fail("AW payload unknown while valid");
  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.w_valid |-> !$isunknown(req_i.w))
  else fail("W payload unknown while valid");
  a_ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.ar_valid |-> !$isunknown(req_i.ar))
  else fail("AR payload unknown while valid");

  // ---------------------------------------------------------------------------------------------
  // Transaction tracking
  // ---------------------------------------------------------------------------------------------
  axi_ax_t aw_wait_q[$];  // write addresses whose data is not complete
  int unsigned w_len_q[$];  // beat counts of complete W bursts without an address
  logic [15:0] w_strb_q[$][$];  // their strobes, per beat
  logic [15:0] w_cur_strb[$];  // strobes of the W burst in progress
  int unsigned wr_done[NumIds];  // writes with address and data, waiting for B, per ID
  axi_ax_t rd_q[NumIds][$];  // outstanding reads per ID, oldest first
  int unsigned rd_beat[NumIds];  // beats received of the oldest read per ID
  int unsigned rd_open;

  function automatic longint unsigned beat_addr(axi_ax_t ax, int unsigned n);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned start = 64'(ax.addr);
    longint unsigned aligned = start & ~(bytes - 1);
    longint unsigned total = bytes * (64'(ax.len) + 1);
    longint unsigned a = (n == 0) ? start : aligned + bytes * n;
    if (ax.burst == AxiBurstFixed) a = start;
    if (ax.burst == AxiBurstWrap && a >= (start & ~(total - 1)) + total) a -= total;
    return a;
  endfunction

  // Byte lanes a beat may strobe: from its address up to the end of its size-aligned block.
  function automatic logic [15:0] lanes(axi_ax_t ax, int unsigned n);
    longint unsigned a = beat_addr(ax, n);
    longint unsigned bytes = 64'd1 << ax.size;
    longint unsigned end_a = (a & ~(bytes - 1)) + bytes;
    logic [15:0] m = '0;
    for (longint unsigned b = a; b < end_a; b++) m[b%BusBytes] = 1'b1;
    return m;
  endfunction

  task automatic match_writes();
    while (aw_wait_q.size() != 0 && w_len_q.size() != 0) begin
      axi_ax_t ax = aw_wait_q.pop_front();
      int unsigned n = w_len_q.pop_front();
      logic [15:0] strbs[$] = w_strb_q.pop_front();
      if (n != int'(ax.len) + 1) begin
        fail($sformatf("WLAST on beat %0d of a burst of %0d (AWID %0d)", n, ax.len + 1, ax.id));
      end
      foreach (strbs[i]) begin
        if (i <= int'(ax.len) && (strbs[i] & ~lanes(ax, i)) != 0) begin
          fail($sformatf("WSTRB %h outside the lanes of beat %0d (addr %h)", strbs[i], i, ax.addr));
        end
      end
      wr_done[ax.id]++;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q.delete();
      w_len_q.delete();
      w_strb_q.delete();
      w_cur_strb.delete();
      foreach (wr_done[i]) wr_done[i] = 0;
      foreach (rd_beat[i]) rd_beat[i] = 0;
      foreach (rd_q[i]) rd_q[i].delete();
    end else begin
      string e;
      if (req_i.aw_valid && rsp_i.aw_ready) begin
        e = ax_error(req_i.aw);
        if (e != "") fail({"AW: ", e});
        aw_wait_q.push_back(req_i.aw);
      end
      if (req_i.ar_valid && rsp_i.ar_ready) begin
        e = ax_error(req_i.ar);
        if (e != "") fail({"AR: ", e});
        if (int'(req_i.ar.id) < NumIds) rd_q[req_i.ar.id].push_back(req_i.ar);
      end
      if (req_i.w_valid && rsp_i.w_ready) begin
        w_cur_strb.push_back(req_i.w.strb);
        // A burst longer than its (known) address allows is reported at once.
        if (!req_i.w.last && aw_wait_q.size() > w_len_q.size()
            && w_cur_strb.size() >= int'(aw_wait_q[w_len_q.size()].len) + 1) begin
          fail("W burst runs past its AWLEN without WLAST");
        end
        if (req_i.w.last) begin
          w_len_q.push_back(w_cur_strb.size());
          w_strb_q.push_back(w_cur_strb);
          w_cur_strb.delete();
        end
      end
      match_writes();
      if (rsp_i.b_valid && req_i.b_ready) begin
        if (int'(rsp_i.b.id) >= NumIds || wr_done[rsp_i.b.id] == 0) begin
          fail($sformatf("B with ID %0d before its write address and last data beat", rsp_i.b.id));
        end else begin
          wr_done[rsp_i.b.id]--;
        end
      end
      if (rsp_i.r_valid && req_i.r_ready) begin
        if (int'(rsp_i.r.id) >= NumIds || rd_q[rsp_i.r.id].size() == 0) begin
          fail($sformatf("R with ID %0d and no outstanding read", rsp_i.r.id));
        end else begin
          automatic axi_ax_t ax = rd_q[rsp_i.r.id][0];
          rd_beat[rsp_i.r.id]++;
          if (rsp_i.r.last != (rd_beat[rsp_i.r.id] == int'(ax.len) + 1)) begin
            fail($sformatf(
                 "RLAST %0d on beat %0d of a burst of %0d (ID %0d)",
                 rsp_i.r.last,
                 rd_beat[rsp_i.r.id],
                 ax.len + 1,
                 ax.id
                 ));
          end
          if (rsp_i.r.last || rd_beat[rsp_i.r.id] == int'(ax.len) + 1) begin
            void'(rd_q[rsp_i.r.id].pop_front());
            rd_beat[rsp_i.r.id] = 0;
          end
        end
      end
    end
  end

  // During reset the master drives its valid signals low. The check starts at the second clock
  // edge of a reset: a simulation that starts in reset has no reset edge, so flops with an
  // asynchronous reset take their reset value at the first clock edge only.
  logic in_reset_q = 1'b0;
  always @(posedge clk_i) in_reset_q <= !rst_ni;

  always @(posedge clk_i) begin
    if (!rst_ni && in_reset_q && (req_i.aw_valid === 1'b1 || req_i.w_valid === 1'b1
                                  || req_i.ar_valid === 1'b1)) begin
      fail("AWVALID, WVALID or ARVALID high during reset");
    end
  end

  always_comb begin
    rd_open = 0;
    foreach (rd_q[i]) rd_open += rd_q[i].size();
    open_o = rd_open + aw_wait_q.size() + w_len_q.size() + (w_cur_strb.size() != 0);
    foreach (wr_done[i]) open_o += wr_done[i];
    open_o += {31'b0, req_i.aw_valid} + {31'b0, req_i.ar_valid} + {31'b0, req_i.w_valid};
  end

endmodule : elm_axi_checker
