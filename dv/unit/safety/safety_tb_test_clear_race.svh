// safety_tb_test_clear_race (+test=clear_race): a record cleared by msafeclr in the cycle an
// event that matches it is updated ("Records", clearing paragraph): the cleared record takes
// no part in that cycle's match and free search, so the event allocates anew in the lowest
// other free record with count 1, and the cleared record is free afterwards. Also the same
// with the cleared record being the only free one: the event overflows. Repeated with every
// record as the one cleared.
class safety_tb_test_clear_race extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task run();
    logic        [PAddrWidth-1:0] a      [NumRecords];
    int unsigned                  n_excl;
    int unsigned                  free;
    env.ticks(3);
    for (int unsigned r = 0; r < NumRecords; r++) begin
      env.csr_write(CsrSafeClr, 64'h7FF);
      env.ticks(2);
      // Fill all eight from port 0, distinct addresses.
      for (int unsigned i = 0; i < NumRecords; i++) begin
        a[i] = 56'h0033_0000_0000 + 56'(i) * 56'h40;
        put_event(0, 5'd2, a[i], 8'(i), SevCorrected);
        env.tick();
      end
      env.drain();
      // Free one other record (the lowest other free one is then known).
      free = (r + 3) % NumRecords;
      env.csr_write(CsrSafeClr, 64'(1) << free);
      env.ticks(2);
      n_excl = env.m.n_clear_excl;
      // Event matching record r in cycle d; clear of record r written in d + 1, applied in
      // d + 2 together with the update.
      put_event(0, 5'd2, a[r], 8'hC0 + 8'(r), SevCorrected);
      env.tick();
      env.in.csr_valid = 1'b1;
      env.in.csr_op    = CsrRw;
      env.in.csr_addr  = CsrSafeClr;
      env.in.csr_wdata = 64'(1) << r;
      env.in.csr_read  = 1'b0;
      env.in.csr_write = 1'b1;
      env.tick();
      env.drain();
      env.expect_true(env.m.n_clear_excl == n_excl + 1, "the clear did not meet the update");
      expect_record(r, '0, '0);
      expect_record(free, info_word(SevCorrected, 5'd2, 8'hC0 + 8'(r), 1), a[r]);
      // The cleared record being the only free one: the event overflows.
      env.csr_write(CsrSafeClr, 64'h100);
      put_event(0, 5'd2, 56'h0044_0000_0000, 8'h0, SevCorrected);
      env.tick();
      env.drain();
      expect_record(r, info_word(SevCorrected, 5'd2, 8'h0, 1), 56'h0044_0000_0000);
      n_excl = env.m.n_clear_excl;
      put_event(0, 5'd2, 56'h0044_0000_0000, 8'h1, SevCorrected);
      env.tick();
      env.in.csr_valid = 1'b1;
      env.in.csr_op    = CsrRw;
      env.in.csr_addr  = CsrSafeClr;
      env.in.csr_wdata = 64'(1) << r;
      env.in.csr_read  = 1'b0;
      env.in.csr_write = 1'b1;
      env.tick();
      env.drain();
      expect_record(r, '0, '0);
      expect_stat(64'h1FF, 64'h1FF & ~(64'(1) << r), "the event overflowed, record cleared");
    end
  endtask
endclass
