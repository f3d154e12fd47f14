// elm_axi_checker: AXI4 protocol checker for one master-slave link, from the AMBA AXI4
// specification (handshake process, burst rules, write and read response dependencies).
//
// Function: concurrent assertions on handshake stability and payload legality, and a
//   transaction tracker that checks WLAST and RLAST positions, write strobes within the beat's
//   byte lanes, no B response before the write address and the last write beat, and response
//   IDs only for outstanding transactions. Bound to the core's master port in the testbench.
//   With Fatal = 0 a violation is counted in num_errors instead of stopping the simulation
//   (used by the checker's own negative test).
//   AxPROT (ProtCheck = 1 and the plusarg +prot_check or +prot_paths): every AR and AW is checked against the one rule of the bus interface
//   specification (doc/units/biu.rst, "AxPROT") for the path the testbench names for it in the
//   handshake cycle (ar_path_i, aw_path_i: fetch refill, data refill, walker read, write-back,
//   device access; priv_i the privilege of a device access, 1 for S and M, 0 for U): 3'b111 for
//   fetch refills, 3'b011 for data refills, walker reads and write-backs, {2'b01, priv} for
//   device accesses. Each path's transactions are counted (prot_count), so a test can show that
//   the check saw every path; a transaction the testbench could not name is counted apart
//   (PathNone) and is a violation.
// Latency and handshakes: passive; open_o counts the transactions not yet answered
//   (read bursts without their last beat, writes without their B), plus valid requests not yet
//   accepted; open_ids_o has a bit per ID with such a transaction (or a valid AR or AW), updated
//   at the falling clock edge.
module elm_axi_checker #(
    parameter type req_t = elm_bus_pkg::elm_axi_req_t,  // master-to-slave channels
    parameter type rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // slave-to-master channels
    parameter int unsigned NumIds = 16,  // IDs the master may use (ID < NumIds)
    parameter int unsigned BusBytes = 16,  // data bus width in bytes
    parameter bit Fatal = 1'b1,  // stop at the first violation
    parameter bit ProtCheck = 1'b0  // check AxPROT by path (ar_path_i, aw_path_i, priv_i)
) (
    input  logic               clk_i,      // bus clock
    input  logic               rst_ni,     // asynchronous reset, active low
    input  req_t               req_i,      // master-to-slave channels
    input  rsp_t               rsp_i,      // slave-to-master channels
    input  logic        [ 2:0] ar_path_i,  // path of the AR in its handshake cycle (Path*)
    input  logic        [ 2:0] aw_path_i,  // path of the AW in its handshake cycle (Path*)
    input  logic               priv_i,     // privilege of a device access in that cycle (1: S, M)
    output int unsigned        open_o,     // open transactions
    output logic        [15:0] open_ids_o  // IDs with an open transaction
);
  import elm_bus_pkg::*;

  // Paths of the AxPROT rule.
  localparam logic [2:0] PathNone = 3'd0;  // not named by the testbench
  localparam logic [2:0] PathFetch = 3'd1;  // I-cache line refill
  localparam logic [2:0] PathRefill = 3'd2;  // D-cache line refill
  localparam logic [2:0] PathWalk = 3'd3;  // page-table walker read (a D-cache refill)
  localparam logic [2:0] PathWb = 3'd4;  // D-cache write-back
  localparam logic [2:0] PathDev = 3'd5;  // device access (privilege priv_i)
  localparam int unsigned NumPaths = 6;

  int unsigned prot_count[NumPaths];  // AR and AW checked per path
  int unsigned prot_dev_user = 0;  // device accesses with priv_i = 0
  int unsigned prot_errors = 0;

  // The specification's value for a path.
  function automatic logic [2:0] prot_rule(logic [2:0] path, logic priv);
    unique case (path)
      PathFetch: return 3'b111;
      PathRefill, PathWalk, PathWb: return 3'b011;
      PathDev: return {2'b01, priv};
      default: return 3'bxxx;
    endcase
  endfunction

  function automatic string path_name(logic [2:0] path);
    unique case (path)
      PathFetch: return "fetch refill";
      PathRefill: return "data refill";
      PathWalk: return "walker read";
      PathWb: return "write-back";
      PathDev: return "device access";
      default: return "unnamed";
    endcase
  endfunction

  function automatic void check_prot(string ch, axi_ax_t ax, logic [2:0] path, logic priv);
    logic [2:0] want = prot_rule(path, priv);
    prot_count[(int'(path)<NumPaths)?int'(path) : 0]++;
    if (path == PathDev && !priv) prot_dev_user++;
    if (path == PathNone || int'(path) >= NumPaths) begin
      prot_errors++;
      fail($sformatf("%s to %h (ID %0d) on no path the testbench knows", ch, ax.addr, ax.id));
    end else if (ax.prot !== want) begin
      prot_errors++;
      fail($sformatf(
           "%sPROT %b on a %s (addr %h, ID %0d), the rule gives %b",
           ch,
           ax.prot,
           path_name(
               path
           ),
           ax.addr,
           ax.id,
           want
           ));
    end
  endfunction

  // One line with the count per path.
  function automatic void prot_report();
    $display("AxPROT checked: %0d fetch refill, %0d data refill, %0d walker read, %s",
             prot_count[PathFetch], prot_count[PathRefill], prot_count[PathWalk],
             $sformatf("%0d write-back, %0d device (%0d from U), %0d unnamed, %0d wrong",
                       prot_count[PathWb], prot_count[PathDev], prot_dev_user,
                       prot_count[PathNone], prot_errors));
  endfunction

  // The AxPROT check runs when the testbench asks for it (+prot_check or +prot_paths).
  bit prot_on = 1'b0;
  initial begin
    foreach (prot_count[i]) prot_count[i] = 0;
    prot_on = ProtCheck && ($test$plusargs("prot_check") || $test$plusargs("prot_paths"));
  end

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
        if (prot_on) check_prot("AW", req_i.aw, aw_path_i, priv_i);
        aw_wait_q.push_back(req_i.aw);
      end
      if (req_i.ar_valid && rsp_i.ar_ready) begin
        e = ax_error(req_i.ar);
        if (e != "") fail({"AR: ", e});
        if (prot_on) check_prot("AR", req_i.ar, ar_path_i, priv_i);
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

  // Open IDs: reads without their last beat, writes without their B (address accepted, data
  // complete or not), and a valid AR or AW not yet accepted; computed between the clock edges
  // from the state after the last one.
  always @(negedge clk_i) begin
    open_ids_o = '0;
    foreach (rd_q[i]) if (rd_q[i].size() != 0) open_ids_o[i%16] = 1'b1;
    foreach (wr_done[i]) if (wr_done[i] != 0) open_ids_o[i%16] = 1'b1;
    foreach (aw_wait_q[i]) open_ids_o[aw_wait_q[i].id] = 1'b1;
    if (req_i.ar_valid) open_ids_o[req_i.ar.id] = 1'b1;
    if (req_i.aw_valid) open_ids_o[req_i.aw.id] = 1'b1;
  end

endmodule : elm_axi_checker
