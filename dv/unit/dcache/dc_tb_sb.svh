// dc_tb_sb: scoreboard. Checks every load value returned on a hit against the drained image of
// its AG cycle (the cache's own content) and, merged with the bytes forwarded from older stores,
// against the architectural image; every write-back line against the drained image; MSHR
// merging (a miss on a line whose refill is outstanding waits on that refill's MSHR); poison
// and ECC flags; err_o events against the injected faults; bus_err_irq_o against the error
// responses given to write-backs (device store errors come back on the device response); and
// the final AXI memory against the architectural image.
class dc_tb_sb;
  dc_tb_ref rf;
  dc_tb_axi_slave refill;  // for the merge check (AR ID is the MSHR index)
  dc_tb_axi_slave wb;  // for the write-back buffer hit count

  // err_o checking: in random mode every event must match an injected single-bit flip
  bit err_random;
  logic [7:0] flip_syn[int unsigned][$];  // addr[11:3] -> syndromes of flips there
  elm_safety_pkg::err_event_t err_log[$];
  u64 err_cycle[$];
  u64 ecc_double_dw;  // doubleword expected to have a double-bit error
  bit ecc_double_on;
  bit lost[u64];  // lines whose data the test destroys on purpose
  // Lines with several write-backs in flight (a directed test): their versions, oldest first,
  // which the write-backs must carry in order, and the count seen.
  typedef u64 line_words_t[8];
  line_words_t wb_versions[u64][$];
  int unsigned wb_versions_seen[u64];
  // Snoops: the cycle of the last invalidation notice of a line, the refill AR accepted last
  // for a line, and the previous version of lines that the L2 model rewrites (read-only lines
  // invalidated by Invalidate snoops: the program never stores to them)
  u64 inv_time[u64];
  u64 last_ar[u64];
  bit ro_line[u64];
  u64 ro_prev[u64];  // doubleword -> value before the last rewrite
  u64 ro_bump[u64];  // line -> cycle of the last rewrite
  int unsigned ro_checked, ro_old_seen, stale_checked;

  // Counters
  int unsigned loads_checked, poisoned_hits, ecc_err_hits, misses, merges, nomshr, conflicts;
  int unsigned drains, drain_misses, drain_bypass, writebacks, wb_err, wbb_hits, dev_ops;
  int unsigned drain_low;  // drains started on a lower pipe's port
  int unsigned err_events, irq_expected, irq_seen, kills, bank_pairs, dev_wr_err;
  int unsigned lr_hits, sc_ok, sc_failed, cleans;
  int unsigned sc_evicted;  // SCs failing after a possible eviction of the reserved line
  int unsigned ecc_clean_refetch, ecc_dirty_hits, lost_ecc_hits, wbb_uncontained;
  u64 now;

  // +poison_rule=1: the rule of doc/units/dcache.rst, "Writes into a poisoned line" (a drain
  // that hits a poisoned line is not performed and pulses bus_err_irq_o; an SC there fails).
  bit poison_rule;
  int unsigned poison_drains;  // drains answered DcHit with poisoned (not performed)
  int unsigned rd_err_wbs;  // write-backs of lines whose refill failed

  function new(dc_tb_ref rf);
    this.rf = rf;
    err_random = 1'b1;
  endfunction

  function void fail(string msg);
    $display("[%0d] dcache scoreboard: MISMATCH: %s", now, msg);
    $fatal(1, "dcache scoreboard: %s", msg);
  endfunction

  function void check_load_hit(dc_tb_op op, dc_rsp_t rsp);
    u64 fm;
    u64 bm;
    u64 merged;
    if (is_poison_line(op.addr)) begin
      if (!rsp.poisoned) begin
        fail($sformatf("hit on a line refilled with a bus error has poisoned = 0: %s", op.describe()
             ));
      end
      poisoned_hits++;
      return;
    end
    if (rsp.poisoned)
      fail($sformatf("poisoned = 1 on a line refilled without error: %s", op.describe()));
    if (rsp.ecc_err && lost.exists(op.addr >> 6)) begin
      // a dirty line lost through a tag-parity error: the load takes the exception
      lost_ecc_hits++;
      return;
    end
    if (rsp.ecc_err) begin
      if (!(ecc_double_on && ecc_double_dw == (op.addr >> 3))) begin
        fail($sformatf("ecc_err = 1 on a word with no double-bit fault: %s", op.describe()));
      end
      ecc_err_hits++;
      return;
    end
    if (ecc_double_on && ecc_double_dw == (op.addr >> 3)) begin
      fail($sformatf("double-bit error not flagged by ecc_err: %s", op.describe()));
    end
    if (lost.exists(op.addr >> 6)) return;
    // After a snoop invalidated the line, a hit needs a refill accepted after the notice.
    if (inv_time.exists(op.addr >> 6) && op.ag_cycle > inv_time[op.addr>>6]) begin
      stale_checked++;
      if (!last_ar.exists(op.addr >> 6) || last_ar[op.addr>>6] <= inv_time[op.addr>>6]) begin
        fail($sformatf(
             "load hit on line %h invalidated by a snoop in cycle %0d, not refilled since: %s",
             op.addr >> 6 << 6,
             inv_time[op.addr>>6],
             op.describe()
             ));
      end
    end
    if (ro_line.exists(op.addr >> 6)) begin
      // A line the L2 rewrote: the new value, or the old one for a lookup that read it before
      // the invalidation notice.
      ro_checked++;
      if (rsp.data == op.dsnap) return;
      if (ro_prev.exists(
              op.addr >> 3
          ) && rsp.data == ro_prev[op.addr>>3] && (!inv_time.exists(
              op.addr >> 6
          ) || inv_time[op.addr>>6] < ro_bump[op.addr>>6] ||
              op.ag_cycle <= inv_time[op.addr>>6])) begin
        ro_old_seen++;
        return;
      end
      fail($sformatf(
           "L2-rewritten line: load %h, current %h, previous %h (AG %0d, notice %0d): %s",
           rsp.data,
           op.dsnap,
           ro_prev.exists(
               op.addr >> 3
           ) ? ro_prev[op.addr>>3] : 64'd0,
           op.ag_cycle,
           inv_time.exists(
               op.addr >> 6
           ) ? inv_time[op.addr>>6] : 64'd0,
           op.describe()
           ));
    end
    loads_checked++;
    if (rsp.data != op.dsnap) begin
      fail($sformatf(
           "load data %h, drained image %h (AG cycle %0d): %s",
           rsp.data,
           op.dsnap,
           op.ag_cycle,
           op.describe()
           ));
    end
    fm = 0;
    bm = 0;
    for (int b = 0; b < 8; b++) begin
      if (op.fwd_mask[b]) fm[8*b+:8] = 8'hff;
      if (op.be[b]) bm[8*b+:8] = 8'hff;
    end
    merged = (op.fwd_data & fm) | (rsp.data & ~fm);
    if (((merged ^ op.exp_data) & bm) != 0) begin
      fail($sformatf(
           "load value %h (forwarded %b), architectural %h: %s",
           merged & bm,
           op.fwd_mask,
           op.exp_data & bm,
           op.describe()
           ));
    end
  endfunction

  // A DcMiss for op on MSHR m: a refill of the same line outstanding since before the DC1
  // cycle must be the one waited on (merge, no second request).
  function void on_miss(dc_tb_op op, int m);
    int id;
    misses++;
    if (wb.write_pending(op.addr)) wbb_hits++;
    id = refill.line_id(op.addr, now);
    if (id >= 0) begin
      if (id != m) begin
        fail($sformatf(
             "miss on line %h waits on MSHR %0d, but MSHR %0d has been refilling it",
             op.addr >> 6 << 6,
             m,
             id
             ));
      end
      merges++;
    end
  endfunction

  // DcNoMshr: a line whose refill is outstanding must be merged instead.
  function void on_nomshr(dc_tb_op op);
    int id;
    nomshr++;
    id = refill.line_id(op.addr, now);
    if (id >= 0) begin
      fail($sformatf(
           "DcNoMshr for line %h while MSHR %0d is refilling it (merge expected): %s",
           op.addr >> 6 << 6,
           id,
           op.describe()
           ));
    end
  endfunction

  function void check_writeback(u64 line_addr, u64 data[8]);
    writebacks++;
    if (is_rd_err_line(line_addr) && poison_rule) begin
      // doc/units/dcache.rst, "Writes into a poisoned line": no write makes it dirty
      fail($sformatf(
           "write-back of line %h, whose refill failed (%h %h ...)", line_addr, data[0], data[1]));
    end
    if (is_rd_err_line(line_addr)) rd_err_wbs++;
    if (is_poison_line(line_addr) || lost.exists(line_addr >> 6)) return;
    if (wb_versions.exists(line_addr >> 6) && wb_versions[line_addr>>6].size() != 0) begin
      // the test made several write-backs of the line: they carry its versions in order
      u64 v[8];
      int unsigned n;
      v = wb_versions[line_addr>>6][0];
      wb_versions[line_addr>>6].delete(0);
      if (!wb_versions_seen.exists(line_addr >> 6)) wb_versions_seen[line_addr>>6] = 0;
      wb_versions_seen[line_addr>>6]++;
      n = wb_versions_seen[line_addr>>6];
      for (int i = 0; i < 8; i++) begin
        if (data[i] != v[i]) begin
          fail($sformatf(
               "write-back %0d of line %h word %0d: %h, version %0d of the line is %h (write-backs of one line out of order)",
               n,
               line_addr,
               i,
               data[i],
               n,
               v[i]
               ));
        end
      end
      return;
    end
    for (int i = 0; i < 8; i++) begin
      if (data[i] != rf.drained.get(line_addr + 64'(8 * i))) begin
        fail($sformatf(
             "write-back of line %h word %0d: %h, drained image %h",
             line_addr,
             i,
             data[i],
             rf.drained.get(
                 line_addr + 64'(8 * i)
             )
             ));
      end
    end
  endfunction

  function void record_flip(int unsigned set, int unsigned bank, int unsigned bitpos);
    flip_syn[set*8+bank].push_back(hsiao_column(bitpos));
  endfunction

  function void on_err(elm_safety_pkg::err_event_t ev);
    int unsigned key;
    bit          found;
    array_err_t  e;
    e = ev.err;
    err_events++;
    err_log.push_back(ev);
    err_cycle.push_back(now);
    if (!err_random) return;
    if (e.uncorrectable)
      fail($sformatf("uncorrectable err_o event %p with single-bit faults only", e));
    key   = int'(e.addr[11:3]);
    found = 1'b0;
    if (flip_syn.exists(key)) begin
      foreach (flip_syn[key][i]) if (flip_syn[key][i] == e.syndrome) found = 1'b1;
    end
    if (!found) begin
      fail($sformatf("err_o event addr %h syndrome %h matches no injected fault", e.addr, e.syndrome
           ));
    end
  endfunction

  // Final image: every line the test stored to, in the AXI memory, equals the architectural
  // image (after the SQ drained and an eviction sweep wrote back every dirty line).
  function void final_compare(dc_tb_image mem);
    int unsigned lines;
    lines = 0;
    foreach (rf.touched[l]) begin
      u64 la;
      la = l << 6;
      if (is_poison_line(la) || is_wb_err_line(la) || lost.exists(l)) continue;
      lines++;
      for (int i = 0; i < 8; i++) begin
        u64 a;
        a = la + 64'(8 * i);
        if (rf.drained.get(a) != rf.arch.get(a)) begin
          fail($sformatf(
               "drained image %h differs from architectural %h at %h after the drain",
               rf.drained.get(
                   a
               ),
               rf.arch.get(
                   a
               ),
               a
               ));
        end
        if (mem.get(a) != rf.arch.get(a)) begin
          fail($sformatf("final AXI memory %h, reference %h at %h", mem.get(a), rf.arch.get(a), a));
        end
      end
    end
    $display("[%0d] final image: %0d lines equal the reference", now, lines);
  endfunction

  function void report(string tag);
    $display("[%0d] %s: loads checked %0d, misses %0d, merges %0d, no-MSHR %0d, conflicts %0d,",
             now, tag, loads_checked, misses, merges, nomshr, conflicts);
    $display("    drains %0d (misses %0d, same-word back-to-back %0d, %0d passes on a lower pipe),",
             drains, drain_misses, drain_bypass, drain_low);
    $display("    kills %0d, write-backs %0d", kills, writebacks);
    $display("    (error B %0d), misses on lines in the write-back path %0d, poisoned hits %0d,",
             wb_err, wbb_hits, poisoned_hits);
    $display("    device ops %0d, err_o events %0d, bus_err_irq pulses %0d of %0d expected,",
             dev_ops, err_events, irq_seen, irq_expected);
    $display("    same-bank different-set pairs in DC2 %0d, device store errors %0d,", bank_pairs,
             dev_wr_err);
    $display("    LR hits %0d, SC done %0d, SC failed %0d, clean sweeps %0d", lr_hits, sc_ok,
             sc_failed, cleans);
  endfunction
endclass
