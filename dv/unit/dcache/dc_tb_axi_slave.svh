// dc_tb_axi_slave: AXI4 slave memory model of one D-cache port (refill: AR/R; write-back:
// AW/W/B; device: both, single beats). Fixed-seed random latency per transaction, random
// ready on AR, AW and W, random gaps in R and B, R beats interleaved and B responses reordered
// across IDs (in order within an ID), SLVERR/DECERR by address range. Read data is taken from
// the image when the AR is accepted; a write changes the image when its last W beat arrives
// (not for an error response). Checks the port's request rules from doc/units/dcache.rst.
class dc_tb_axi_slave;
  typedef enum int {
    PortRefill,
    PortWb,
    PortDev
  } port_e;

  typedef struct {
    int        id;
    u64        addr;
    int        len;
    int        size;
    int        burst;
    u64        ready_at;
    u64        accepted;
    int        beat;
    u64        data[8];   // refill: the line from the critical chunk on; device: the 16 bytes
    axi_resp_e resp;
  } rd_t;

  typedef struct {
    int          id;
    u64          addr;
    int          len;
    int          size;
    int          beats;
    u64          data[8];
    logic [15:0] strb[4];
  } wr_t;

  typedef struct {
    int        id;
    axi_resp_e resp;
    u64        ready_at;
    u64        addr;
  } b_t;

  port_e kind;
  string name;
  dc_tb_rng rng;
  dc_tb_image mem;
  dc_tb_sb sb;
  int unsigned num_ids;  // IDs the port may use
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_pct;  // AR/AW/W ready probability
  int unsigned valid_pct;  // R/B valid probability per cycle when a response is due
  bit reorder;
  bit aw_block;  // AWREADY held low (a directed test holds write-backs in the buffer)
  // Write-backs of one line never in flight together (doc/integration.rst, "Snoop channel"):
  // checked where a directed test makes two write-backs of one line.
  bit line_order_check;
  int unsigned max_out;

  rd_t rd_q[$];
  wr_t aw_q[$];
  b_t b_q[$];
  bit r_hold;
  int r_id;
  axi_r_t r_cur;
  bit b_hold;
  int b_sel;
  axi_b_t b_cur;
  logic ar_rdy, aw_rdy, w_rdy;
  int wr_pending[u64];  // line -> writes accepted at AW and not answered on B
  // Last device request seen (checked by the LSU model against the access it sent)
  axi_ax_t last_ar;
  axi_ax_t last_aw;
  axi_w_t last_w;
  int unsigned ar_count, aw_count, r_beats, w_beats;
  // Previous cycle, for the stability checks
  elm_axi_req_t prev_req;
  elm_axi_rsp_t prev_rsp;
  int unsigned reads_done;

  function new(port_e kind, string name, dc_tb_rng rng, dc_tb_image mem, dc_tb_sb sb,
               int unsigned num_ids);
    this.kind = kind;
    this.name = name;
    this.rng = rng;
    this.mem = mem;
    this.sb = sb;
    this.num_ids = num_ids;
    lat_min = 2;
    lat_max = 40;
    ready_pct = 70;
    valid_pct = 75;
    reorder = 1'b1;
    max_out = 16;
    reset();
  endfunction

  function void reset();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    wr_pending.delete();
    r_hold   = 1'b0;
    b_hold   = 1'b0;
    prev_req = '0;
    prev_rsp = '0;
  endfunction

  function void set_fixed(int unsigned latency);
    lat_min   = latency;
    lat_max   = latency;
    ready_pct = 100;
    valid_pct = 100;
    reorder   = 1'b0;
  endfunction

  function void fail(string msg);
    sb.fail($sformatf("%s port: %s", name, msg));
  endfunction

  function bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0;
  endfunction

  function bit write_pending(u64 addr);
    return wr_pending.exists(addr >> 6) && wr_pending[addr>>6] > 0;
  endfunction

  // ID of an outstanding refill of the line accepted at least two cycles before now, else -1.
  function int line_id(u64 addr, u64 now);
    foreach (rd_q[i]) begin
      if ((rd_q[i].addr >> 6) == (addr >> 6) && rd_q[i].accepted + 2 <= now) return rd_q[i].id;
    end
    return -1;
  endfunction

  // A refill of the line is outstanding (AR accepted, last beat not yet taken).
  function bit line_busy(u64 addr);
    foreach (rd_q[i]) if ((rd_q[i].addr >> 6) == (addr >> 6)) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive (negative clock edge): ready and response channels
  // ---------------------------------------------------------------------------------------------
  function void drive(u64 now, output elm_axi_rsp_t rsp);
    int cand[$];
    rsp = '0;
    ar_rdy = (kind != PortWb) && rd_q.size() < max_out && rng.chance(ready_pct);
    aw_rdy = (kind != PortRefill) && aw_q.size() + b_q.size() < max_out && !aw_block &&
        rng.chance(ready_pct);
    w_rdy = (aw_q.size() != 0) && rng.chance(ready_pct);
    // R: a beat is held until accepted; otherwise pick a due transaction, the oldest of its ID
    if (!r_hold) begin
      cand.delete();
      foreach (rd_q[i]) begin
        bit older_same_id;
        older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older_same_id = 1'b1;
        if (!older_same_id && rd_q[i].ready_at <= now) cand.push_back(i);
      end
      if (cand.size() != 0 && rng.chance(valid_pct)) begin
        int k;
        k = reorder ? cand[rng.below(cand.size())] : cand[0];
        r_hold = 1'b1;
        r_id = rd_q[k].id;
        r_cur.id = axi_id_t'(rd_q[k].id);
        r_cur.resp = rd_q[k].resp;
        r_cur.last = (rd_q[k].beat == rd_q[k].len);
        r_cur.data = {rd_q[k].data[2*rd_q[k].beat+1], rd_q[k].data[2*rd_q[k].beat]};
      end
    end
    if (!b_hold) begin
      cand.delete();
      foreach (b_q[i]) begin
        bit older_same_id;
        older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older_same_id = 1'b1;
        if (!older_same_id && b_q[i].ready_at <= now) cand.push_back(i);
      end
      if (cand.size() != 0 && rng.chance(valid_pct)) begin
        b_sel = reorder ? cand[rng.below(cand.size())] : cand[0];
        b_hold = 1'b1;
        b_cur.id = axi_id_t'(b_q[b_sel].id);
        b_cur.resp = b_q[b_sel].resp;
      end
    end
    rsp.ar_ready = ar_rdy;
    rsp.aw_ready = aw_rdy;
    rsp.w_ready = w_rdy;
    rsp.r_valid = r_hold;
    rsp.r = r_hold ? r_cur : axi_r_t'(rng.next());
    rsp.b_valid = b_hold;
    rsp.b = b_hold ? b_cur : axi_b_t'(rng.next());
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sample (just before the positive edge): handshakes of this cycle
  // ---------------------------------------------------------------------------------------------
  function void sample (u64 now, elm_axi_req_t req, elm_axi_rsp_t rsp);
    // Stability: a valid not yet accepted stays valid with the same payload
    if (prev_req.ar_valid && !prev_rsp.ar_ready && (!req.ar_valid || req.ar != prev_req.ar)) begin
      fail("AR changed or dropped before ARREADY");
    end
    if (prev_req.aw_valid && !prev_rsp.aw_ready && (!req.aw_valid || req.aw != prev_req.aw)) begin
      fail("AW changed or dropped before AWREADY");
    end
    if (prev_req.w_valid && !prev_rsp.w_ready && (!req.w_valid || req.w != prev_req.w)) begin
      fail("W changed or dropped before WREADY");
    end
    if (kind == PortRefill && (req.aw_valid || req.w_valid)) fail("write on the refill port");
    if (kind == PortWb && req.ar_valid) fail("read on the write-back port");
    if (req.ar_valid && rsp.ar_ready) accept_ar(now, req.ar);
    if (r_hold && req.r_ready) begin
      int k;
      k = -1;
      foreach (rd_q[i]) if (k < 0 && rd_q[i].id == r_id) k = i;
      r_beats++;
      rd_q[k].beat++;
      dbg(rd_q[k].addr, now, $sformatf("%s R beat %0d id %0d", name, rd_q[k].beat - 1, r_id));
      if (rd_q[k].beat > rd_q[k].len) begin
        rd_q.delete(k);
        reads_done++;
      end
      r_hold = 1'b0;
    end
    if (req.aw_valid && rsp.aw_ready) accept_aw(req.aw);
    if (req.w_valid && rsp.w_ready) accept_w(now, req.w);
    if (b_hold && req.b_ready) begin
      u64 line;
      line = b_q[b_sel].addr >> 6;
      dbg(b_q[b_sel].addr, now, $sformatf("%s B id %0d", name, b_q[b_sel].id));
      if (wr_pending.exists(line)) begin
        wr_pending[line]--;
        if (wr_pending[line] == 0) wr_pending.delete(line);
      end
      // Device stores are non-posted: their error goes back on the device response (checked
      // there); only a write-back error pulses bus_err_irq_o.
      if (kind == PortWb) sb.rf.wb_done(line);
      if (b_q[b_sel].resp != AxiRespOkay) begin
        if (kind == PortWb) begin
          sb.irq_expected++;
          sb.wb_err++;
        end else begin
          sb.dev_wr_err++;
        end
      end
      b_q.delete(b_sel);
      b_hold = 1'b0;
    end
    prev_req = req;
    prev_rsp = rsp;
  endfunction

  function void accept_ar(u64 now, axi_ax_t ar);
    rd_t r;
    u64  base;
    ar_count++;
    last_ar = ar;
    r.id = int'(ar.id);
    r.addr = u64'(ar.addr);
    r.len = int'(ar.len);
    r.size = int'(ar.size);
    r.burst = int'(ar.burst);
    r.accepted = now;
    r.ready_at = now + 64'(rng.range(lat_min, lat_max));
    r.beat = 0;
    if (r.id >= int'(num_ids))
      fail($sformatf("AR ID %0d beyond the %0d IDs of the port", r.id, num_ids));
    foreach (rd_q[i]) begin
      if (rd_q[i].id == r.id) fail($sformatf("AR ID %0d reused while outstanding", r.id));
    end
    if (kind == PortRefill) begin
      if (ar.burst != AxiBurstWrap || ar.len != 8'd3 || ar.size != 3'd4 || ar.addr[3:0] != 0) begin
        fail($sformatf("refill AR %p is not a 4 x 16-byte WRAP burst at a chunk", ar));
      end
      if (r.addr < MemBase || r.addr >= MemEnd)
        fail($sformatf("refill of %h outside memory", r.addr));
      foreach (rd_q[i]) begin
        if ((rd_q[i].addr >> 6) == (r.addr >> 6)) begin
          fail($sformatf(
               "second refill of line %h while ID %0d fetches it (no merge)",
               r.addr >> 6 << 6,
               rd_q[i].id
               ));
        end
      end
      if (sb.wb.write_pending(r.addr)) begin
        fail($sformatf("refill AR of line %h while its write-back waits for B", r.addr));
      end
      // WRAP: beat i is chunk (critical + i) mod 4
      for (int i = 0; i < 4; i++) begin
        base = {r.addr[63:6], 6'b0} + {58'd0, 2'(int'(r.addr[5:4]) + i), 4'd0};
        r.data[2*i] = is_rd_err_line(base) ? 64'd0 : mem.get(base);
        r.data[2*i+1] = is_rd_err_line(base) ? 64'd0 : mem.get(base + 8);
      end
      r.resp = refill_resp(r.addr);
      sb.last_ar[r.addr>>6] = now;
    end else begin
      if (ar.len != 0 || ar.size > 3'd3 || ar.cache != AxiCacheDevice) begin
        fail($sformatf("device AR %p is not one beat of at most 8 bytes, device type", ar));
      end
      if (r.addr >= MemBase && r.addr < MemEnd) fail($sformatf("device read of memory %h", r.addr));
      base = {r.addr[63:4], 4'b0};
      r.data[0] = mem.get(base);
      r.data[1] = mem.get(base + 8);
      r.resp = dev_resp(r.addr);
    end
    dbg(r.addr, now, $sformatf(
        "%s AR id %0d addr %h, data %h %h ... resp %s",
        name,
        r.id,
        r.addr,
        r.data[1],
        r.data[0],
        r.resp.name()
        ));
    rd_q.push_back(r);
  endfunction

  function void accept_aw(axi_ax_t aw);
    wr_t w;
    aw_count++;
    last_aw = aw;
    w.id = int'(aw.id);
    w.addr = u64'(aw.addr);
    w.len = int'(aw.len);
    w.size = int'(aw.size);
    w.beats = 0;
    if (w.id >= int'(num_ids))
      fail($sformatf("AW ID %0d beyond the %0d IDs of the port", w.id, num_ids));
    foreach (aw_q[i]) if (aw_q[i].id == w.id) fail($sformatf("AW ID %0d reused", w.id));
    foreach (b_q[i]) if (b_q[i].id == w.id) fail($sformatf("AW ID %0d reused before B", w.id));
    if (kind == PortWb) begin
      if (aw.burst != AxiBurstIncr || aw.len != 8'd3 || aw.size != 3'd4 || aw.addr[5:0] != 0) begin
        fail($sformatf("write-back AW %p is not a 4 x 16-byte INCR burst of a line", aw));
      end
      if (w.addr < MemBase || w.addr >= MemEnd)
        fail($sformatf("write-back of %h outside memory", w.addr));
    end else begin
      if (aw.len != 0 || aw.size > 3'd3 || aw.cache != AxiCacheDevice) begin
        fail($sformatf("device AW %p is not one beat of at most 8 bytes, device type", aw));
      end
      if (w.addr >= MemBase && w.addr < MemEnd)
        fail($sformatf("device write of memory %h", w.addr));
    end
    if (kind == PortWb && line_order_check && write_pending(w.addr)) begin
      fail($sformatf("AW of line %h while its previous write-back waits for B", w.addr));
    end
    if (!wr_pending.exists(w.addr >> 6)) wr_pending[w.addr>>6] = 0;
    wr_pending[w.addr>>6]++;
    aw_q.push_back(w);
  endfunction

  function void accept_w(u64 now, axi_w_t wb);
    b_t b;
    int n;
    w_beats++;
    last_w = wb;
    n = aw_q[0].beats;
    aw_q[0].data[2*n] = wb.data[63:0];
    aw_q[0].data[2*n+1] = wb.data[127:64];
    aw_q[0].strb[n] = wb.strb;
    aw_q[0].beats++;
    if (wb.last != (aw_q[0].beats == aw_q[0].len + 1)) begin
      fail($sformatf("WLAST %0d on beat %0d of %0d", wb.last, n + 1, aw_q[0].len + 1));
    end
    if (!wb.last) return;
    b.id = aw_q[0].id;
    b.addr = aw_q[0].addr;
    b.ready_at = now + 64'(rng.range(lat_min / 2, lat_max / 2));
    if (kind == PortWb) begin
      for (int i = 0; i < 4; i++) begin
        if (aw_q[0].strb[i] != 16'hffff) fail($sformatf("write-back strobes %h", aw_q[0].strb[i]));
      end
      dbg(aw_q[0].addr, now, $sformatf(
          "write-back W done id %0d: %h %h %h %h %h %h %h %h",
          aw_q[0].id,
          aw_q[0].data[0],
          aw_q[0].data[1],
          aw_q[0].data[2],
          aw_q[0].data[3],
          aw_q[0].data[4],
          aw_q[0].data[5],
          aw_q[0].data[6],
          aw_q[0].data[7]
          ));
      sb.check_writeback(aw_q[0].addr, aw_q[0].data);
      b.resp = mem_resp(aw_q[0].addr);
      if (b.resp == AxiRespOkay) begin
        for (int i = 0; i < 8; i++) mem.put(aw_q[0].addr + 64'(8 * i), aw_q[0].data[i]);
      end
    end else begin
      u64 base;
      base   = {aw_q[0].addr[63:4], 4'b0};
      b.resp = dev_resp(aw_q[0].addr);
      if (b.resp == AxiRespOkay) begin
        mem.write(base, aw_q[0].strb[0][7:0], aw_q[0].data[0]);
        mem.write(base + 8, aw_q[0].strb[0][15:8], aw_q[0].data[1]);
      end
    end
    b_q.push_back(b);
    aw_q.delete(0);
  endfunction
endclass
