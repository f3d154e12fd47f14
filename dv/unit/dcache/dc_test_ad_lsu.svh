// dc_test_ad_lsu.svh: D-cache unit test +test=ad_lsu.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=ad_lsu: LSU lookups of the PTE doubleword in every cycle of walker A/D compare-and-set
// traffic (doc/units/dcache.rst, "Walker port": no LSU lookup of the locked doubleword is
// performed while the lock is held; a walker lookup takes the last pipe's AG slot and that
// slot's LSU lookup answers DcConflict). The walker-port agent (dc_tb_ptw) does compare-and-set
// writes of one PTE doubleword, each with the value it holds when queued, and a read of another
// doubleword of the PTE's line beside each; in every cycle while the agent is busy a raw lookup
// goes on every pipe, in turn: a store to the PTE doubleword (even rounds; a load in odd
// rounds), a load of it, a store to the doubleword at the same page offset in another page
// (line present), a load of a doubleword of the PTE line that nothing writes. A raw store
// answered DcHit is performed in the reference images, one answered otherwise is not; a raw
// load answered DcHit returns the drained image (PTE doubleword: odd rounds, with no raw store
// to it); the agent checks every walker answer against the reference model; the PTE read back
// and memory after a clean sweep equal the reference. Cases: lookups of the PTE doubleword
// and of the other page's doubleword answered DcConflict, raw stores of the PTE doubleword
// performed, compare-and-sets that succeed and that fail.
// ---------------------------------------------------------------------------------------------
typedef struct {
  bit          is_store;
  bit          check;     // a load whose value is compared with the drained image
  u64          addr;
  u64          data;
  int unsigned kind;
} ad_lsu_op_t;

task automatic test_ad_lsu();
  localparam int unsigned Iter = 16;
  dc_tb_op op;
  u64 pte, pte_rd, pte_quiet, far;
  ad_lsu_op_t sent[int];
  int unsigned nd;
  int unsigned n_conf[4];  // DcConflict answers per kind
  int unsigned n_hit[4];  // DcHit answers per kind
  int unsigned n_other;
  int unsigned n_pte_stored;  // raw stores of the PTE doubleword performed
  pte = DirBase + 64'he0000 + 64'(12) * 64 + 24;
  pte_rd = pte + 16;  // read by the walker beside each compare-and-set
  pte_quiet = pte - 16;  // loaded by the raw traffic, written by nothing
  far = pte + 64'h1000;  // the PTE's page offset in the next page
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  run_op(TbLoad, pte, 3, 0, op);
  run_op(TbStore, far, 3, 64'h0000_0000_3000_0c01, op);
  wait_idle("before the compare-and-set traffic");
  raw_start();
  nd = 0;
  n_other = 0;
  n_pte_stored = 0;
  foreach (n_conf[k]) begin
    n_conf[k] = 0;
    n_hit[k]  = 0;
  end
  for (int unsigned i = 0; i < Iter; i++) begin
    u64 cur;
    cur = rf.drained.get(pte);
    pw.read(pte_rd);
    pw.cas(pte, cur, (cur ^ 64'(i + 1) << 10) | 64'hc0);  // new PPN bits, A and D set
    while (!pw.idle() || raw_done.size() != 0 || raw_busy()) begin
      if (!pw.idle()) begin
        for (int p = 0; p < int'(NumPipes); p++) begin
          ad_lsu_op_t o;
          int id;
          o.kind  = (nd + 2 * p) % 4;
          o.check = 1'b0;
          o.data  = 64'h5a00_0000_0000_0000 | 64'(nd);
          unique case (o.kind)
            0: begin
              o.addr = pte;
              o.is_store = (i % 2 == 0);
            end
            1: begin
              o.addr = pte;
              o.is_store = 1'b0;
              o.check = (i % 2 == 1);
            end
            2: begin
              o.addr = far;
              o.is_store = 1'b1;
            end
            default: begin
              o.addr = pte_quiet;
              o.is_store = 1'b0;
              o.check = 1'b1;
            end
          endcase
          if (o.kind == 0 && !o.is_store) o.check = 1'b1;
          id = raw_send(p, o.is_store ? DcOpStore : DcOpLoad, o.addr, '1, o.data);
          sent[id] = o;
        end
        nd++;
      end
      step();
      while (raw_done.size() != 0) begin
        raw_out_t   r;
        ad_lsu_op_t o;
        r = raw_done.pop_front();
        o = sent[r.id];
        sent.delete(r.id);
        if (r.rsp.status == DcHit) begin
          n_hit[o.kind]++;
          if (o.is_store) begin
            raw_store_done(o.addr, '1, o.data);
            if (o.addr == pte) n_pte_stored++;
          end else if (o.check && r.rsp.data != rf.drained.get(o.addr)) begin
            sb.fail($sformatf(
                    "raw load of %h (pipe %0d) returned %h, the cache holds %h",
                    o.addr,
                    r.pipe,
                    r.rsp.data,
                    rf.drained.get(
                        o.addr
                    )
                    ));
          end
        end else if (r.rsp.status == DcConflict) begin
          n_conf[o.kind]++;
        end else begin
          n_other++;
        end
      end
    end
  end
  raw_stop();
  pw.report("compare-and-set beside LSU lookups of the PTE");
  $display(
      "[%0d] raw lookups %0d cycles: PTE store/load %0d hit %0d conflict (%0d stores performed), PTE load %0d hit %0d conflict, other page %0d hit %0d conflict, quiet %0d hit %0d conflict, %0d other",
      now, nd, n_hit[0], n_conf[0], n_pte_stored, n_hit[1], n_conf[1], n_hit[2], n_conf[2],
      n_hit[3], n_conf[3], n_other);
  if (n_conf[0] + n_conf[1] == 0 || n_conf[2] == 0 || n_pte_stored == 0 || pw.n_cas_ok == 0 ||
      pw.n_cas_fail == 0) begin
    sb.fail(
        "case not reached: PTE and other-page lookups refused, PTE stores performed, both compare outcomes");
  end
  pw.read(pte);
  wait_idle("read-back of the PTE");
  do_clean("after the compare-and-set traffic");
endtask
