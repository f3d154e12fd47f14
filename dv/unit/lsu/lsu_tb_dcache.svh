// lsu_tb_dcache: model of elm_dcache's lookup ports as the LSU sees them (doc/units/dcache.rst,
// "Lookup pipeline", "Responses", "MSHRs", "LR/SC reservation", "Clean sweep", "Line holds"):
// a request in AG (page offset), its page in DC1, the answer in DC2 and the DC2 kill. The data
// of a load is the image as of the writes performed before its AG cycle; a write performed
// in DC3 of the AG cycle answers DcConflict (the data port is taken). Lines are present or
// missing; a miss allocates an MSHR (one per cycle, pipe 0 first), merges into the MSHR of its
// line, or answers DcNoMshr; the refill writes its chunks one per cycle from the critical one
// after a random latency, and a chunk already written is a hit for a load; writes wait for the
// MSHR to be free. Random DcConflict answers, random periods without a free MSHR (the
// write-back buffer full), random evictions and snoop invalidations (+snoops; the data stay,
// the line leaves, the reservation with it). One write per DC2 cycle (the last pipe wins).
// Performed writes go to the image in DC3 and to the core model's write check.
class lsu_tb_dcache;
  elm_tb_rng rng;
  lsu_tb_core core;
  lsu_tb_mem img;
  int np;
  int n_mshr;
  int cycle;
  // Knobs
  int conflict_pct;
  int lat_min;
  int lat_max;
  int cap;  // lines held before an eviction
  int noavail_pm;  // cycles per thousand that start a period without a free MSHR
  int snoop_pm;  // snoop invalidations per thousand cycles
  int ext_pm;  // writes of another agent to the snoop line per thousand cycles
  bit ecc_on;  // answer ecc_err and poisoned for the words of the ecc test
  int n_ecc;
  bit ext_pend;  // a write of this cycle (applied at its end)
  int ext_d;
  u64 ext_v;
  int n_ext;
  // Pipe stages: AG request sampled last cycle, DC1 with page and data (answered in DC2)
  dc_req_t ag_q[MaxPipes];
  dc_req_t s1_q[MaxPipes];
  u64 s1_pa[MaxPipes];
  u64 s1_data[MaxPipes];
  bit s1_conf[MaxPipes];
  bit s1_pres[MaxPipes];  // the line was valid in the DC1 tag compare
  // Answers of this cycle and their effects (performed unless killed)
  dc_rsp_t rsp[MaxPipes];
  int eff[MaxPipes];  // 0 none, 1 allocate MSHR, 2 write, 3 reserve, 4 SC answer
  int eff_m[MaxPipes];
  bit eff_sc[MaxPipes];
  // MSHRs
  bit m_busy[8];
  u64 m_line[8];
  int m_start[8];
  int m_crit[8];
  bit [3:0] m_done[8];
  bit present[u64];
  int noavail_end;
  // Writes waiting for their DC3 cycle
  typedef struct {
    u64  pa;
    be_t be;
    u64  data;
    int  dc3;
  } pw_t;
  pw_t pend[$];
  // Reservation, clean sweep, snoop state
  bit res_valid;
  u64 res_pa;
  bit clean_on;
  int clean_end;
  int snoop_busy_end;
  bit win_open;
  // Counters
  int n_hit, n_miss, n_merge, n_nomshr, n_conflict, n_writes, n_kill, n_snoop, n_clean;
  int n_chunk_hit, n_evict;

  function new(elm_tb_rng rng, lsu_tb_core core, lsu_tb_mem img, int np, int n_mshr);
    this.rng = rng;
    this.core = core;
    this.img = img;
    this.np = np;
    this.n_mshr = n_mshr;
    conflict_pct = 5;
    lat_min = 4;
    lat_max = 40;
    cap = 8;
    noavail_pm = 5;
    snoop_pm = 0;
    ext_pm = 0;
    clear();
  endfunction

  function void clear();
    for (int p = 0; p < MaxPipes; p++) begin
      ag_q[p] = '0;
      s1_q[p] = '0;
      rsp[p]  = '0;
      eff[p]  = 0;
    end
    for (int m = 0; m < 8; m++) m_busy[m] = 0;
    present.delete();
    // Writes answered DcHit before a reset are performed.
    while (pend.size() != 0) begin
      img.wr_dword(pend[0].pa, pend[0].be, pend[0].data);
      void'(pend.pop_front());
    end
    res_valid = 0;
    clean_on = 0;
    noavail_end = 0;
    snoop_busy_end = 0;
    win_open = 0;
    ext_pend = 0;
    for (int p = 0; p < MaxPipes; p++) s1_pres[p] = 0;
  endfunction

  function u64 line_of(u64 pa);
    return pa & ~u64'(63);
  endfunction

  function int mshr_of(u64 pa);
    for (int m = 0; m < n_mshr; m++) if (m_busy[m] && m_line[m] == line_of(pa)) return m;
    return -1;
  endfunction

  function bit avail();
    if (cycle < noavail_end) return 0;
    for (int m = 0; m < n_mshr; m++) if (!m_busy[m]) return 1;
    return 0;
  endfunction

  function dc_status_t status();
    dc_status_t st;
    st = '0;
    for (int m = 0; m < n_mshr; m++) begin
      st.busy[m] = m_busy[m];
      st.chunk_done[m] = m_busy[m] ? m_done[m] : '0;
    end
    st.mshr_avail = avail();
    return st;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DC2 answers of this cycle (effects wait for the kill)
  // ---------------------------------------------------------------------------------------------
  function void respond();
    int alloc_line_m;
    u64 alloc_line;
    bit alloc_taken;
    int whit;
    alloc_taken  = 0;
    alloc_line   = 0;
    alloc_line_m = -1;
    for (int p = 0; p < np; p++) begin
      dc_req_t q;
      dc_rsp_t r;
      u64 pa;
      int m;
      q = s1_q[p];
      pa = s1_pa[p];
      r = '0;
      eff[p] = 0;
      eff_sc[p] = 0;
      if (q.valid) begin
        r.valid = 1'b1;
        m = mshr_of(pa);
        if (s1_conf[p] || rng.chance(conflict_pct)) begin
          r.status = DcConflict;
        end else if (q.op == DcOpSc) begin
          r.status = DcHit;
          eff[p] = 4;
          eff_sc[p] = present.exists(line_of(pa)) && res_valid && res_pa == pa;
          r.sc_fail = !eff_sc[p];
        end else if (q.op == DcOpLoad || q.op == DcOpLr) begin
          if (s1_pres[p] || present.exists(line_of(pa)) || (m >= 0 && m_done[m][pa[5:4]])) begin
            r.status = DcHit;
            r.data = s1_data[p];
            r.ecc_err = ecc_on && ((pa & ~u64'(7)) == EccWord0 || (pa & ~u64'(7)) == EccWord1);
            r.poisoned = ecc_on && (line_of(pa) == PoisonLine);
            if (r.ecc_err || r.poisoned) n_ecc++;
            if (q.op == DcOpLr) eff[p] = 3;
            if (!present.exists(line_of(pa))) n_chunk_hit++;
          end else if (m >= 0) begin
            r.status   = DcMiss;
            r.mshr_idx = mshr_idx_t'(m);
          end else if (alloc_taken && alloc_line == line_of(pa)) begin
            r.status   = DcMiss;
            r.mshr_idx = mshr_idx_t'(alloc_line_m);
          end else if (alloc_taken) begin
            r.status = DcConflict;  // one allocation per cycle
          end else if (!avail()) begin
            r.status = DcNoMshr;
          end else begin
            for (int i = n_mshr - 1; i >= 0; i--) if (!m_busy[i]) m = i;
            r.status = DcMiss;
            r.mshr_idx = mshr_idx_t'(m);
            eff[p] = 1;
            eff_m[p] = m;
            alloc_taken = 1;
            alloc_line = line_of(pa);
            alloc_line_m = m;
          end
        end else begin  // DcOpStore: drain or AMO write
          if (present.exists(line_of(pa))) begin
            r.status = DcHit;
            eff[p]   = 2;
          end else if (m >= 0) begin
            r.status   = DcMiss;
            r.mshr_idx = mshr_idx_t'(m);
          end else if (alloc_taken && alloc_line == line_of(pa)) begin
            r.status   = DcMiss;
            r.mshr_idx = mshr_idx_t'(alloc_line_m);
          end else if (alloc_taken) begin
            r.status = DcConflict;
          end else if (!avail()) begin
            r.status = DcNoMshr;
          end else begin
            for (int i = n_mshr - 1; i >= 0; i--) if (!m_busy[i]) m = i;
            r.status = DcMiss;
            r.mshr_idx = mshr_idx_t'(m);
            eff[p] = 1;
            eff_m[p] = m;
            alloc_taken = 1;
            alloc_line = line_of(pa);
            alloc_line_m = m;
          end
        end
      end
      rsp[p] = r;
    end
    // One write per DC2 cycle: a lower pipe's write replays when the last pipe's write hits.
    whit = -1;
    for (int p = np - 1; p >= 0; p--) begin
      if (eff[p] == 2 || (eff[p] == 4 && eff_sc[p])) begin
        if (whit >= 0) begin
          rsp[p].status = DcConflict;
          rsp[p].sc_fail = 1'b0;
          eff[p] = 0;
        end else whit = p;
      end
    end
    for (int p = 0; p < np; p++) begin
      if (!rsp[p].valid) continue;
      case (rsp[p].status)
        DcHit: n_hit++;
        DcMiss: begin
          if (eff[p] == 1) n_miss++;
          else n_merge++;
        end
        DcNoMshr: n_nomshr++;
        default: n_conflict++;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sampling of this cycle's LSU outputs: kills and effects, then the stages move
  // ---------------------------------------------------------------------------------------------
  function void sample (dc_req_t req[MaxPipes], logic [MaxPipes-1:0][TagWidth-1:0] ppn,
                        logic [MaxPipes-1:0] kill);
    for (int p = 0; p < np; p++) begin
      if (!rsp[p].valid) continue;
      if (kill[p]) begin
        n_kill++;
        continue;
      end
      case (eff[p])
        1: begin
          m_busy[eff_m[p]]  = 1;
          m_line[eff_m[p]]  = line_of(s1_pa[p]);
          m_start[eff_m[p]] = cycle + int'(rng.range(lat_min, lat_max));
          m_crit[eff_m[p]]  = int'(s1_pa[p][5:4]);
          m_done[eff_m[p]]  = '0;
        end
        2: perform_write(p);
        3: begin
          res_valid = 1;
          res_pa = s1_pa[p];
        end
        4: begin
          if (eff_sc[p]) perform_write(p);
          core.sc_answer(eff_sc[p]);
          res_valid = 0;
        end
        default: ;
      endcase
    end
    // Writes performed in DC3 before the AG cycle of the lookups now in DC1 reach the image.
    while (pend.size() != 0 && pend[0].dc3 < cycle - 1) begin
      img.wr_dword(pend[0].pa, pend[0].be, pend[0].data);
      void'(pend.pop_front());
    end
    for (int p = 0; p < np; p++) begin
      s1_q[p] = ag_q[p];
      s1_pa[p] = (u64'(ppn[p]) << 12) | u64'(ag_q[p].pa[11:0]);
      s1_conf[p] = 0;
      s1_data[p] = img.rd_dword(s1_pa[p]);
      s1_pres[p] = ag_q[p].valid && present.exists(line_of(s1_pa[p]));
      // A DC3 write in the AG cycle took the data port.
      foreach (pend[i])
      if (pend[i].dc3 == cycle - 1 && (pend[i].pa >> 3) == (s1_pa[p] >> 3)) s1_conf[p] = 1;
      ag_q[p] = req[p];
    end
  endfunction

  function void perform_write(int p);
    pw_t w;
    w.pa   = s1_pa[p];
    w.be   = s1_q[p].be;
    w.data = s1_q[p].wdata;
    w.dc3  = cycle + 1;
    pend.push_back(w);
    n_writes++;
    core.cache_write(w.pa, w.be, w.data, s1_q[p].op);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of a cycle: refills, evictions, snoops, clean sweep
  // ---------------------------------------------------------------------------------------------
  // Snoop invalidation of this cycle (driven on snoop_inv_i): none while an AMO window is open.
  function dc_snoop_inv_t snoop(bit win_req);
    dc_snoop_inv_t s;
    s = '0;
    if (!win_req && ext_pm != 0 && mshr_of(SnpLine) < 0 && rng.range(0, 999) < ext_pm) begin
      ext_pend = 1;
      ext_d = int'(rng.range(0, 3));
      ext_v = {32'h5eed_0000 | 32'(ext_d), 32'(n_ext)};
      n_ext++;
      // The invalidating snoop pulses snoop_inv whether the line is present or not (a clean
      // line may have left silently, doc/units/dcache.rst "Snoops").
      s.valid = 1'b1;
      s.line  = paddr_t'(SnpLine);
      n_snoop++;
      return s;
    end
    if (win_req || snoop_pm == 0 || present.size() == 0) return s;
    if (rng.range(0, 999) >= snoop_pm) return s;
    begin
      u64 keys[$];
      u64 l;
      foreach (present[k]) keys.push_back(k);
      l = keys[rng.range(0, keys.size()-1)];
      present.delete(l);
      if (res_valid && line_of(res_pa) == l) res_valid = 0;
      s.valid = 1'b1;
      s.line = paddr_t'(l);
      snoop_busy_end = cycle + int'(rng.range(1, 6));
      n_snoop++;
    end
    return s;
  endfunction

  // Window grant of this cycle: no snoop open, or the window already open.
  function bit win_allow();
    return win_open || cycle >= snoop_busy_end;
  endfunction

  function void tick(bit win_req, bit win_gnt);
    win_open = win_req && win_gnt;
    if (ext_pend) begin
      u64 a;
      a = SnpLine + 8 * u64'(ext_d);
      core.ext_record(ext_d, img.rd_dword(a), ext_v);
      if (core.trace)
        $display(
            "%0d: other agent writes %h = %h, invalidation %0d",
            cycle,
            a,
            ext_v,
            present.exists(
                SnpLine
            )
        );
      img.wr_dword(a, 8'hff, ext_v);
      core.refm.wr_dword(a, 8'hff, ext_v);
      if (present.exists(SnpLine)) present.delete(SnpLine);
      if (res_valid && line_of(res_pa) == SnpLine) res_valid = 0;
      ext_pend = 0;
    end
    for (int m = 0; m < n_mshr; m++) begin
      if (!m_busy[m]) continue;
      if (m_done[m] == 4'hf) begin
        m_busy[m] = 0;
        present[m_line[m]] = 1;
        if (present.size() > cap) evict(m_line[m]);
      end else if (cycle >= m_start[m]) begin
        int c;
        c = (m_crit[m] + (cycle - m_start[m])) % 4;
        m_done[m][c] = 1'b1;
      end
    end
    if (cycle >= noavail_end && rng.range(0, 999) < noavail_pm)
      noavail_end = cycle + int'(rng.range(2, 20));
  endfunction

  function void evict(u64 keep);
    u64 keys[$];
    u64 l;
    foreach (present[k]) if (k != keep) keys.push_back(k);
    if (keys.size() == 0) return;
    l = keys[rng.range(0, keys.size()-1)];
    present.delete(l);
    if (res_valid && line_of(res_pa) == l) res_valid = 0;
    n_evict++;
  endfunction

  // FENCE.I: the sweep starts when the LSU asks (every committed store written), done is a
  // level while the request stays.
  function bit clean(bit req);
    if (!req) begin
      clean_on = 0;
      return 0;
    end
    if (!clean_on) begin
      clean_on  = 1;
      clean_end = cycle + int'(rng.range(3, 30));
      n_clean++;
      if (core.cst.size() != 0)
        core.fail($sformatf("clean request with %0d committed stores not written", core.cst.size()
                  ));
    end
    return cycle >= clean_end;
  endfunction
endclass
