// safety_tb_test_inj (+test=inj): one-shot fault injection ("Fault injection"). For every array
// ID: ARM raises only inj_o[id].arm, with BIT0, BIT1 and DOUBLE copied into every inj_o[k];
// the owner's fire input clears ARM at that edge (arm low in the next cycle) and FIRED reads 1
// until ARM is written again; ARM = 0 disarms without a fire; re-arming another ID moves the
// request. Then random arming and owner writes for a while (the owner fires only while its
// arm is high). The same for the two register-file injection registers.
class safety_tb_test_inj extends safety_tb_test;
  function new(safety_tb_env env);
    super.new(env);
  endfunction

  function void expect_arm(int unsigned id, bit armed, string what);
    for (int k = 0; k < NumInjArrays; k++) begin
      if (env.vif.inj[k].arm !== (armed && k == int'(id))) begin
        env.fail($sformatf(
                 "%s: inj_o[%0d].arm = %0d (armed id %0d, armed %0d)",
                 what,
                 k,
                 env.vif.inj[k].arm,
                 id,
                 armed
                 ));
      end
    end
  endfunction

  task run();
    logic [          63:0] d;
    logic [          63:0] v;
    logic [InjIdWidth-1:0] nid;
    env.ticks(3);
    for (int unsigned id = 0; id < NumInjArrays; id++) begin
      d = 64'(1) | (64'(id % 2) << 1) | (64'(id) << 8) | (64'(env.rng.below(256)) << 16) |
          (64'(env.rng.below(256)) << 24);
      env.csr_write(CsrSafeInj, d);
      expect_arm(id, 1, "armed");
      for (int k = 0; k < NumInjArrays; k++) begin
        if (env.vif.inj[k].bit0 !== d[23:16] || env.vif.inj[k].bit1 !== d[31:24] ||
            env.vif.inj[k].double_flip !== d[1]) begin
          env.fail($sformatf("inj_o[%0d] fields differ from msafeinj %h", k, d));
        end
      end
      env.csr_read(CsrSafeInj, v);
      env.expect_true(v == d, "msafeinj reads back armed, FIRED 0");
      env.ticks(env.rng.range(0, 20));
      expect_arm(id, 1, "stays armed until the owner writes");
      // The owner writes the corrupted word: fire for one cycle.
      env.in.inj_fire[id] = 1'b1;
      env.tick();
      expect_arm(id, 0, "cleared at the fire edge");
      env.csr_read(CsrSafeInj, v);
      env.expect_true(v == ((d & ~64'h1) | 64'h4), "FIRED set, ARM clear");
      env.ticks(5);
      env.csr_read(CsrSafeInj, v);
      env.expect_true(v[2] == 1'b1, "FIRED stays");
      // Re-arm (FIRED clears), then disarm without a fire.
      env.csr_write(CsrSafeInj, d);
      env.csr_read(CsrSafeInj, v);
      env.expect_true(v == d, "re-armed, FIRED cleared");
      env.csr_write(CsrSafeInj, d & ~64'h1);
      expect_arm(id, 0, "disarmed");
      env.ticks(3);
      // Arm this ID, then move the request to the next ID.
      env.csr_write(CsrSafeInj, d);
      nid = InjIdWidth'((id + 1) % NumInjArrays);
      env.csr_write(CsrSafeInj, (d & ~64'hF00) | (64'(nid) << 8));
      expect_arm((id + 1) % NumInjArrays, 1, "moved to the next ID");
      env.csr_write(CsrSafeInj, 64'h0);
      expect_arm(0, 0, "disarmed");
    end
    // Register-file injection (msafeinjx, msafeinjf): ARM raises only that file's request,
    // with the register and bit fields; the file's fire clears ARM and sets FIRED.
    for (int f = 0; f < NumRfInj; f++) begin
      logic [11:0] a;
      a = (f == 0) ? CsrSafeInjX : CsrSafeInjF;
      d = 64'(1) | (64'(f) << 1) | (64'(env.rng.below(256)) << 8) |
          (64'(env.rng.below(256)) << 16) | (64'(env.rng.below(256)) << 24);
      env.csr_write(a, d);
      for (int g = 0; g < NumRfInj; g++) begin
        env.expect_true(env.vif.rf_inj[g].arm === (g == f), "only the written file is armed");
      end
      env.expect_true(
          env.vif.rf_inj[f].preg === d[15:8] && env.vif.rf_inj[f].bit0 === d[23:16]
                      && env.vif.rf_inj[f].bit1 === d[31:24] &&
                      env.vif.rf_inj[f].double_flip === d[1],
          "register-file request fields");
      expect_arm(0, 0, "array injections untouched");
      env.csr_read(a, v);
      env.expect_true(v == d, "msafeinjx/f reads back armed, FIRED 0");
      env.ticks(env.rng.range(0, 20));
      env.in.rf_inj_fire[f] = 1'b1;
      env.tick();
      env.expect_true(env.vif.rf_inj[f].arm === 1'b0, "register-file ARM cleared at the fire");
      env.csr_read(a, v);
      env.expect_true(v == ((d & ~64'h1) | 64'h4), "register-file FIRED set, ARM clear");
      env.csr_write(a, d);
      env.csr_write(a, d & ~64'h1);
      env.expect_true(env.vif.rf_inj[f].arm === 1'b0, "register-file injection disarmed");
      env.csr_read(a, v);
      env.expect_true(v[2] == 1'b0, "re-arming cleared FIRED");
    end
    // Random arming by CSR traffic and owners that write at random while armed.
    env.gen_csr = 1;
    env.csr_pct = 30;
    env.gen_owner = 1;
    env.retire_level = 1;
    env.ticks(6000);
    env.expect_true(env.m.n_inj_fire > 20, "too few random injections fired");
    env.gen_csr   = 0;
    env.gen_owner = 0;
    env.ticks(3);
  endtask
endclass
