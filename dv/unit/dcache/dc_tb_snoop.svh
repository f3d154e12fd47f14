// dc_tb_snoop: model of the cluster L2's snoop channel and the checks of every response
// (doc/units/dcache.rst, "Snoops"; doc/integration.rst, "Snoop channel").
//
// Requests: Invalidate only on read-only lines of the pool (the program never stores to them;
// with each Invalidate the model rewrites the line in the AXI memory and the reference images,
// as another agent's write through the L2 would), Clean and CleanInvalidate on any pool line,
// error line or read-only line, often one whose refill is outstanding, whose write-back is on
// the bus or that holds the LR reservation. The request is held until req_ready; responses are
// taken with rsp_ready at random. Checks, against the reference model's view of the line
// (dirty from a drain until a write-back's B, the drained image, the memory image):
// * one response per request, in order, within RspTimeout cycles, none without a request;
// * dirty = 1 only with hit = 1 and a line dirty at acceptance (or made dirty by a write that
//   was already in DC2); for Clean and CleanInvalidate, only after a write-back B of the line;
// * dirty = 0 only when the line is not dirty in the model at the response;
// * Clean, CleanInvalidate answered OKAY: memory equals the drained image of the line;
// * SnoopRespError only for a dirty error line; a dirty error line cleaned answers it;
// * an invalidating snoop gives exactly one snoop_inv_o notice of its line before its response
//   and none otherwise; the notice clears the model's LR reservation of the line, and later
//   loads of the line that hit must follow a new refill (checked in the scoreboard);
// * no drain writes the line of an open snoop later than one cycle after its acceptance.
class dc_tb_snoop;
  localparam u64 RspTimeout = 20000;

  typedef struct {
    elm_bus_pkg::snoop_op_e op;
    u64                     line;       // line number (address >> 6)
    u64                     accepted;
    bit                     dirty_acc;  // model dirty at acceptance
    int unsigned            b_acc;      // write-back B responses of the line at acceptance
    int unsigned            notices;    // snoop_inv_o notices of the line seen
  } snp_t;

  dc_tb_rng rng;
  dc_tb_ref rf;
  dc_tb_sb sb;
  dc_tb_gen gen;
  dc_tb_image mem;
  dc_tb_axi_slave refill;
  dc_tb_axi_slave wb;
  int unsigned pml;  // new request per thousand cycles (0: off)
  int unsigned rsp_ready_pct;
  elm_bus_pkg::elm_snoop_req_t req;  // driven
  snp_t open_q[$];  // accepted, not answered
  snp_t cur;  // request being driven
  bit cur_valid;
  bit directed;  // a directed request is being driven
  bit held;  // an AMO window is open: writes into a snooped line are performed (no freeze)
  elm_bus_pkg::elm_snoop_rsp_t last_rsp;  // the last response taken

  // Counters of the cases (test report)
  int unsigned n_req, n_rsp, n_inv, n_cln, n_cinv, n_hit, n_dirty, n_err;
  int unsigned n_refilling, n_wb, n_resv, n_dirty_acc, n_notices, n_ro_rewrite, n_in_clean;

  function new(dc_tb_rng rng, dc_tb_ref rf, dc_tb_sb sb, dc_tb_gen gen, dc_tb_image mem,
               dc_tb_axi_slave refill, dc_tb_axi_slave wb);
    this.rng = rng;
    this.rf = rf;
    this.sb = sb;
    this.gen = gen;
    this.mem = mem;
    this.refill = refill;
    this.wb = wb;
    pml = 0;
    rsp_ready_pct = 80;
    reset();
  endfunction

  function void reset();
    // A reset drops the open snoops without a response (doc/units/dcache.rst).
    open_q.delete();
    cur_valid = 1'b0;
    directed = 1'b0;
    req = '0;
  endfunction

  function bit idle();
    return open_q.size() == 0 && !cur_valid;
  endfunction

  // Line of an outstanding refill, write-back or reservation, or -1.
  function longint interesting();
    u64 c[$];
    foreach (refill.rd_q[i]) c.push_back(refill.rd_q[i].addr >> 6);
    foreach (wb.aw_q[i]) c.push_back(wb.aw_q[i].addr >> 6);
    foreach (wb.b_q[i]) c.push_back(wb.b_q[i].addr >> 6);
    if (rf.resv_valid) c.push_back(rf.resv_addr >> 6);
    foreach (rf.dirty[l]) if (c.size() < 24) c.push_back(l);
    if (c.size() == 0) return -1;
    return longint'(c[rng.below(c.size())]);
  endfunction

  // The L2 model's own write of a read-only line, made when it sends the Invalidate.
  function void rewrite(u64 line);
    for (int i = 0; i < 8; i++) begin
      u64 a;
      u64 v;
      a = (line << 6) + 64'(8 * i);
      v = rng.next();
      sb.ro_prev[a>>3] = rf.drained.get(a);
      sb.ro_bump[line] = sb.now;
      mem.put(a, v);
      rf.arch.put(a, v);
      rf.drained.put(a, v);
    end
    n_ro_rewrite++;
  endfunction

  function void start(elm_bus_pkg::snoop_op_e op, u64 line);
    cur = '{op: op, line: line, accepted: 0, dirty_acc: 0, b_acc: 0, notices: 0};
    cur_valid = 1'b1;
    if (op == elm_bus_pkg::SnoopInvalidate) rewrite(line);
  endfunction

  function void pick();
    int unsigned k;
    longint      l;
    u64          line;
    k = rng.below(3);
    if (k == 0 && open_q.size() != 0) return;  // one rewrite of the L2 model at a time
    if (k == 0) begin
      start(elm_bus_pkg::SnoopInvalidate, gen.ro_line(rng.below(2 * gen.num_sets)) >> 6);
      return;
    end
    l = rng.chance(50) ? interesting() : -1;
    if (l >= 0) line = u64'(l);
    else if (rng.chance(20)) line = gen.ro_line(rng.below(2 * gen.num_sets)) >> 6;
    else if (rng.chance(10))
      line = (ErrBase >> 6) + 64'(rng.below(2)) * 64 + 64'(gen.sets[rng.below(gen.num_sets)]);
    else line = gen.pool_line(rng.below(gen.num_tags), gen.sets[rng.below(gen.num_sets)]) >> 6;
    start((k == 1) ? elm_bus_pkg::SnoopClean : elm_bus_pkg::SnoopCleanInvalidate, line);
  endfunction

  // Drive (negative edge)
  function void drive(u64 now);
    if (!cur_valid && !directed && pml != 0 && rng.below(1000) < pml) pick();
    req = elm_bus_pkg::elm_snoop_req_t'({rng.next(), rng.next()});
    req.req_valid = cur_valid;
    if (cur_valid) begin
      req.op   = cur.op;
      req.addr = elm_bus_pkg::axi_addr_t'((cur.line << 6) | 64'(rng.below(64)));
    end
    req.rsp_ready = rng.chance(rsp_ready_pct);
  endfunction

  // Sample (before the positive edge), after the AXI and LSU models of the cycle
  function void sample (u64 now, elm_bus_pkg::elm_snoop_rsp_t rsp, dc_snoop_inv_t inv);
    if (inv.valid) on_notice(now, u64'(inv.line));
    if (req.rsp_ready && rsp.rsp_valid) on_response(now, rsp);
    if (cur_valid && rsp.req_ready) begin
      cur.accepted  = now;
      cur.dirty_acc = rf.is_dirty(cur.line);
      cur.b_acc     = rf.b_count(cur.line);
      n_req++;
      if (refill.line_busy(cur.line << 6)) n_refilling++;
      if (wb.write_pending(cur.line << 6)) n_wb++;
      if (rf.resv_valid && (rf.resv_addr >> 6) == cur.line) n_resv++;
      if (cur.dirty_acc) n_dirty_acc++;
      unique case (cur.op)
        elm_bus_pkg::SnoopInvalidate: n_inv++;
        elm_bus_pkg::SnoopClean: n_cln++;
        default: n_cinv++;
      endcase
      dbg(cur.line << 6, now, $sformatf(
          "snoop %s accepted, model dirty %b", cur.op.name(), cur.dirty_acc));
      open_q.push_back(cur);
      cur_valid = 1'b0;
      directed  = 1'b0;
    end
    // A write into the line of an open snoop replays (from one cycle after acceptance on).
    foreach (open_q[i]) begin
      if (rf.last_drain.exists(
              open_q[i].line
          ) && rf.last_drain[open_q[i].line] == now && now > open_q[i].accepted + 1 && !held) begin
        sb.fail($sformatf(
                "drain into line %h of an open snoop accepted in cycle %0d",
                open_q[i].line << 6,
                open_q[i].accepted
                ));
      end
      if (rf.last_drain.exists(open_q[i].line) && rf.last_drain[open_q[i].line] == now) begin
        open_q[i].dirty_acc = 1'b1;
      end
    end
    if (open_q.size() != 0 && now - open_q[0].accepted > RspTimeout) begin
      sb.fail($sformatf(
              "snoop of line %h: no response %0d cycles after acceptance",
              open_q[0].line << 6,
              RspTimeout
              ));
    end
  endfunction

  function void on_notice(u64 now, u64 addr);
    bit found;
    if (addr[5:0] != 0) sb.fail($sformatf("snoop_inv_o line %h not line-aligned", addr));
    found = 1'b0;
    foreach (open_q[i]) begin
      if (open_q[i].line == (addr >> 6) && open_q[i].op != elm_bus_pkg::SnoopClean) begin
        found = 1'b1;
        open_q[i].notices++;
      end
    end
    if (!found) sb.fail($sformatf("snoop_inv_o for line %h without an invalidating snoop", addr));
    n_notices++;
    sb.inv_time[addr>>6] = now;
    if (rf.resv_valid && (rf.resv_addr >> 6) == (addr >> 6)) rf.resv_valid = 1'b0;
    dbg(addr, now, "snoop invalidation notice");
  endfunction

  function void on_response(u64 now, elm_bus_pkg::elm_snoop_rsp_t rsp);
    snp_t s;
    u64   la;
    bit   cleaning;
    bit   err_line;
    if (open_q.size() == 0) begin
      sb.fail("snoop response without an outstanding request");
      return;
    end
    s = open_q.pop_front();
    n_rsp++;
    last_rsp = rsp;
    la = s.line << 6;
    cleaning = (s.op != elm_bus_pkg::SnoopInvalidate);
    err_line = is_wb_err_line(la);
    if (rsp.hit) n_hit++;
    if (rsp.dirty) n_dirty++;
    if (rsp.resp == elm_bus_pkg::SnoopRespError) n_err++;
    dbg(la, now, $sformatf(
        "snoop %s response hit %b dirty %b resp %s",
        s.op.name(),
        rsp.hit,
        rsp.dirty,
        rsp.resp.name()
        ));
    if (rsp.resp != elm_bus_pkg::SnoopRespOkay && rsp.resp != elm_bus_pkg::SnoopRespError) begin
      sb.fail($sformatf("snoop of line %h: response code %0d", la, rsp.resp));
    end
    if (rsp.dirty && !rsp.hit) sb.fail($sformatf("snoop of line %h: dirty without hit", la));
    if (rsp.dirty && !s.dirty_acc && !sb.lost.exists(s.line)) begin
      sb.fail($sformatf("snoop %s of line %h: dirty, but the line was clean", s.op.name(), la));
    end
    if (rsp.dirty && cleaning && rf.b_count(s.line) == s.b_acc) begin
      sb.fail($sformatf(
              "snoop %s of line %h: dirty response before the write-back's B", s.op.name(), la));
    end
    if (!rsp.dirty && rf.is_dirty(s.line) && !sb.lost.exists(s.line)) begin
      sb.fail($sformatf(
              "snoop %s of line %h: clean response, the line holds dirty data", s.op.name(), la));
    end
    if (rsp.resp == elm_bus_pkg::SnoopRespError && !(err_line && rsp.dirty)) begin
      sb.fail($sformatf("snoop of line %h: SnoopRespError without a failed write-back", la));
    end
    if (cleaning && err_line && rsp.dirty && rsp.resp != elm_bus_pkg::SnoopRespError) begin
      sb.fail($sformatf("snoop of line %h: write-back error not given in the response", la));
    end
    if (cleaning && !err_line && !sb.lost.exists(
            s.line
        ) && rsp.resp == elm_bus_pkg::SnoopRespOkay) begin
      for (int i = 0; i < 8; i++) begin
        u64 a;
        a = la + 64'(8 * i);
        if (mem.get(a) != rf.drained.get(a)) begin
          sb.fail($sformatf(
                  "snoop %s of line %h answered: memory %h, cache content %h at %h",
                  s.op.name(),
                  la,
                  mem.get(
                      a
                  ),
                  rf.drained.get(
                      a
                  ),
                  a
                  ));
        end
      end
    end
    if ((s.op != elm_bus_pkg::SnoopClean) != (s.notices == 1)) begin
      sb.fail($sformatf("snoop %s of line %h: %0d invalidation notices", s.op.name(), la, s.notices
              ));
    end
    // Invalidate discards dirty data: the line is what the memory (the L2's copy) holds.
    if (s.op == elm_bus_pkg::SnoopInvalidate && rsp.dirty) begin
      for (int i = 0; i < 8; i++) begin
        u64 a;
        a = la + 64'(8 * i);
        rf.drained.put(a, mem.get(a));
        rf.arch.put(a, mem.get(a));
      end
      if (rf.dirty.exists(s.line)) rf.dirty.delete(s.line);
    end
  endfunction

  function void report(string tag);
    $display(
        "[%0d] %s: snoops %0d (invalidate %0d, clean %0d, clean-invalidate %0d), responses %0d,",
        sb.now, tag, n_req, n_inv, n_cln, n_cinv, n_rsp);
    $display("    hit %0d, dirty %0d, error %0d, invalidation notices %0d, L2 rewrites %0d;",
             n_hit, n_dirty, n_err, n_notices, n_ro_rewrite);
    $display(
        "    at acceptance: refilling %0d, in the write-back path %0d, LR-reserved %0d, dirty %0d,",
        n_refilling, n_wb, n_resv, n_dirty_acc);
    $display("    during a clean sweep %0d;", n_in_clean);
    $display(
        "    loads of rewritten lines %0d (old value before the notice %0d), hits after notice %0d",
        sb.ro_checked, sb.ro_old_seen, sb.stale_checked);
  endfunction
endclass
