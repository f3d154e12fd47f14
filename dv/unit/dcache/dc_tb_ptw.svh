// dc_tb_ptw: model of the MMU's walkers on the D-cache's walker port (elm_dcache_ptw,
// doc/units/mmu.rst and doc/units/dcache.rst, "Line holds"). The test queues PTE doubleword
// reads and compare-and-set requests; each is held on ptw_req_i until ptw_ready_o, with one
// request outstanding per walker ID. Checks of every response against the reference model:
// * one response per request, with the request's ID, within RspTimeout cycles;
// * a read returns the drained image of the doubleword (no error outside the error lines);
// * a compare-and-set succeeds (cas_ok) exactly when the drained image equals cmp_data at the
//   response; on success rdata is cmp_data and the model performs the write (swap_data into
//   the architectural and drained images: an implicit store of the walker), otherwise rdata is
//   the doubleword's value and nothing is written.
// The test that changes a PTE as another agent would (in the AXI memory and the reference
// images) does so only while the line is not in the cache.
class dc_tb_ptw;
  localparam u64 RspTimeout = 20000;

  typedef struct {
    elm_mmu_pkg::ptw_op_e op;
    int unsigned          id;
    u64                   pa;
    u64                   cmp;
    u64                   swap;
    u64                   sent;
  } preq_t;

  dc_tb_ref rf;
  dc_tb_sb sb;
  int unsigned num_ids;
  preq_t pend_q[$];  // queued, not yet taken
  preq_t out_q[$];  // taken, not yet answered
  elm_mmu_pkg::ptw_req_t req;  // driven
  elm_mmu_pkg::ptw_rsp_t last_rsp;
  preq_t last_req;
  // Counters of the outcomes (test report)
  int unsigned n_read, n_cas, n_cas_ok, n_cas_fail, n_err;

  function new(dc_tb_ref rf, dc_tb_sb sb, int unsigned num_ids);
    this.rf = rf;
    this.sb = sb;
    this.num_ids = num_ids;
    reset();
  endfunction

  function void reset();
    pend_q.delete();
    out_q.delete();
    req = '0;
  endfunction

  function bit idle();
    return pend_q.size() == 0 && out_q.size() == 0;
  endfunction

  function void read(u64 pa);
    pend_q.push_back('{op: elm_mmu_pkg::PtwRead, id: 0, pa: pa, cmp: 0, swap: 0, sent: 0});
  endfunction

  function void cas(u64 pa, u64 cmp, u64 swap);
    pend_q.push_back('{op: elm_mmu_pkg::PtwCas, id: 0, pa: pa, cmp: cmp, swap: swap, sent: 0
                     });
    rf.touched[pa>>6] = 1'b1;
  endfunction

  // A free walker ID, or -1.
  function int free_id();
    for (int unsigned i = 0; i < num_ids; i++) begin
      bit used;
      used = 1'b0;
      foreach (out_q[k]) if (out_q[k].id == i) used = 1'b1;
      if (!used) return int'(i);
    end
    return -1;
  endfunction

  // Drive (negative edge): the oldest queued request while a walker ID is free.
  function void drive(u64 now);
    int id;
    req = '0;
    if (pend_q.size() == 0) return;
    id = free_id();
    if (id < 0) return;
    pend_q[0].id = id;
    req.valid = 1'b1;
    req.op = pend_q[0].op;
    req.id = elm_mmu_pkg::ptw_id_t'(id);
    req.pa = elm_mmu_pkg::pa_t'(pend_q[0].pa);
    req.cmp_data = pend_q[0].cmp;
    req.swap_data = pend_q[0].swap;
  endfunction

  // Sample (before the positive edge): the handshake and the response of this cycle.
  function void sample (u64 now, logic ready, elm_mmu_pkg::ptw_rsp_t rsp);
    if (rsp.valid) on_response(now, rsp);
    if (req.valid && ready) begin
      preq_t p;
      p = pend_q.pop_front();
      p.sent = now;
      out_q.push_back(p);
    end
    foreach (out_q[i]) begin
      if (now - out_q[i].sent > RspTimeout) begin
        sb.fail(
            $sformatf(
            "walker port: no response %0d cycles after the request for %h", RspTimeout, out_q[i].pa
            ));
      end
    end
  endfunction

  function void on_response(u64 now, elm_mmu_pkg::ptw_rsp_t rsp);
    int k;
    preq_t p;
    u64 cur;
    k = -1;
    foreach (out_q[i]) if (k < 0 && out_q[i].id == int'(rsp.id)) k = i;
    if (k < 0) begin
      sb.fail($sformatf("walker port: response for walker %0d without a request", rsp.id));
      return;
    end
    p = out_q[k];
    out_q.delete(k);
    last_rsp = rsp;
    last_req = p;
    cur = rf.drained.get(p.pa);
    if (rsp.err) begin
      n_err++;
      if (!is_poison_line(p.pa)) begin
        sb.fail($sformatf("walker port: error response for %h (%s)", p.pa, p.op.name()));
      end
      return;
    end
    if (p.op == elm_mmu_pkg::PtwRead) begin
      n_read++;
      if (rsp.rdata != cur) begin
        sb.fail($sformatf(
                "walker port: read of %h returned %h, the cache holds %h", p.pa, rsp.rdata, cur));
      end
      return;
    end
    n_cas++;
    if (rsp.cas_ok != (cur == p.cmp)) begin
      sb.fail($sformatf(
              "walker port: compare-and-set of %h answered cas_ok %b: the doubleword holds %h, compare value %h (a write %s)",
              p.pa,
              rsp.cas_ok,
              cur,
              p.cmp,
              rsp.cas_ok ? "over a PTE that changed after the read" : "refused although equal"
              ));
    end
    if (rsp.cas_ok) begin
      n_cas_ok++;
      if (rsp.rdata != p.cmp) begin
        sb.fail($sformatf(
                "walker port: compare-and-set of %h succeeded with rdata %h, not %h",
                p.pa,
                rsp.rdata,
                p.cmp
                ));
      end
      rf.store(p.pa, '1, p.swap);
      rf.drain(p.pa, '1, p.swap);
    end else begin
      n_cas_fail++;
      if (rsp.rdata != cur) begin
        sb.fail($sformatf(
                "walker port: failed compare-and-set of %h returned %h, the cache holds %h",
                p.pa,
                rsp.rdata,
                cur
                ));
      end
    end
  endfunction

  function void report(string tag);
    $display(
        "[%0d] %s: walker reads %0d, compare-and-set %0d (written %0d, not equal %0d), errors %0d",
        sb.now, tag, n_read, n_cas, n_cas_ok, n_cas_fail, n_err);
  endfunction
endclass
