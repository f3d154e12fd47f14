// elm_tb_sb_selftest: self-test of the commit and memory scoreboards on a Spike reference trace
// (+elf=, +ref=). The reference is played back as if the trace port reported it:
//   1. unchanged, the commit scoreboard must compare every entry without a mismatch, and the
//      memory scoreboard must predict every load value Spike logged from the ELF image and the
//      stores before it;
//   2. with one entry altered (+alter=N, default an entry with a destination register a quarter
//      into the trace: its value is flipped in bit 0), the commit scoreboard must report a
//      mismatch at exactly
//      that entry, and the memory scoreboard must report one if the entry is a load.
// Prints PASS when both hold.
module elm_tb_sb_selftest;
  import elm_tb_pkg::*;

  initial begin
    string elf;
    string ref_path;
    automatic int unsigned alter = 0;
    automatic int bad = 0;
    automatic int n;
    elm_tb_mem image;
    elm_commit_sb sb_ok;
    elm_commit_sb sb_bad;
    elm_mem_sb msb_ok;
    elm_mem_sb msb_bad;
    automatic int bad_at = -1;
    if (!$value$plusargs("elf=%s", elf) || !$value$plusargs("ref=%s", ref_path)) begin
      $display("FAIL: +elf= and +ref= required");
      $finish;
    end
    image = new();
    if (image.load_elf(elf) != 0) begin
      $display("FAIL: cannot load %s", elf);
      $finish;
    end
    sb_ok  = new();
    sb_bad = new();
    sb_ok.add_skip(elm_elf_symbol("htif_wait_begin"), elm_elf_symbol("htif_wait_end"));
    sb_ok.add_skip(elm_elf_symbol("mark_begin"), elm_elf_symbol("mark_end"));
    sb_bad.add_skip(elm_elf_symbol("htif_wait_begin"), elm_elf_symbol("htif_wait_end"));
    sb_bad.add_skip(elm_elf_symbol("mark_begin"), elm_elf_symbol("mark_end"));
    n = sb_ok.load_ref(ref_path);
    if (n <= 10 || sb_bad.load_ref(ref_path) != n) begin
      $display("FAIL: reference trace %s unusable (%0d entries)", ref_path, n);
      $finish;
    end
    msb_ok  = new(image);
    msb_bad = new(image);
    if (!$value$plusargs("alter=%d", alter)) begin
      // An entry with a destination register in the first half (the reference ends with
      // Spike spinning after the exit).
      alter = n / 4;
      while (alter > 0 && (sb_ok.ref_q[alter].trap || sb_ok.ref_q[alter].rd_kind == 0
                           || sb_ok.ref_q[alter].rd == 0)) begin
        alter--;
      end
    end
    // Pass 1: unchanged.
    foreach (sb_ok.ref_q[i]) begin
      automatic elm_retire_t r = sb_ok.ref_q[i];
      if (sb_ok.check(r)) break;
      void'(msb_ok.check(r));
    end
    if (sb_ok.errors != 0 || sb_ok.compared != n) begin
      $display("unchanged trace: %0d mismatches, %0d of %0d compared", sb_ok.errors,
               sb_ok.compared, n);
      bad++;
    end
    if (msb_ok.errors != 0 || msb_ok.loads_checked == 0) begin
      $display("unchanged trace: memory scoreboard %0d errors, %0d loads checked", msb_ok.errors,
               msb_ok.loads_checked);
      bad++;
    end
    // Pass 2: entry alter changed.
    foreach (sb_bad.ref_q[i]) begin
      automatic elm_retire_t r = sb_bad.ref_q[i];
      if (i == alter) r.rd_val[0] = ~r.rd_val[0];
      void'(msb_bad.check(r));
      if (sb_bad.check(r)) begin
        bad_at = i;
        break;
      end
    end
    if (bad_at != int'(alter)) begin
      $display("altered entry %0d: mismatch reported at %0d", alter, bad_at);
      bad++;
    end
    if (sb_bad.ref_q[alter].mem_kind[0] && msb_bad.errors == 0) begin
      $display("altered load %0d: memory scoreboard did not report it", alter);
      bad++;
    end
    $display("%0d entries, %0d loads checked, altered entry %0d (%s)", n, msb_ok.loads_checked,
             alter, elm_retire_str(sb_ok.ref_q[alter]));
    if (bad == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end
endmodule : elm_tb_sb_selftest
