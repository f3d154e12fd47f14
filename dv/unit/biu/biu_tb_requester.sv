// biu_tb_requester: one requester of the bus-interface unit bench, with its reference model.
//
// Function: issues the reads and writes queued by push_read()/push_write() (and, while
//   random_on, random ones: four local IDs, INCR bursts of one to four 16-byte beats within a
//   line, WRAP bursts of two or four beats from any beat) on its AXI4 port, with random valid
//   delays and random R/B ready (rsp_ready_pct; stall_rsp holds both low). Reads come from the
//   read-only region, whose data is a function of the address (expected_data), writes go to
//   addresses used once, whose data is recorded in ref_mem when the AW is issued. The reference
//   of the responses is one queue per direction and local ID (AXI4 keeps the order within an
//   ID): each R beat must carry the expected data and OKAY with RLAST on the last beat, each B
//   OKAY; a transaction pushed as dropped must be answered with SLVERR (zero data), and the
//   cycles of its address handshake on the port (issue_cycle, where the BIU's timer starts) and
//   of its first answer beat (answer_cycle) are recorded. A write pushed with record = 0 is not
//   entered in ref_mem (the bench checks what of it reached memory); its data stays in
//   last_data. A response without an open transaction, or with the wrong ID, last flag,
//   response or data, is an error, and so is ARREADY/AWREADY in the first cycle of its valid
//   (the BIU's address ready is its registered grant: one cycle after the valid at the earliest).
// Handshakes: AXI4 valid/ready; payload held while valid and not ready; W after its AW.
module biu_tb_requester #(
    parameter int unsigned Port = 0,  // port number (for messages and the write region)
    parameter int unsigned NumLids = 4  // local IDs used per direction
) (
    input  logic                      clk_i,   // core clock
    input  logic                      rst_ni,  // reset, active low
    output elm_bus_pkg::elm_axi_req_t req_o,   // to the BIU port
    input  elm_bus_pkg::elm_axi_rsp_t rsp_i    // from the BIU port
);
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  localparam longint unsigned RoBase = 64'h1000_0000;  // read-only region (64 KiB)
  localparam longint unsigned RoBytes = 64'h1_0000;
  localparam longint unsigned WrBase = 64'h2000_0000 + 64'(Port) * 64'h10_0000;

  typedef struct {
    bit           write;
    axi_ax_t      ax;
    bit           drop;
    bit           record;   // write: enter its data in ref_mem
    logic [127:0] data[$];  // write beats
  } txn_t;

  bit random_on = 1'b0;
  int unsigned rd_pct = 50;
  int unsigned valid_pct = 60;
  int unsigned rsp_ready_pct = 80;
  bit stall_rsp = 1'b0;
  elm_tb_mem ref_mem;  // expected memory of the write regions (shared)
  elm_tb_rng rng;
  longint unsigned wr_next = WrBase;
  longint unsigned cycle = 0;
  longint unsigned answer_cycle = 0;  // cycle the last dropped transaction was answered
  longint unsigned issue_cycle = 0;  // cycle of the last dropped transaction's AR or AW handshake
  logic [127:0] last_data[$];  // beats of the last write pushed
  int unsigned answered_drops = 0;
  int unsigned num_errors = 0;
  int unsigned num_rd = 0;
  int unsigned num_wr = 0;
  int unsigned num_beats = 0;
  int unsigned ar_wait = 0;  // cycles the current AR has been valid without ARREADY
  int unsigned aw_wait = 0;

  txn_t ar_q[$];
  txn_t aw_q[$];
  txn_t w_q[$];  // writes whose AW went out, W beats to send
  txn_t rd_open[NumLids][$];
  txn_t wr_open[NumLids][$];
  int unsigned rd_beat[NumLids];

  function automatic void error(string msg);
    num_errors++;
    $display("BIU TB port %0d: %s (cycle %0d)", Port, msg, cycle);
  endfunction

  // Data of the read-only region: a function of the 16-byte beat address.
  function automatic logic [127:0] expected_data(longint unsigned a);
    longint unsigned b = a & ~64'hf;
    return {b ^ 64'h5a5a_1234_0f0f_9876, ~b * 64'h9e37_79b9};
  endfunction

  // Address of beat n (INCR or WRAP, 16-byte beats).
  function automatic longint unsigned beat_addr(axi_ax_t ax, int unsigned n);
    longint unsigned total = 64'd16 * (64'(ax.len) + 1);
    longint unsigned lo = 64'(ax.addr) & ~(total - 1);
    longint unsigned a = (64'(ax.addr) & ~64'hf) + 64'd16 * n;
    if (ax.burst == AxiBurstWrap && a >= lo + total) a -= total;
    return a;
  endfunction

  function automatic axi_ax_t make_ax(longint unsigned addr, int unsigned len, bit wrap,
                                      int unsigned lid);
    axi_ax_t ax = '0;
    ax.id = axi_id_t'(lid);
    ax.addr = axi_addr_t'(addr);
    ax.len = 8'(len);
    ax.size = 3'd4;
    ax.burst = wrap ? AxiBurstWrap : AxiBurstIncr;
    ax.cache = AxiCacheWriteBack;
    return ax;
  endfunction

  function automatic void push_read(longint unsigned addr, int unsigned len, bit wrap,
                                    int unsigned lid, bit drop);
    txn_t t;
    t.write = 1'b0;
    t.ax = make_ax(addr, len, wrap, lid);
    t.drop = drop;
    ar_q.push_back(t);
  endfunction

  function automatic void push_write(longint unsigned addr, int unsigned len, int unsigned lid,
                                     bit drop, bit record = 1'b1);
    txn_t t;
    t.write = 1'b1;
    t.ax = make_ax(addr, len, 1'b0, lid);
    t.drop = drop;
    t.record = record;
    for (int unsigned n = 0; n <= len; n++) t.data.push_back({rng.next(), rng.next()});
    last_data = t.data;
    aw_q.push_back(t);
  endfunction

  // A fresh line of this port's write region.
  function automatic longint unsigned next_write_line();
    longint unsigned a = wr_next;
    wr_next += 64;
    return a;
  endfunction

  function automatic void push_random();
    int unsigned lid = rng.range(0, NumLids - 1);
    if (rng.chance(rd_pct)) begin
      longint unsigned line = RoBase + 64'(rng.range(0, int'(RoBytes / 64) - 1)) * 64;
      if (rng.chance(50)) begin
        int unsigned len = rng.chance(50) ? 1 : 3;
        longint unsigned start = line + 64'(rng.range(0, len)) * 16;
        push_read(start, len, 1'b1, lid, 1'b0);
      end else begin
        push_read(line, rng.range(0, 3), 1'b0, lid, 1'b0);
      end
    end else begin
      push_write(next_write_line(), rng.range(0, 3), lid, 1'b0);
    end
  endfunction

  // Transactions whose AR or AW the BIU has accepted and whose final response has not come.
  function automatic int unsigned issued_count();
    int unsigned n = 0;
    for (int i = 0; i < NumLids; i++) n += rd_open[i].size() + wr_open[i].size();
    return n;
  endfunction

  function automatic int unsigned open_count();
    int unsigned n = ar_q.size() + aw_q.size() + w_q.size();
    for (int i = 0; i < NumLids; i++) n += rd_open[i].size() + wr_open[i].size();
    return n;
  endfunction

  // Response checks.
  function automatic void take_r(axi_r_t r);
    int unsigned lid = int'(r.id);
    txn_t t;
    if (lid >= NumLids || rd_open[lid].size() == 0) begin
      error($sformatf("R beat with local ID %0d and no open read", lid));
      return;
    end
    t = rd_open[lid][0];
    num_beats++;
    if (t.drop) begin
      if (r.resp != AxiRespSlverr || r.data != '0) error("dropped read not answered SLVERR, zero");
      if (rd_beat[lid] == 0) answer_cycle = cycle;
    end else begin
      automatic longint unsigned a = beat_addr(t.ax, rd_beat[lid]);
      if (r.resp != AxiRespOkay) error($sformatf("read of %h answered %s", a, r.resp.name()));
      else if (r.data != expected_data(a)) begin
        error($sformatf(
              "read of %h (ID %0d beat %0d) returned %h, expected %h",
              a,
              lid,
              rd_beat[lid],
              r.data,
              expected_data(
                  a
              )
              ));
      end
    end
    if (r.last != (rd_beat[lid] == int'(t.ax.len))) error("RLAST on the wrong beat");
    if (rd_beat[lid] == int'(t.ax.len)) begin
      void'(rd_open[lid].pop_front());
      rd_beat[lid] = 0;
      if (t.drop) answered_drops++;
    end else begin
      rd_beat[lid]++;
    end
  endfunction

  function automatic void take_b(axi_b_t b);
    int unsigned lid = int'(b.id);
    txn_t t;
    if (lid >= NumLids || wr_open[lid].size() == 0) begin
      error($sformatf("B with local ID %0d and no open write", lid));
      return;
    end
    t = wr_open[lid].pop_front();
    if (t.drop ? (b.resp != AxiRespSlverr) : (b.resp != AxiRespOkay)) begin
      error($sformatf("write of %h answered %s", t.ax.addr, b.resp.name()));
    end
    if (t.drop) begin
      answer_cycle = cycle;
      answered_drops++;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      if (rng == null) rng = new(64'(Port) * 977 + 13);
    end else begin
      automatic elm_axi_req_t nxt = req_o;
      cycle++;
      // Handshakes of the previous cycle's outputs.
      if (req_o.ar_valid && !rsp_i.ar_ready) ar_wait++;
      if (req_o.aw_valid && !rsp_i.aw_ready) aw_wait++;
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        automatic txn_t t = ar_q.pop_front();
        if (ar_wait == 0) error("ARREADY in the first cycle of ARVALID");
        ar_wait = 0;
        rd_open[int'(t.ax.id)].push_back(t);
        if (t.drop) issue_cycle = cycle;
        nxt.ar_valid = 1'b0;
        num_rd++;
      end
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        automatic txn_t t = aw_q.pop_front();
        if (aw_wait == 0) error("AWREADY in the first cycle of AWVALID");
        aw_wait = 0;
        wr_open[int'(t.ax.id)].push_back(t);
        w_q.push_back(t);
        if (t.record) foreach (t.data[n]) ref_mem.write128(beat_addr(t.ax, n), t.data[n], '1);
        if (t.drop) issue_cycle = cycle;
        nxt.aw_valid = 1'b0;
        num_wr++;
      end
      if (req_o.w_valid && rsp_i.w_ready) begin
        void'(w_q[0].data.pop_front());
        if (w_q[0].data.size() == 0) void'(w_q.pop_front());
        nxt.w_valid = 1'b0;
      end
      if (req_o.r_ready && rsp_i.r_valid) take_r(rsp_i.r);
      if (req_o.b_ready && rsp_i.b_valid) take_b(rsp_i.b);
      // New requests.
      if (random_on && ar_q.size() + aw_q.size() < 2 && rng.chance(30)) push_random();
      if (!nxt.ar_valid && ar_q.size() != 0 && rng.chance(valid_pct)) begin
        nxt.ar_valid = 1'b1;
        nxt.ar = ar_q[0].ax;
      end
      if (!nxt.aw_valid && aw_q.size() != 0 && rng.chance(valid_pct)) begin
        nxt.aw_valid = 1'b1;
        nxt.aw = aw_q[0].ax;
      end
      if (!nxt.w_valid && w_q.size() != 0 && rng.chance(valid_pct)) begin
        nxt.w_valid = 1'b1;
        nxt.w.data  = w_q[0].data[0];
        nxt.w.strb  = '1;
        nxt.w.last  = (w_q[0].data.size() == 1);
      end
      nxt.r_ready = !stall_rsp && rng.chance(rsp_ready_pct);
      nxt.b_ready = !stall_rsp && rng.chance(rsp_ready_pct);
      req_o <= nxt;
    end
  end
endmodule : biu_tb_requester
