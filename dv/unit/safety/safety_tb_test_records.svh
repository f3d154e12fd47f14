// safety_tb_test_records (+test=records): record allocation and update ("Records"). Empty
// records read zero; events from every source fill the records lowest-free first with count 1
// and their severity, source, address and syndrome; a repeat of source and address counts,
// takes the last syndrome and the higher severity; the ninth distinct event sets overflow and
// changes no record; clearing a record frees it for the next allocation; events on a full
// pending register set dropped (the clear in the update cycle is safety_tb_test_clear_race).
// Each step is compared with values written out from the specification, on top of the model
// comparison of every cycle.
class safety_tb_test_records extends safety_tb_test;
  logic [63:0] exp_info[NumRecords];
  logic [PAddrWidth-1:0] exp_addr[NumRecords];

  function new(safety_tb_env env);
    super.new(env);
  endfunction

  // Fill all eight records from sources first, first + 1, ... (wrapping over all sources).
  task fill(int unsigned first, int unsigned round);
    int unsigned                  s;
    logic        [           4:0] src;
    logic        [PAddrWidth-1:0] a;
    logic        [           7:0] syn;
    err_sev_e                     sev;
    for (int unsigned i = 0; i < NumRecords; i++) begin
      s   = (first + i) % num_event_src();
      src = 5'((i * 3 + round) % 16);
      a   = PAddrWidth'(56'h00AB_0000_0000 + 56'(round) * 56'h1000 + 56'(i) * 56'h40 + 56'(s));
      syn = 8'(32'h30 + i + round * 16);
      sev = (s >= env.num_ports || i % 2 == 1) ? SevUncorrected : SevCorrected;
      // The timeout's syndrome is {0, write, port, id} from a[6:0]: keep it distinct per event.
      if (s == env.num_ports) a = {a[PAddrWidth-1:7], 7'(i + 16 * round)};
      put_event(s, src, a, syn, sev);
      env.tick();
      env.drain();
      exp_info[i] = info_word(sev, rec_src(s, src), rec_syn(s, syn, a), 1);
      exp_addr[i] = rec_addr(s, a);
      expect_record(i, exp_info[i], exp_addr[i]);
    end
    expect_stat(64'h1FF, 64'h0FF, "eight records valid, no overflow");
  endtask

  task run();
    env.ticks(4);
    for (int r = 0; r < NumRecords; r++) expect_record(r, '0, '0);
    expect_stat('1, '0, "after reset");

    // Every source, two rounds of eight.
    fill(0, 0);
    // Ninth distinct event: overflow, no record changed.
    put_event(0, 5'd3, 56'h00CD_0000_0000, 8'h77, SevCorrected);
    env.tick();
    env.drain();
    expect_stat(64'h1FF, 64'h1FF, "ninth distinct event");
    for (int r = 0; r < NumRecords; r++) expect_record(r, exp_info[r], exp_addr[r]);

    // Repeats of record 0's event (port 0): count, last syndrome, higher severity kept.
    // FATAL_SAFE off, so that the fatal repeat below does not request the safe state.
    env.csr_write(CsrSafeCtl, 64'h0);
    env.drain();
    put_event(0, exp_info[0][12:8], exp_addr[0], 8'hE0, SevUncorrected);
    env.tick();
    env.drain();
    exp_info[0] = info_word(SevUncorrected, exp_info[0][12:8], 8'hE0, 2);
    expect_record(0, exp_info[0], exp_addr[0]);
    put_event(0, exp_info[0][12:8], exp_addr[0], 8'hE2, SevCorrected);
    env.tick();
    env.drain();
    exp_info[0] = info_word(SevUncorrected, exp_info[0][12:8], 8'hE2, 3);
    expect_record(0, exp_info[0], exp_addr[0]);
    put_event(0, exp_info[0][12:8], exp_addr[0], 8'hE3, SevFatal);
    env.tick();
    env.drain();
    exp_info[0] = info_word(SevFatal, exp_info[0][12:8], 8'hE3, 4);
    expect_record(0, exp_info[0], exp_addr[0]);
    // Same source, other address: a distinct event (overflow again, records full).
    put_event(0, exp_info[0][12:8], exp_addr[0] ^ 56'h40, 8'hE4, SevCorrected);
    env.tick();
    env.drain();
    expect_record(0, exp_info[0], exp_addr[0]);

    // Clear record 2 and overflow; the next new event takes record 2.
    env.csr_write(CsrSafeClr, 64'h104);
    env.ticks(2);
    expect_stat(64'h1FF, 64'h0FB, "record 2 and overflow cleared");
    expect_record(2, '0, '0);
    put_event(0, 5'd9, 56'h00EF_0000_0040, 8'h99, SevCorrected);
    env.tick();
    env.drain();
    expect_record(2, info_word(SevCorrected, 5'd9, 8'h99, 1), 56'h00EF_0000_0040);

    // Clear everything, then the second round from the next sources.
    env.csr_write(CsrSafeClr, 64'h7FF);
    env.ticks(2);
    expect_stat(64'h3FF, '0, "all records and flags cleared");
    fill(NumRecords % num_event_src(), 1);

    // Dropped: every source for three cycles in a row.
    env.csr_write(CsrSafeClr, 64'h7FF);
    env.ticks(2);
    for (int c = 0; c < 3; c++) begin
      for (int unsigned s = 0; s < num_event_src(); s++) begin
        put_event(s, 5'(s % 16), 56'h00DD_0000_0000 + 56'(s * 64), 8'(c), SevCorrected);
      end
      env.tick();
    end
    env.drain();
    env.expect_true(env.m.n_merge > 0, "no event joined a waiting one");
    expect_stat(64'h200, 64'h200, "dropped flag");
    env.csr_write(CsrSafeClr, 64'h200);
    env.ticks(2);
    expect_stat(64'h200, 64'h000, "dropped flag cleared");
  endtask
endclass
