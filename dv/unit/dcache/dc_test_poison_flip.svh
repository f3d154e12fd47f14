// dc_test_poison_flip.svh: D-cache unit test +test=poison_flip.
// Included inside tb_elm_dcache_env, whose signals, models and helper tasks it uses.
//
// +test=poison_flip: a poisoned word given one more bit flip (doc/units/dcache.rst,
// "Protection and containment": a partial write into a double-bit word in dirty data keeps it
// poisoned, and it reads as a double-bit error; a corrected word is scrubbed). A poisoned word
// is data the core no longer has: one more upset must not turn it into a word that SECDED
// "corrects" and returns as good. Per stored bit position b (all 72, each in a word of its
// own): a dirty word given a double-bit error, a load that sees it (ecc_err), a partial store
// that keeps it poisoned, a load that still sees it, then one more flip at b: the next two
// loads must still take ecc_err (the scoreboard fails a load of the word answered without
// it), with uncorrectable events of the word only: no corrected event, so no scrub wrote the
// word back as good (the second load would then read it without error). The test does not
// check which code marks a poisoned word, only how it reads.
// ---------------------------------------------------------------------------------------------

task automatic test_poison_flip();
  dc_tb_op op;
  logic [NumWays-1:0] d_way;
  int wd;
  int unsigned n_flipped, n_unc;
  sb.err_random = 1'b0;
  lsu.kill_pml = 0;
  n_flipped = 0;
  n_unc = 0;
  for (int unsigned b3 = 0; b3 < CodeWidth; b3++) begin
    u64 d;
    int unsigned set, bank, r1, r2, eh0, unc0;
    set = 16 + b3 / LineWords;
    bank = b3 % LineWords;
    d = DirBase + 64'h7c000 + 64'(b3 % 4) * 4096 + 64'(set) * 64 + 64'(bank) * 8;
    run_op(TbLoad, d, 3, 0, op);
    run_op(TbStore, d, 2, 64'h0f1e_2d3c, op);
    // the flips go into d's way only: the same bank of the set's other ways holds other
    // positions' words, which must stay intact
    way_of(d, wd);
    if (wd < 0) sb.fail($sformatf("line of %h not found in the tags", d));
    d_way = NumWays'(1) << wd;
    // two data or check bits other than b3
    r1 = (b3 + 1 + rng.below(CodeWidth - 1)) % CodeWidth;
    do r2 = rng.below(CodeWidth); while (r2 == r1 || r2 == b3);
    flip(1'b0, set, bank, d_way, r1);
    flip(1'b0, set, bank, d_way, r2);
    sb.ecc_double_on = 1'b1;
    sb.ecc_double_dw = d >> 3;
    eh0 = sb.ecc_err_hits;
    run_op(TbLoad, d, 3, 0, op);
    // the partial store keeps the word poisoned
    run_op(TbStore, d + 4, 2, 64'h4b5a_6978, op);
    clear_events();
    run_op(TbLoad, d, 3, 0, op);
    check_events("poisoned word", 1, 1'b1, d >> 3, 1'b1, 8'h00, 1'b0);
    if (sb.ecc_err_hits != eh0 + 2) begin
      sb.fail($sformatf(
              "poisoned word %h (flips %0d, %0d): %0d ecc_err loads of 2 before the third flip",
              d,
              r1,
              r2,
              sb.ecc_err_hits - eh0
              ));
    end
    // one more flip into the poisoned word
    clear_events();
    flip(1'b0, set, bank, d_way, b3);
    n_flipped++;
    $display("[%0d] poisoned word %h (flips %0d, %0d, partial store): one more flip at bit %0d",
             now, d, r1, r2, b3);
    run_op(TbLoad, d, 3, 0, op);
    run_op(TbLoad, d, 3, 0, op);
    unc0 = 0;
    foreach (sb.err_log[i]) begin
      if (sb.err_log[i].err.uncorrectable && (u64'(sb.err_log[i].err.addr) >> 3) == (d >> 3))
        unc0++;
      else
        sb.fail($sformatf(
                "poisoned word %h with one more flip at bit %0d: err_o event %p is not an uncorrectable event of the word",
                d,
                b3,
                sb.err_log[i]
                ));
    end
    if (sb.ecc_err_hits != eh0 + 4 || unc0 < 2) begin
      sb.fail($sformatf(
              "poisoned word %h with one more flip at bit %0d: %0d of 2 loads took ecc_err, %0d uncorrectable events",
              d,
              b3,
              sb.ecc_err_hits - eh0 - 2,
              unc0
              ));
    end
    n_unc++;
    // a store of the whole doubleword writes good data again
    run_op(TbStore, d, 3, 64'h600d_0000_0000_0000 | 64'(b3), op);
    sb.ecc_double_on = 1'b0;
    clear_events();
    run_op(TbLoad, d, 3, 0, op);
    if (sb.err_log.size() != 0) sb.fail($sformatf("event after a full store rewrote %h", d));
  end
  $display("[%0d] poisoned words given one more flip: %0d, read as uncorrectable: %0d", now,
           n_flipped, n_unc);
  if (n_flipped != CodeWidth) sb.fail("not every bit position was given a third flip");
  sweep(touched_sets());
  sb.final_compare(axi_mem);
endtask

