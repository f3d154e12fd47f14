// safety_tb_test_csr (+test=csr): every CSR of the "CSRs" table. Reset values; read-back of
// the RW fields (unimplemented bits read zero); WARL of msafewdt (1-15 read 16); writes to the
// read-only addresses are illegal and change nothing, CSRRS/CSRRC with x0 there are legal
// reads; every address 0x7CB-0x7FF is illegal for reads and writes and changes nothing;
// CSRRW/CSRRS/CSRRC read-modify-write; msafeclr reads zero, CSRRS with a mask clears, CSRRC
// clears nothing; an access with valid low takes no effect. Values are written out from the
// table; the model compares every answer as well.
class safety_tb_test_csr extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  task expect_read(logic [11:0] a, logic [63:0] exp, string what);
    logic [63:0] v;
    env.csr_read(a, v);
    if (v !== exp) env.fail($sformatf("%s: %h reads %h, expected %h", what, a, v, exp));
  endtask

  task expect_stat_bits(logic [63:0] mask, logic [63:0] exp, string what);
    logic [63:0] v;
    env.csr_read(CsrSafeStat, v);
    if ((v & mask) !== exp)
      env.fail($sformatf("%s: msafestat reads %h, expected %h in %h", what, v, exp, mask));
  endtask

  task expect_illegal(csr_op_e op, logic [11:0] a, logic [63:0] d, bit wr, bit exp_ill);
    logic [63:0] unused_v;
    bit          ill;
    env.csr(op, a, d, 1'b1, wr, unused_v, ill);
    if (ill !== exp_ill) begin
      env.fail($sformatf(
               "%h op %s write %0d: illegal %0d, expected %0d", a, op.name(), wr, ill, exp_ill));
    end
  endtask

  task run();
    logic [63:0] d;
    logic [63:0] v;
    bit          ill;
    logic [63:0] rw_mask[7];
    logic [11:0] rw_addr[7];
    rw_addr = '{
        CsrSafeSel,
        CsrSafeInj,
        CsrSafeBto,
        CsrSafeWdt,
        CsrSafeCtl,
        CsrSafeInjX,
        CsrSafeInjF
    };
    rw_mask = '{64'h7, 64'hFFFF_0F03, 64'hFFFF, 64'hFFFF_FFFF, 64'h1, 64'hFFFF_FF03, 64'hFFFF_FF03};
    env.retire_level = 1;  // retirement in every cycle: watchdog timeouts written here never expire
    env.ticks(3);
    // Reset values.
    expect_read(CsrSafeStat, '0, "reset");
    expect_read(CsrSafeClr, '0, "reset");
    expect_read(CsrSafeSel, '0, "reset");
    expect_read(CsrSafeInfo, '0, "reset");
    expect_read(CsrSafeAddr, '0, "reset");
    expect_read(CsrSafeInj, '0, "reset");
    expect_read(CsrSafeBto, '0, "reset");
    expect_read(CsrSafeWdt, '0, "reset");
    expect_read(CsrSafeCtl, 64'h1, "reset");
    expect_read(CsrSafeInjX, '0, "reset");
    expect_read(CsrSafeInjF, '0, "reset");

    // Read-back of the RW fields with random patterns (ARM is kept low here).
    for (int i = 0; i < 40; i++) begin
      for (int k = 0; k < 7; k++) begin
        d = env.rng.next();
        if (rw_addr[k] == CsrSafeInj || rw_addr[k] == CsrSafeInjX || rw_addr[k] == CsrSafeInjF)
          d[0] = 1'b0;
        if (rw_addr[k] == CsrSafeWdt) d[31:4] = d[31:4] | 28'h1;
        env.csr_write(rw_addr[k], d);
        expect_read(rw_addr[k], d & rw_mask[k], "read-back");
      end
    end
    env.csr_write(CsrSafeBto, 64'h0);
    env.csr_write(CsrSafeInjX, 64'h0);
    env.csr_write(CsrSafeInjF, 64'h0);

    // WARL of msafewdt.
    for (int t = 0; t < 40; t++) begin
      env.csr_write(CsrSafeWdt, 64'(t));
      expect_read(CsrSafeWdt, (t >= 1 && t <= 15) ? 64'd16 : 64'(t), "msafewdt WARL");
    end
    env.csr_write(CsrSafeWdt, 64'hFFFF_FFFF_0000_000F);
    expect_read(CsrSafeWdt, 64'd16, "msafewdt WARL (upper half ignored)");
    env.csr_write(CsrSafeWdt, 64'h0000_0001_0000_0000);
    expect_read(CsrSafeWdt, 64'd0, "msafewdt upper half only");
    env.csr_write(CsrSafeWdt, 64'h0);

    // CSRRS / CSRRC read-modify-write.
    env.csr_write(CsrSafeBto, 64'h00F0);
    env.csr(CsrRs, CsrSafeBto, 64'h0103, 1'b1, 1'b1, v, ill);
    env.expect_true(v == 64'h00F0 && !ill, "CSRRS returns the old value");
    expect_read(CsrSafeBto, 64'h01F3, "CSRRS sets");
    env.csr(CsrRc, CsrSafeBto, 64'h0031, 1'b1, 1'b1, v, ill);
    env.expect_true(v == 64'h01F3 && !ill, "CSRRC returns the old value");
    expect_read(CsrSafeBto, 64'h01C2, "CSRRC clears");
    env.csr(CsrRc, CsrSafeCtl, 64'h1, 1'b1, 1'b1, v, ill);
    expect_read(CsrSafeCtl, 64'h0, "CSRRC on msafectl");
    env.csr(CsrRs, CsrSafeCtl, 64'h1, 1'b1, 1'b1, v, ill);
    expect_read(CsrSafeCtl, 64'h1, "CSRRS on msafectl");
    env.csr_write(CsrSafeSel, 64'h0);
    env.csr(CsrRs, CsrSafeSel, 64'h5, 1'b0, 1'b1, v, ill);
    expect_read(CsrSafeSel, 64'h5, "CSRRS without read (rd = x0)");
    env.csr_write(CsrSafeSel, 64'h0);
    env.csr_write(CsrSafeBto, 64'h0);

    // Accesses with valid low take no effect.
    env.csr_write(CsrSafeInj, 64'h0);
    env.csr_write(CsrSafeCtl, 64'h1);
    env.csr(CsrRw, CsrSafeBto, 64'h1234, 1'b1, 1'b1, v, ill, 1'b0);
    env.csr(CsrRw, CsrSafeCtl, 64'h0, 1'b1, 1'b1, v, ill, 1'b0);
    env.csr(CsrRw, CsrSafeInj, 64'h0000_0301, 1'b1, 1'b1, v, ill, 1'b0);
    expect_read(CsrSafeBto, 64'h0, "valid low");
    expect_read(CsrSafeCtl, 64'h1, "valid low");
    expect_read(CsrSafeInj, 64'h0, "valid low");

    // msafeclr: reads zero; CSRRS with a mask clears (one record here), CSRRC clears nothing.
    put_event(0, 5'd1, 56'h0000_0000_1000, 8'h01, SevCorrected);
    env.tick();
    put_event(0, 5'd2, 56'h0000_0000_2000, 8'h02, SevCorrected);
    env.tick();
    env.drain();
    expect_stat_bits(64'hFF, 64'h3, "two records");
    env.csr(CsrRc, CsrSafeClr, 64'h3, 1'b1, 1'b1, v, ill);
    env.expect_true(v == 0 && !ill, "msafeclr reads zero");
    env.ticks(2);
    expect_stat_bits(64'hFF, 64'h3, "CSRRC on msafeclr clears nothing");
    env.csr(CsrRs, CsrSafeClr, 64'h2, 1'b1, 1'b1, v, ill);
    env.ticks(2);
    expect_stat_bits(64'hFF, 64'h1, "CSRRS on msafeclr clears the masked record");

    // Read-only addresses: writes illegal and without effect; CSRRS/CSRRC with x0 legal.
    env.csr_write(CsrSafeSel, 64'h0);
    for (int k = 0; k < 3; k++) begin
      logic [11:0] a;
      a = (k == 0) ? CsrSafeStat : (k == 1) ? CsrSafeInfo : CsrSafeAddr;
      expect_illegal(CsrRw, a, '1, 1'b1, 1'b1);
      expect_illegal(CsrRs, a, 64'hFF, 1'b1, 1'b1);
      expect_illegal(CsrRc, a, 64'hFF, 1'b1, 1'b1);
      expect_illegal(CsrRs, a, '0, 1'b0, 1'b0);
      expect_illegal(CsrRc, a, '0, 1'b0, 1'b0);
    end
    expect_stat_bits(64'hFF, 64'h1, "after illegal writes");
    expect_read(CsrSafeInfo, info_word(SevCorrected, 5'd1, 8'h01, 1), "after illegal writes");
    expect_read(CsrSafeAddr, 64'h1000, "after illegal writes");

    // Unimplemented addresses: illegal for every access, no effect on any register.
    for (int a = 32'h7CB; a <= 32'h7FF; a++) begin
      expect_illegal(CsrRs, 12'(a), '0, 1'b0, 1'b1);
      expect_illegal(CsrRw, 12'(a), '1, 1'b1, 1'b1);
      expect_illegal(CsrRc, 12'(a), '1, 1'b1, 1'b1);
    end
    expect_stat_bits(64'hFF, 64'h1, "after unimplemented accesses");
    expect_read(CsrSafeSel, 64'h0, "after unimplemented accesses");
    expect_read(CsrSafeInj, 64'h0, "after unimplemented accesses");
    expect_read(CsrSafeBto, 64'h0, "after unimplemented accesses");
    expect_read(CsrSafeWdt, 64'h0, "after unimplemented accesses");
    expect_read(CsrSafeCtl, 64'h1, "after unimplemented accesses");
    expect_read(CsrSafeInjX, 64'h0, "after unimplemented accesses");
    expect_read(CsrSafeInjF, 64'h0, "after unimplemented accesses");

    // Random traffic for a while (the model compares every answer).
    env.gen_csr = 1;
    env.csr_pct = 80;
    env.ticks(3000);
    env.gen_csr = 0;
    env.ticks(3);
  endtask
endclass
