// dc_test_tag_drop_drain.svh: D-cache unit test +test=tag_drop_drain.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=tag_drop_drain (Application: two pipes): a tag-parity drop of a way in one pipe's tag
// copy in the cycle the other pipe drains a store into that way through its good copy
// (doc/units/dcache.rst, "Protection and containment": a tag-parity error drops the failed
// ways, valid and dirty bits are shared by every copy, and a failed way that held dirty data
// is an uncorrected event; "Responses": DcHit to a write means it is performed). No stimulus
// makes a fault in one copy only (the injection hook writes every copy), so the test flips
// the stored tag bit of x's way in pipe 0's copy through hierarchy (flip(), the RAM model's
// flip_bit). Each trial uses a clean line x of its own set:
// * same cycle (the defect case): a load of x's set on pipe 0 (which finds the parity error
//   and drops the way) and a store drain into x on pipe 1 in one AG cycle. A drain answered
//   DcHit is performed in the reference images, one answered otherwise is drained again
//   through the LSU model; the load of x that follows must return the store's value
//   (scoreboard, against the drained image), and memory after an eviction sweep must equal
//   the reference. A store answered DcHit into a way dropped in that cycle is lost.
// * DC3 cycle: the drain one cycle before the load, so its DC3 write falls in the cycle of
//   the drop: the way then holds the store's data, and the drop must either keep the store
//   or report the loss as an uncorrectable event (the line is then left out of the checks).
// The case: every trial's load answers DcConflict (or DcHit with ecc_err) with one tag event.
// ---------------------------------------------------------------------------------------------
task automatic test_tag_drop_drain();
  localparam int unsigned Trials = 6;
  dc_tb_op op;
  int unsigned n_same, n_dc3;
  if (NumPipes < 2) $fatal(1, "+test=tag_drop_drain needs two pipes");
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  n_same = 0;
  n_dc3 = 0;
  for (int unsigned t = 0; t < 2 * Trials; t++) begin
    u64 x, v;
    int way, id_l, id_s, set;
    int unsigned tb, n_tag, n_unc;
    raw_out_t ol, os;
    bit dc3_case;
    dc3_case = (t >= Trials);
    set = 40 + int'(t);
    x = DirBase + 64'h90000 + 64'(t) * 4096 + 64'(set) * 64;
    v = 64'hd7a0_0000_0000_0000 | 64'(t);
    run_op(TbLoad, x, 3, 0, op);
    way_of(x, way);
    if (way < 0) sb.fail($sformatf("line %h not found in the tags", x));
    tb = rng.below(TagBits);
    flip(1'b1, set, 0, NumWays'(1) << way, tb, NumPipes'(1));
    clear_events();
    raw_start();
    if (dc3_case) begin
      id_s = raw_send(1, DcOpStore, x + 16, '1, v);
      step();
      id_l = raw_send(0, DcOpLoad, x + 8, '1, 0);
    end else begin
      id_l = raw_send(0, DcOpLoad, x + 8, '1, 0);
      id_s = raw_send(1, DcOpStore, x + 16, '1, v);
    end
    raw_wait(id_s, os);
    raw_wait(id_l, ol);
    raw_stop();
    step(4);
    n_tag = 0;
    n_unc = 0;
    foreach (sb.err_log[i]) begin
      if (sb.err_log[i].src == elm_safety_pkg::SrcDcTag) begin
        n_tag++;
        if (sb.err_log[i].err.uncorrectable) n_unc++;
      end
    end
    $display(
        "[%0d] tag parity drop in pipe 0's copy of way %0d, set %0d, %s: load %s (ecc_err %b), drain %s (cycle %0d / %0d), %0d tag events (%0d uncorrectable)",
        now, way, set, dc3_case ? "drain one cycle earlier (in DC3)" : "drain in the same cycle",
        ol.rsp.status.name(), ol.rsp.ecc_err, os.rsp.status.name(), ol.cycle, os.cycle, n_tag,
        n_unc);
    // the load replays (DcConflict); in the DC3 case a drop that counts the way as dirty may
    // instead answer the load with ecc_err (a dirty way lost and no other hit)
    if (!(ol.rsp.status == DcConflict ||
            (dc3_case && ol.rsp.status == DcHit && ol.rsp.ecc_err)) || n_tag != 1) begin
      sb.fail($sformatf(
              "case not reached: the load through the failed copy answered %s with %0d tag events",
              ol.rsp.status.name(),
              n_tag
              ));
    end
    if (dc3_case) begin
      if (os.rsp.status == DcHit) begin
        // the store was answered DcHit and written in the cycle of the drop
        n_dc3++;
        raw_store_done(x + 16, '1, v);
        if (n_unc != 0) begin
          // the loss is reported: the line's data is left out of the checks
          sb.lost[x>>6] = 1'b1;
        end else begin
          // no uncorrectable event: the store must still be there
          $display("[%0d] no uncorrectable event: the store into %h must read back", now, x + 16);
          run_op(TbLoad, x + 16, 3, 0, op);
        end
      end else begin
        run_op(TbStore, x + 16, 3, v, op);
      end
    end else begin
      n_same++;
      if (os.rsp.status == DcHit) begin
        raw_store_done(x + 16, '1, v);
      end else begin
        // not performed: the store drains again (misses, refetches the line, writes)
        run_op(TbStore, x + 16, 3, v, op);
      end
      // the store's value must be read back (the drained image)
      run_op(TbLoad, x + 16, 3, 0, op);
    end
    wait_idle("after the tag parity trial");
  end
  $display(
      "[%0d] tag parity drops beside a store drain: %0d in the same cycle, %0d in the DC3 cycle",
      now, n_same, n_dc3);
  if (n_same != Trials || n_dc3 == 0) sb.fail("case not reached: not every trial met its drain");
  sweep(touched_sets());
  sb.final_compare(axi_mem);
endtask

