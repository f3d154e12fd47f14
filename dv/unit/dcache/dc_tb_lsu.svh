// dc_tb_lsu: model of the load-store unit as the D-cache sees it (doc/units/lsu.rst). Program
// operations enter a ROB-ordered window (LQ, SQ and ROB sizes of the configuration); loads take
// their first pass in program order on any pipe, replays use the last pipe only and have
// priority there; a store drain uses the last pipe, or (at random, one cycle in three) the
// lookup port of a lower pipe that takes no new operation, as the LSU's free-port drain does;
// at most one drain starts per cycle. A load waits after DcMiss for its MSHR to be free or its
// chunk written, after DcNoMshr for mshr_avail, and replays at once after DcConflict.
// Committed stores drain strictly in order, pipelined; a drain that does not hit squashes the
// younger drains in every pipe with dc_kill_i in their DC2 cycle and drains again from the
// failed store. Loads are
// also killed at random in DC2 (squash) and execute again. Device accesses wait for the ROB
// head and an empty SQ and use the device port one at a time. Loads forward from older stores
// still in the SQ in DC1 (stores leave the SQ at the end of DC3). LR and SC, as the head
// sequencer performs them, wait for an empty ROB and SQ and use the last pipe only; an SC is
// checked against the reservation of the reference model and written in DC3 when it succeeds.
// A write (drain, SC) that waits on an MSHR wakes when the MSHR is free (a write into a line
// being refilled is not done); a drain written while the refill of its line is still on the
// bus is an error.
class dc_tb_lsu;
  dc_tb_rng rng;
  dc_tb_gen gen;
  dc_tb_ref rf;
  dc_tb_sb sb;
  dc_tb_axi_slave dev_axi;
  int unsigned num_pipes;
  int unsigned lq_entries, sq_entries, rob_entries;
  int unsigned issue_pct;  // probability that a free pipe takes a new operation
  int unsigned kill_pml;  // loads killed in DC2, per thousand passes
  int unsigned last;  // last pipe
  // Store drains do not start while a refill of their line is on the bus (they would get DcMiss
  // on its MSHR): a variant that keeps random traffic away from that case, for runs that must
  // look past a failure there.
  bit drain_wait_fill;

  dc_tb_op rob[$];
  dc_tb_op lq[$];
  dc_tb_op sq[$];
  dc_tb_op ag[MaxPipes];
  dc_tb_op dc1[MaxPipes];
  dc_tb_op dc2[MaxPipes];
  bit k_ag[MaxPipes];
  bit k_dc1[MaxPipes];
  bit k_dc2[MaxPipes];
  dc_tb_op dc3;
  dc_tb_op dev_op;  // device access in progress
  bit dev_sent;  // request accepted by the port
  u64 last_drain_dw;
  bit drain_low;  // this cycle's drain may use a lower pipe's free port
  bit drain_started;  // a drain started in this cycle's AG
  u64 last_drain_cycle;
  u64 last_progress;
  u64 retired;
  u64 first_ag;
  u64 last_done;
  bit started;

  function new(dc_tb_rng rng, dc_tb_gen gen, dc_tb_ref rf, dc_tb_sb sb, dc_tb_axi_slave dev_axi,
               int unsigned num_pipes, int unsigned lq_entries, int unsigned sq_entries,
               int unsigned rob_entries);
    this.rng = rng;
    this.gen = gen;
    this.rf = rf;
    this.sb = sb;
    this.dev_axi = dev_axi;
    this.num_pipes = num_pipes;
    this.lq_entries = lq_entries;
    this.sq_entries = sq_entries;
    this.rob_entries = rob_entries;
    issue_pct = 70;
    kill_pml = 20;
    last = num_pipes - 1;
    reset(0);
  endfunction

  function void reset(u64 now);
    rob.delete();
    lq.delete();
    sq.delete();
    for (int p = 0; p < MaxPipes; p++) begin
      ag[p] = null;
      dc1[p] = null;
      dc2[p] = null;
      k_ag[p] = 0;
      k_dc1[p] = 0;
      k_dc2[p] = 0;
    end
    dc3 = null;
    dev_op = null;
    dev_sent = 0;
    last_progress = now;
    started = 0;
    gen.take();
  endfunction

  function bit idle();
    return rob.size() == 0 && sq.size() == 0 && dev_op == null && !gen.has_next();
  endfunction

  function string dump();
    string s;
    s = $sformatf("ROB %0d, LQ %0d, SQ %0d entries", rob.size(), lq.size(), sq.size());
    foreach (lq[i]) if (i < 6) s = {s, "\n  LQ ", lq[i].state.name(), " ", lq[i].describe()};
    foreach (sq[i]) if (i < 6) s = {s, "\n  SQ ", sq[i].state.name(), " ", sq[i].describe()};
    return s;
  endfunction

  // Oldest committed store not yet drained or in flight, if it is ready (strict order).
  function dc_tb_op drain_candidate();
    foreach (sq[i]) begin
      if (sq[i].state == StWritten || sq[i].state == StInPipe) continue;
      if (sq[i].committed && sq[i].state == StReady) begin
        if (drain_wait_fill && sb.refill.line_busy(sq[i].addr)) return null;
        return sq[i];
      end
      return null;
    end
    return null;
  endfunction

  function bit committed_in_sq();
    foreach (sq[i]) if (sq[i].committed) return 1'b1;
    return 1'b0;
  endfunction

  function dc_tb_op replay_candidate();
    foreach (lq[i]) if (lq[i].state == StReady && lq[i].passes > 0) return lq[i];
    return null;
  endfunction

  function void fill_req(dc_tb_op op, output dc_req_t r);
    r = dc_req_t'({rng.next(), rng.next()});
    r.valid = 1'b1;
    unique case (op.kind)
      TbStore: r.op = DcOpStore;
      TbLr: r.op = DcOpLr;
      TbSc: r.op = DcOpSc;
      default: r.op = DcOpLoad;
    endcase
    r.pa = paddr_t'(op.addr);
    if (op.kind == TbStore || op.kind == TbSc) begin
      r.be = op.be;
      r.wdata = op.wdata;
    end
    op.state = StInPipe;
  endfunction

  // New operation from the program for a free pipe slot: load (lookup), store (enters the SQ,
  // the slot writes its address and data) or device access (enters the ROB, no slot).
  function dc_tb_op dispatch(int p);
    dc_tb_op op;
    op = gen.peek();
    if (op == null || rob.size() >= rob_entries) return null;
    if (op.kind == TbLr || op.kind == TbSc) begin
      // at the ROB head with the SQ drained, on the last pipe
      if (p != int'(last) || rob.size() != 0 || sq.size() != 0) return null;
      gen.take();
      op.exp_data = rf.arch.get(op.addr);
      lq.push_back(op);
      rob.push_back(op);
      return op;
    end
    if (op.kind == TbLoad) begin
      if (lq.size() >= lq_entries) return null;
      gen.take();
      op.exp_data = rf.arch.get(op.addr);
      lq.push_back(op);
      rob.push_back(op);
      return op;
    end
    if (op.kind == TbStore) begin
      if (sq.size() >= sq_entries) return null;
      gen.take();
      rf.store(op.addr, op.be, op.wdata);
      dbg(op.addr, sb.now, $sformatf("store dispatched: %s", op.describe()));
      op.state = StReady;
      sq.push_back(op);
      rob.push_back(op);
      return null;
    end
    gen.take();
    rob.push_back(op);
    return null;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive (negative edge): kills in DC2, AG requests, device request
  // ---------------------------------------------------------------------------------------------
  function void drive(u64 now, output dc_req_t req[MaxPipes], output logic kill[MaxPipes],
                      output dc_dev_req_t dev);
    for (int p = 0; p < MaxPipes; p++) begin
      req[p] = dc_req_t'({rng.next(), rng.next()});
      req[p].valid = 1'b0;
      kill[p] = 1'b0;
    end
    // DC2 kills: squashed drains, and random load squashes
    for (int p = 0; p < int'(num_pipes); p++) begin
      if (dc2[p] != null && !k_dc2[p] && dc2[p].kind == TbLoad && rng.below(1000) < kill_pml) begin
        k_dc2[p] = 1'b1;
        dc2[p].state = StReady;
        dc2[p].hist = {dc2[p].hist, "K"};
        sb.kills++;
      end
      kill[p] = k_dc2[p];
    end
    // AG: internal operations on the last pipe first, new operations in program order; in a
    // cycle chosen for it the drain goes to the first lower pipe left without an operation
    drain_low = (num_pipes > 1) && rng.chance(33);
    drain_started = 1'b0;
    for (int p = 0; p < int'(num_pipes); p++) begin
      dc_tb_op op;
      op = null;
      if (p == int'(last)) begin
        dc_tb_op rp;
        dc_tb_op dr;
        rp = replay_candidate();
        dr = (drain_low || drain_started) ? null : drain_candidate();
        if (rp != null && dr != null) op = rng.chance(50) ? rp : dr;
        else if (rp != null) op = rp;
        else op = dr;
      end
      if (op == null && rng.chance(issue_pct)) op = dispatch(p);
      if (op == null && p != int'(last) && drain_low && !drain_started) begin
        op = drain_candidate();
        if (op != null) sb.drain_low++;
      end
      if (op != null && op.kind == TbStore) drain_started = 1'b1;
      if (op != null) begin
        fill_req(op, req[p]);
        op.passes++;
        ag[p]   = op;
        k_ag[p] = 1'b0;
        dbg(op.addr, now, $sformatf("pipe %0d AG: %s", p, op.describe()));
        if (!started) begin
          started  = 1'b1;
          first_ag = now;
        end
        if (op.kind == TbStore && (op.addr >> 3) == last_drain_dw && now == last_drain_cycle + 1)
        begin
          sb.drain_bypass++;
        end
        if (op.kind == TbStore) begin
          last_drain_dw = op.addr >> 3;
          last_drain_cycle = now;
        end
      end
    end
    // Device port: the ROB head, no store left in the SQ
    dev = dc_dev_req_t'({rng.next(), rng.next()});
    dev.valid = 1'b0;
    if (dev_op == null && rob.size() != 0 && !committed_in_sq() &&
        (rob[0].kind == TbDevLoad || rob[0].kind == TbDevStore) && !rob[0].started) begin
      dev_op = rob[0];
      dev_op.started = 1'b1;
      dev_sent = 1'b0;
    end
    if (dev_op != null && !dev_sent) begin
      dev.valid = 1'b1;
      dev.we = (dev_op.kind == TbDevStore);
      dev.addr = paddr_t'(dev_op.addr);
      dev.size = mem_size_e'(dev_op.size);
      dev.be = dev_op.be;
      dev.wdata = dev_op.wdata;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sample (before the positive edge): DC1 forwarding, AG snapshots, DC2 outcomes, DC3 writes,
  // wakeups, device response, retirement
  // ---------------------------------------------------------------------------------------------
  function void sample (u64 now, dc_rsp_t rsp[MaxPipes], dc_status_t st, logic dev_ready,
                        dc_dev_rsp_t dev_rsp, dc_dev_req_t dev_req);
    sb.now = now;
    // DC1: forwarding from older stores still in the SQ (youngest older store per byte)
    for (int p = 0; p < int'(num_pipes); p++) begin
      if (dc1[p] != null && !k_dc1[p] && (dc1[p].kind == TbLoad || dc1[p].kind == TbLr)) begin
        dc1[p].fwd_mask = '0;
        dc1[p].fwd_data = '0;
        foreach (sq[i]) begin
          if (sq[i].seq < dc1[p].seq && (sq[i].addr >> 3) == (dc1[p].addr >> 3)) begin
            for (int b = 0; b < 8; b++) begin
              if (sq[i].be[b]) begin
                dc1[p].fwd_mask[b] = 1'b1;
                dc1[p].fwd_data[8*b+:8] = sq[i].wdata[8*b+:8];
              end
            end
          end
        end
      end
    end
    // AG: the drained image this pass reads
    for (int p = 0; p < int'(num_pipes); p++) begin
      if (ag[p] != null && (ag[p].kind == TbLoad || ag[p].kind == TbLr)) begin
        ag[p].dsnap = rf.drained.get(ag[p].addr);
        ag[p].ag_cycle = now;
      end
    end
    // DC2: two lookups of one bank at different sets cannot both read their word
    if (num_pipes == 2 && dc2[0] != null && dc2[1] != null && !k_dc2[0] && !k_dc2[1] &&
        dc2[0].addr[5:3] == dc2[1].addr[5:3] && dc2[0].addr[11:6] != dc2[1].addr[11:6]) begin
      sb.bank_pairs++;
      if (rsp[0].status == DcHit && rsp[1].status == DcHit) begin
        sb.fail($sformatf(
                "both pipes hit on bank %0d at sets %0d and %0d: %s / %s",
                dc2[0].addr[5:3],
                dc2[0].addr[11:6],
                dc2[1].addr[11:6],
                dc2[0].describe(),
                dc2[1].describe()
                ));
      end
    end
    // DC2: outcomes
    for (int p = 0; p < int'(num_pipes); p++) begin
      if (!k_dc2[p] && (rsp[p].valid !== (dc2[p] != null))) begin
        sb.fail($sformatf(
                "pipe %0d: response valid %b in DC2, request valid %b two cycles before",
                p,
                rsp[p].valid,
                dc2[p] != null
                ));
      end
      if (dc2[p] != null && !k_dc2[p]) outcome(now, p, rsp[p]);
    end
    // DC3: the drain write is done; the store leaves the SQ at the end of this cycle
    if (dc3 != null) begin
      rf.drain(dc3.addr, dc3.be, dc3.wdata);
      dbg(dc3.addr, now, $sformatf("DC3 drain write: %s", dc3.describe()));
      if (dc3.kind == TbSc) begin
        dc3.state = StDone;
        dc3.done_cycle = now;
      end else begin
        sb.drains++;
      end
      foreach (sq[i]) begin
        if (sq[i] == dc3) begin
          sq.delete(i);
          break;
        end
      end
      last_progress = now;
    end
    dc3 = null;
    for (int p = 0; p < int'(num_pipes); p++) begin
      if (dc2[p] != null && !k_dc2[p] && (dc2[p].kind == TbStore || dc2[p].kind == TbSc) &&
          dc2[p].state == StWritten) begin
        dc3 = dc2[p];
      end
    end
    for (int p = 0; p < MaxPipes; p++) begin
      dc2[p] = dc1[p];
      k_dc2[p] = k_dc1[p];
      dc1[p] = ag[p];
      k_dc1[p] = k_ag[p];
      ag[p] = null;
      k_ag[p] = 1'b0;
    end
    // Wakeups (levels)
    foreach (lq[i]) wake(lq[i], st);
    foreach (sq[i]) wake(sq[i], st);
    // Device port
    if (dev_op != null && !dev_sent && dev_req.valid && dev_ready) dev_sent = 1'b1;
    if (dev_rsp.valid) device_response(now, dev_rsp);
    retire(now);
  endfunction

  function void wake(dc_tb_op op, dc_status_t st);
    if (op.state == StWaitMshr) begin
      // A write (drain, SC) waits until its MSHR is free (doc/units/lsu.rst: a line is written
      // only once valid); a load also wakes on its refilled chunk (early restart).
      if (!st.busy[op.mshr] || (st.chunk_done[op.mshr][op.chunk] &&
                                op.kind != TbStore && op.kind != TbSc))
        op.state = StReady;
    end else if (op.state == StWaitAvail) begin
      if (st.mshr_avail) op.state = StReady;
    end
  endfunction

  function void outcome(u64 now, int p, dc_rsp_t r);
    dc_tb_op op;
    op = dc2[p];
    op.hist = {op.hist, r.status.name().substr(2, 3)};
    dbg(op.addr, now, $sformatf(
        "pipe %0d DC2 %s mshr %0d data %h: %s",
        p,
        r.status.name(),
        r.mshr_idx,
        r.data,
        op.describe()
        ));
    if (op.kind == TbSc) begin
      sc_outcome(now, r);
      return;
    end
    if (op.kind == TbLoad || op.kind == TbLr) begin
      unique case (r.status)
        DcHit: begin
          sb.check_load_hit(op, r);
          if (op.kind == TbLr) begin
            rf.lr_hit(op.addr);
            sb.lr_hits++;
          end
          op.state = StDone;
          op.done_cycle = now;
          last_done = now;
        end
        DcMiss: begin
          if (int'(r.mshr_idx) >= int'(sb.refill.num_ids)) begin
            sb.fail($sformatf("DcMiss names MSHR %0d: %s", r.mshr_idx, op.describe()));
          end
          op.state = StWaitMshr;
          op.mshr  = int'(r.mshr_idx);
          sb.on_miss(op, op.mshr);
          rf.allocation_in_set(op.addr);
        end
        DcNoMshr: begin
          op.state = StWaitAvail;
          sb.on_nomshr(op);
        end
        default: begin
          op.state = StReady;
          sb.conflicts++;
        end
      endcase
      return;
    end
    // Store drain
    unique case (r.status)
      DcHit: begin
        // doc/units/dcache.rst, Responses: a write into a line whose refill is outstanding
        // gets DcMiss on that MSHR (the last beat would mark the line clean)
        if (sb.refill.line_busy(op.addr)) begin
          sb.fail($sformatf(
                  "store drain DcHit while the refill of line %h is on the bus: %s",
                  op.addr >> 6 << 6,
                  op.describe()
                  ));
        end
        if (sb.poison_rule && r.poisoned) begin
          // doc/units/dcache.rst, "Writes into a poisoned line": not performed (no DC3 write),
          // the store completes and bus_err_irq_o pulses once
          if (!is_poison_line(op.addr)) begin
            sb.fail($sformatf(
                    "drain DcHit poisoned on a line refilled without error: %s", op.describe()));
          end
          op.state = StDone;
          op.done_cycle = now;
          sb.poison_drains++;
          sb.irq_expected++;
          foreach (sq[i]) begin
            if (sq[i] == op) begin
              sq.delete(i);
              break;
            end
          end
          last_progress = now;
          return;
        end
        if (sb.poison_rule && is_poison_line(op.addr)) begin
          sb.fail($sformatf(
                  "drain DcHit without poisoned on a line whose refill failed: %s", op.describe()));
        end
        op.state = StWritten;
      end
      DcMiss: begin
        if (int'(r.mshr_idx) >= int'(sb.refill.num_ids)) begin
          sb.fail($sformatf("DcMiss names MSHR %0d: %s", r.mshr_idx, op.describe()));
        end
        op.state = StWaitMshr;
        op.mshr  = int'(r.mshr_idx);
        sb.drain_misses++;
        sb.on_miss(op, op.mshr);
        rf.allocation_in_set(op.addr);
      end
      DcNoMshr: begin
        op.state = StWaitAvail;
        sb.on_nomshr(op);
      end
      default: begin
        op.state = StReady;
        sb.conflicts++;
      end
    endcase
    if (op.state != StWritten) begin
      // squash the younger drains in DC1 and AG of every pipe; they drain again after this one
      for (int q = 0; q < int'(num_pipes); q++) begin
        if (dc1[q] != null && dc1[q].kind == TbStore && !k_dc1[q]) begin
          k_dc1[q] = 1'b1;
          dc1[q].state = StReady;
          dc1[q].hist = {dc1[q].hist, "S"};
        end
        if (ag[q] != null && ag[q].kind == TbStore && !k_ag[q]) begin
          k_ag[q] = 1'b1;
          ag[q].state = StReady;
          ag[q].hist = {ag[q].hist, "S"};
        end
      end
    end
  endfunction

  // DC2 outcome of an SC (last pipe): DcHit with sc_fail as the reservation model expects, a
  // DcMiss on an MSHR refilling the line, or a conflict; it never allocates (no DcNoMshr).
  function void sc_outcome(u64 now, dc_rsp_t r);
    dc_tb_op op;
    bit      exp_ok;
    op = dc2[last];
    unique case (r.status)
      DcHit: begin
        bit uncertain;
        uncertain = rf.resv_uncertain;
        exp_ok = rf.sc_outcome(op.addr);
        // an SC on a poisoned line fails (doc/units/dcache.rst, "Writes into a poisoned line")
        if (sb.poison_rule && is_poison_line(op.addr)) exp_ok = 1'b0;
        op.sc_fail = r.sc_fail;
        if (uncertain && exp_ok && r.sc_fail) begin
          // the reserved line may have been evicted by an allocation in its set
          exp_ok = 1'b0;
          sb.sc_evicted++;
        end
        if (r.sc_fail != !exp_ok) begin
          sb.fail($sformatf(
                  "SC sc_fail %b, reservation model expects %s: %s",
                  r.sc_fail,
                  exp_ok ? "success" : "failure",
                  op.describe()
                  ));
        end
        if (exp_ok) begin
          rf.store(op.addr, op.be, op.wdata);
          op.state = StWritten;
          sb.sc_ok++;
        end else begin
          rf.touched[op.addr>>6] = 1'b1;
          op.state = StDone;
          op.done_cycle = now;
          sb.sc_failed++;
        end
      end
      DcMiss: begin
        // reached DC2 without a port conflict: the reservation is cleared
        void'(rf.sc_outcome(op.addr));
        op.state = StWaitMshr;
        op.mshr  = int'(r.mshr_idx);
      end
      DcNoMshr:
      sb.fail($sformatf("SC answered DcNoMshr (an SC allocates nothing): %s", op.describe()));
      default: begin
        op.state = StReady;
        sb.conflicts++;
      end
    endcase
  endfunction

  function void device_response(u64 now, dc_dev_rsp_t r);
    axi_resp_e exp;
    u64        v;
    if (dev_op == null || !dev_sent) sb.fail("device response without a request");
    exp = dev_resp(dev_op.addr);
    if (r.we != (dev_op.kind == TbDevStore))
      sb.fail($sformatf("device response we %b: %s", r.we, dev_op.describe()));
    if (r.err != (exp != AxiRespOkay)) begin
      sb.fail($sformatf(
              "device response err %b, bus answered %s: %s", r.err, exp.name(), dev_op.describe()));
    end
    if (dev_op.kind == TbDevLoad) begin
      if (dev_axi.last_ar.addr != paddr_t'(dev_op.addr) ||
          int'(dev_axi.last_ar.size) != dev_op.size) begin
        sb.fail($sformatf("device AR %p for %s", dev_axi.last_ar, dev_op.describe()));
      end
      v = rf.dev.get(dev_op.addr);
      if (!r.err && r.rdata != v) begin
        sb.fail($sformatf("device load data %h, device image %h: %s", r.rdata, v, dev_op.describe()
                ));
      end
    end else begin
      logic [15:0] strb;
      strb = dev_op.addr[3] ? {dev_op.be, 8'h00} : {8'h00, dev_op.be};
      if (dev_axi.last_aw.addr != paddr_t'(dev_op.addr) || int'(dev_axi.last_aw.size) != dev_op.size
          || dev_axi.last_w.strb != strb || !dev_axi.last_w.last) begin
        sb.fail($sformatf(
                "device AW %p W strb %h last %b for %s",
                dev_axi.last_aw,
                dev_axi.last_w.strb,
                dev_axi.last_w.last,
                dev_op.describe()
                ));
      end
      for (int b = 0; b < 8; b++) begin
        if (dev_op.be[b] && dev_axi.last_w.data[64*int'(dev_op.addr[3])+8*b+:8] !=
            dev_op.wdata[8*b+:8]) begin
          sb.fail($sformatf("device W data %h for %s", dev_axi.last_w.data, dev_op.describe()));
        end
      end
      if (!r.err) rf.dev_store(dev_op.addr, dev_op.be, dev_op.wdata);
    end
    sb.dev_ops++;
    dev_op.state = StDone;
    dev_op = null;
    dev_sent = 1'b0;
    last_progress = now;
  endfunction

  // In order, up to four per cycle, at most one store; a store commits when it retires.
  function void retire(u64 now);
    int n;
    bit st;
    n  = 0;
    st = 0;
    while (rob.size() != 0 && n < 4) begin
      dc_tb_op h;
      h = rob[0];
      if (h.kind == TbLoad || h.kind == TbLr || h.kind == TbSc) begin
        if (h.state != StDone) break;
        foreach (lq[i]) begin
          if (lq[i] == h) begin
            lq.delete(i);
            break;
          end
        end
      end else if (h.kind == TbStore) begin
        if (st) break;
        h.committed = 1'b1;
        st = 1'b1;
      end else begin
        if (h.state != StDone) break;
      end
      void'(rob.pop_front());
      n++;
      retired++;
      last_progress = now;
    end
  endfunction
endclass
