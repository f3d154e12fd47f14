// mmu_tb_ptw: the D-cache side of the walker port. Takes requests with random ready, answers
// each after a random latency (so the walkers' responses come out of order), reads and
// compare-and-sets the memory model atomically, answers err for poisoned doublewords, and
// sometimes changes the software bits (RSW) of a PTE between a walker's read and its
// compare-and-set, as another hart's store would, so that the compare-and-set fails.
//
// Checks: valid/ready with the payload held; one request per walker at a time; doubleword
// alignment; reads only of main memory that PMP lets an S-mode load read; a compare-and-set
// follows a read of the same PTE by the same walker, compares with the value read, and sets A
// (and D) of a valid leaf only; hardware update enabled; D only for a store at the ROB head; the
// leaf belongs to an accepted walk whose request it grants, and a superpage leaf is aligned.
typedef class mmu_tb_miss_mon;

class mmu_tb_ptw;
  typedef struct {
    ptw_op_e op;
    ptw_id_t id;
    u64      pa;
    pte_t    cmp;
    pte_t    swap;
    longint  due;
  } pend_t;

  mmu_tb_rng      rng;
  mmu_tb_mem      mem;
  mmu_tb_model    model;
  mmu_tb_miss_mon mons            [         2];
  int unsigned    num_walkers;
  int unsigned    ready_pct;
  int unsigned    max_lat;
  int unsigned    race_pct;
  pend_t          pend            [         $];
  bit             outstanding     [MaxWalkers];
  bit             have_read       [MaxWalkers];
  u64             last_pa         [MaxWalkers];
  pte_t           last_rdata      [MaxWalkers];
  ptw_req_t       held;
  bit             held_valid;
  logic           ready;
  int unsigned    max_inflight;
  // Statistics
  int unsigned    n_read;
  int unsigned    n_cas;
  int unsigned    n_cas_fail;
  int unsigned    n_err;
  int unsigned    n_a_set;
  int unsigned    n_d_set;
  int unsigned    n_race;
  int unsigned    n_ooo;
  int unsigned    n_owner_unknown;

  function new(mmu_tb_rng r, mmu_tb_mem m, mmu_tb_model md, int unsigned walkers);
    rng         = r;
    mem         = m;
    model       = md;
    num_walkers = walkers;
    ready_pct   = 70;
    max_lat     = 12;
    race_pct    = 15;
    reset();
  endfunction

  function void reset();
    pend.delete();
    foreach (outstanding[i]) begin
      outstanding[i] = 1'b0;
      have_read[i]   = 1'b0;
    end
    held_valid = 1'b0;
    ready      = 1'b0;
  endfunction

  function bit busy();
    return pend.size() != 0;
  endfunction

  // A compare-and-set is waiting for its response (the control sequencer aims SFENCE.VMA at it).
  function bit cas_pending();
    foreach (pend[k]) if (pend[k].op == PtwCas) return 1'b1;
    return 1'b0;
  endfunction

  // Negedge: ready for this cycle and at most one due response.
  function ptw_rsp_t drive(longint cycle);
    ptw_rsp_t rsp = '0;
    int       pick = -1;
    int       n_due = 0;
    ready = rng.chance(ready_pct, 100);
    foreach (pend[k]) begin
      if (pend[k].due <= cycle) begin
        n_due++;
        if (pick < 0 || rng.chance(1, 2)) pick = k;
      end
    end
    if (pick < 0) return rsp;
    if (pick != 0) n_ooo++;
    begin
      pend_t p = pend[pick];
      pend.delete(pick);
      rsp.valid = 1'b1;
      rsp.id    = p.id;
      outstanding[p.id] = 1'b0;
      if (mem.is_poisoned(p.pa)) begin
        rsp.err    = 1'b1;
        rsp.rdata  = pte_t'(rng.next());
        rsp.cas_ok = 1'b0;
        have_read[p.id] = 1'b0;
        n_err++;
      end else if (p.op == PtwRead) begin
        rsp.rdata = mem.read(p.pa);
        have_read[p.id]  = 1'b1;
        last_pa[p.id]    = p.pa;
        last_rdata[p.id] = rsp.rdata;
      end else begin
        bit ok;
        // A PTE change between the read and the compare-and-set: by chance, and on the eighth
        // compare-and-set of a run that has had none yet, so that every run that reaches eight
        // compares a failed one (the random draw comes first: the stream of draws is the same).
        if (rng.chance(race_pct, 100) || (n_race == 0 && n_cas >= 8)) begin
          pte_t v = mem.read(p.pa);
          v[9:8] = v[9:8] + 2'd1;
          mem.write(p.pa, v);
          n_race++;
        end
        rsp.rdata = mem.cas(p.pa, p.cmp, p.swap, ok);
        rsp.cas_ok = ok;
        have_read[p.id] = 1'b0;
        if (!ok) n_cas_fail++;
        if (ok && !p.cmp[PteA]) n_a_set++;
        if (ok && !p.cmp[PteD] && p.swap[PteD]) n_d_set++;
      end
    end
    return rsp;
  endfunction

  // The accepted walk whose leaf a compare-and-set updates, checked against the reference walk.
  function void check_owner(longint cycle, ptw_req_t req, mmu_ctrl_t c, bit flux_recent);
    bit d_set = !req.cmp_data[PteD] && req.swap_data[PteD];
    bit found = 1'b0;
    for (int s = 0; s < 2 && !found; s++) begin
      for (int k = 0; k < MaxTlbSlots && !found; k++) begin
        walk_req_t r = mons[s].out[k];
        xlat_t     m;
        if (!r.valid || !r.adue) continue;
        m = model.walk(r.vpn, r.root_ppn, r.access, r.priv, r.sum, r.mxr, 1'b1, c.pmp, r.nonspec);
        if (m.fault || m.leaf_addr != u64'(req.pa)) continue;
        if (d_set && !(r.access == AccStore && r.nonspec)) continue;
        found = 1'b1;
      end
    end
    if (found) return;
    if (flux_recent) begin
      n_owner_unknown++;
      return;
    end
    tb_fail($sformatf(
            "cyc %0d walker %0d compare-and-set at %h (%h -> %h): no accepted walk %s",
            cycle,
            req.id,
            req.pa,
            req.cmp_data,
            req.swap_data,
            d_set ? "is a store at the ROB head whose leaf it is" :
                "has this PTE as a leaf that grants its access (aligned)"
            ));
  endfunction

  // Negedge + 1: the request as it stands at the coming clock edge.
  function void sample (longint cycle, ptw_req_t req, mmu_ctrl_t c, bit flux_recent);
    if (held_valid) begin
      if (!req.valid || req.op != held.op || req.id != held.id || req.pa != held.pa ||
          (req.op == PtwCas && (req.cmp_data != held.cmp_data ||
                                req.swap_data != held.swap_data))) begin
        tb_fail($sformatf("cyc %0d walker port: request dropped or changed before ready", cycle));
      end
    end
    held_valid = req.valid && !ready;
    held       = req;
    if (!(req.valid && ready)) return;
    if (trace_ptw) begin
      $display("trace cyc %0d walker %0d %s pa %h cmp %h swap %h", cycle, req.id, req.op.name(),
               req.pa, req.cmp_data, req.swap_data);
    end
    if (int'(req.id) >= int'(num_walkers)) begin
      tb_fail($sformatf("cyc %0d walker port: id %0d", cycle, req.id));
    end
    if (outstanding[req.id]) begin
      tb_fail($sformatf("cyc %0d walker %0d: second request outstanding", cycle, req.id));
    end
    if (req.pa[2:0] != 0) tb_fail($sformatf("cyc %0d walker port: pa %h unaligned", cycle, req.pa));
    if (req.op == PtwRead) begin
      if (!mem.is_main(u64'(req.pa))) begin
        tb_fail($sformatf(
                "cyc %0d walker %0d: PTE read at %h outside main memory", cycle, req.id, req.pa));
      end
      if (!mmu_tb_pmp::allows(c.pmp, u64'(req.pa), 8, AccLoad, PrivS)) begin
        tb_fail($sformatf("cyc %0d walker %0d: PTE read at %h denied by PMP", cycle, req.id, req.pa
                ));
      end
      n_read++;
      n_ptw_reads++;
    end else begin
      pte_t diff = req.cmp_data ^ req.swap_data;
      pte_t ad = '0;
      ad[PteA] = 1'b1;
      ad[PteD] = 1'b1;
      n_cas++;
      if (!have_read[req.id] || last_pa[req.id] != u64'(req.pa) ||
          last_rdata[req.id] != req.cmp_data) begin
        tb_fail($sformatf(
                "cyc %0d walker %0d: compare-and-set at %h cmp %h without its read (last %h %h)",
                cycle,
                req.id,
                req.pa,
                req.cmp_data,
                last_pa[req.id],
                last_rdata[req.id]
                ));
      end
      if ((diff & ~ad) != 0 || (diff & req.cmp_data) != 0 || diff == 0 ||
          !req.swap_data[PteA]) begin
        tb_fail($sformatf(
                "cyc %0d walker %0d: compare-and-set %h -> %h is not setting A/D",
                cycle,
                req.id,
                req.cmp_data,
                req.swap_data
                ));
      end
      if (!req.cmp_data[PteV] || !(req.cmp_data[PteR] || req.cmp_data[PteX]) ||
          (req.cmp_data[PteW] && !req.cmp_data[PteR]) || req.cmp_data[63:54] != 0) begin
        tb_fail($sformatf(
                "cyc %0d walker %0d: compare-and-set of %h, not a valid leaf",
                cycle,
                req.id,
                req.cmp_data
                ));
      end
      if (!c.adue) begin
        tb_fail($sformatf("cyc %0d walker %0d: A/D update with hardware update off", cycle, req.id
                ));
      end
      check_owner(cycle, req, c, flux_recent);
    end
    outstanding[req.id] = 1'b1;
    pend.push_back('{req.op, req.id, u64'(req.pa), req.cmp_data, req.swap_data,
                   cycle + 1 + longint'(rng.below(max_lat + 1))});
    if (pend.size() > max_inflight) max_inflight = pend.size();
  endfunction
endclass
