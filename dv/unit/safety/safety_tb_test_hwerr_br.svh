// safety_tb_test_hwerr_br (+test=hwerr_br): a register read's hardware-error request follows its
// reader through branch resolution ("Precise hardware-error request", "Register files"). A
// register-file event (source 8 or 9) with trap set carries the branch mask of its oldest
// reader; the request is held (msafestat[11]) with that mask, this cycle's resolution applied,
// and shown on hw_err_req_o only while the mask is zero: from the cycle after the last of its
// branches resolves. A mispredict of a branch in the held mask drops it, a mispredict of
// another branch does not; an event whose mask has its own cycle's mispredicted branch sets no
// request; a later register-file event ANDs its mask into the held one; an event of no
// instruction makes the request one that no squash ends, shown at once; a commit flush drops a
// register read's request. Commit acknowledges only while the request is shown. Then random
// events, branch broadcasts with nested reader masks (and random masks), flushes and
// acknowledges, against the model.
class safety_tb_test_hwerr_br extends safety_tb_test;
  int unsigned last;

  function new(safety_tb_env env);
    super.new(env);
  endfunction

  // A trapping register-file event on port p whose oldest reader depends on the branches of
  // mask.
  function void rf_event(int unsigned p, logic [4:0] src, logic [PAddrWidth-1:0] preg,
                         br_mask_t mask);
    put_event(p, src, preg, 8'(p), SevUncorrected, 1'b1);
    env.in.br_mask[p] = mask;
  endfunction

  // A trapping event of no instruction (dirty data lost) on port p.
  function void kept_event(int unsigned p, logic [PAddrWidth-1:0] addr);
    put_event(p, SrcDcData, addr, 8'h5A, SevUncorrected, 1'b1);
  endfunction

  function void resolve(br_tag_t tag);
    env.in.br_upd            = '0;
    env.in.br_upd.valid      = 1'b1;
    env.in.br_upd.br_tag     = tag;
    env.in.br_upd.mispredict = 1'b0;
  endfunction

  function void mispredict(br_tag_t tag);
    resolve(tag);
    env.in.br_upd.mispredict = 1'b1;
  endfunction

  // msafestat[11]: a request is held, shown or not (reads the current cycle and ends it).
  task held(bit v, string what);
    expect_stat(64'(1) << 11, 64'(v) << 11, what);
  endtask

  // Acknowledge the shown request (commit's pulse) and check that it ended.
  task ack(logic [63:0] tval, string what);
    expect_req(1, tval, what);
    env.in.hw_ack = 1'b1;
    env.tick();
    expect_req(0, '0, {what, ": acknowledged"});
    held(0, {what, ": acknowledged, nothing held"});
  endtask

  task run();
    last = env.num_ports - 1;
    env.csr_write(CsrSafeCtl, 64'h0);
    env.ticks(3);
    run_resolve();
    run_mispredict();
    run_own_cycle();
    run_merge();
    run_kept();
    run_flush();
    env.drain();
    run_random();
  endtask

  // Held while a reader branch is unresolved, shown the cycle after the last one resolves.
  task run_resolve();
    rf_event(0, SrcIntPrf, 56'h31, 8'b0000_0110);
    env.tick();
    expect_req(0, '0, "reader under branches 1 and 2: not shown");
    held(1, "reader under branches 1 and 2: held");
    resolve(1);
    env.tick();
    expect_req(0, '0, "branch 1 resolved, branch 2 not: not shown");
    resolve(3);
    env.tick();
    expect_req(0, '0, "another branch resolved: not shown");
    env.ticks(4);
    expect_req(0, '0, "no resolution: still not shown");
    resolve(2);
    env.tick();
    ack(64'h31, "shown the cycle after its last branch resolved");
    // The event's own cycle resolves its only branch: shown in d + 1.
    rf_event(0, SrcFpPrf, 56'h32, 8'b0000_0001);
    resolve(0);
    env.tick();
    ack(64'h32, "branch resolved in the event's cycle: shown in d + 1");
    // A broadcast with valid low neither resolves nor squashes.
    rf_event(0, SrcIntPrf, 56'h33, 8'b0000_0100);
    mispredict(2);
    env.in.br_upd.valid = 1'b0;
    env.tick();
    mispredict(2);
    env.in.br_upd.valid = 1'b0;
    env.tick();
    expect_req(0, '0, "broadcast with valid low: not shown");
    resolve(2);
    env.in.br_upd.valid = 1'b0;
    held(1, "broadcast with valid low: still held");
    resolve(2);
    env.tick();
    ack(64'h33, "valid-low broadcasts ignored, then resolved");
    // A shown register read's request stays at resolutions and mispredicts of any branch (its
    // reader depends on none).
    rf_event(0, SrcIntPrf, 56'h34, 8'b0000_0000);
    env.tick();
    expect_req(1, 64'h34, "reader under no branch: shown in d + 1");
    mispredict(2);
    env.tick();
    expect_req(1, 64'h34, "shown request: kept at a mispredict");
    resolve(1);
    env.tick();
    ack(64'h34, "shown request: kept at a resolution");
  endtask

  // A mispredict of a branch in the held mask drops the request; of another branch, not.
  task run_mispredict();
    rf_event(0, SrcIntPrf, 56'h35, 8'b0000_1001);
    env.tick();
    mispredict(1);
    env.tick();
    expect_req(0, '0, "mispredict of another branch: not shown");
    mispredict(2);
    held(1, "mispredict of another branch: held");
    resolve(0);
    env.tick();
    expect_req(0, '0, "branch 0 resolved, branch 3 not: not shown");
    mispredict(3);
    env.tick();
    expect_req(0, '0, "mispredict of a held branch: dropped");
    held(0, "mispredict of a held branch: nothing held");
    resolve(3);
    env.tick();
    env.ticks(2);
    expect_req(0, '0, "dropped request: not back after the tag's next resolution");
    // The cycle of that drop: a register-file event whose mask lacks the branch sets a new
    // request with its own mask.
    rf_event(0, SrcIntPrf, 56'h36, 8'b0000_0100);
    env.tick();
    mispredict(2);
    rf_event(0, SrcFpPrf, 56'h37, 8'b0000_0001);
    env.tick();
    expect_req(0, '0, "new register read in the drop cycle: not shown");
    held(1, "new register read in the drop cycle: held");
    resolve(0);
    env.tick();
    ack(64'h37, "new register read in the drop cycle");
    // ... and an event of no instruction sets a request shown at once.
    rf_event(0, SrcIntPrf, 56'h38, 8'b0000_0010);
    env.tick();
    mispredict(1);
    kept_event(last, 56'h00A1_0000_0008);
    env.tick();
    ack(64'h00A1_0000_0008, "event of no instruction in the drop cycle");
  endtask

  // An event whose mask has its own cycle's mispredicted branch sets no request, nor changes a
  // held one.
  task run_own_cycle();
    rf_event(0, SrcIntPrf, 56'h39, 8'b0000_0010);
    mispredict(1);
    env.tick();
    expect_req(0, '0, "event squashed in its own cycle: no request");
    held(0, "event squashed in its own cycle: nothing held");
    rf_event(0, SrcFpPrf, 56'h3A, 8'b0000_0001);
    env.tick();
    rf_event(0, SrcIntPrf, 56'h3B, 8'b0000_0100);
    mispredict(2);
    env.tick();
    expect_req(0, '0, "squashed event while one is held: not merged, not shown");
    mispredict(1);
    env.tick();
    expect_req(0, '0, "held request after a squashed event: still waits for branch 0");
    resolve(0);
    env.tick();
    ack(64'h3A, "held request after a squashed event");
  endtask

  // A later register-file event ANDs its mask into the held one (the older reader's).
  task run_merge();
    rf_event(0, SrcIntPrf, 56'h3C, 8'b0000_0110);
    env.tick();
    rf_event(0, SrcFpPrf, 56'h3D, 8'b0000_0010);
    env.tick();
    expect_req(0, '0, "merged: not shown");
    mispredict(2);
    env.tick();
    expect_req(0, '0, "merged, younger reader's branch mispredicted: not shown");
    held(1, "merged, younger reader's branch mispredicted: held (older reader)");
    resolve(1);
    env.tick();
    ack(64'h3C, "merged: shown once the older reader's branch resolved, tval the first");
    // A later event whose reader is under no branch: shown at once, tval the first.
    rf_event(0, SrcIntPrf, 56'h3E, 8'b0000_0110);
    env.tick();
    rf_event(0, SrcFpPrf, 56'h3F, 8'b0000_0000);
    env.tick();
    ack(64'h3E, "merged with a reader under no branch: shown at once");
    // A younger reader's event does not extend the held mask.
    rf_event(0, SrcIntPrf, 56'h40, 8'b0000_0001);
    env.tick();
    rf_event(0, SrcFpPrf, 56'h41, 8'b0000_0011);
    env.tick();
    resolve(0);
    env.tick();
    ack(64'h40, "younger reader merged: shown when the older reader's branch resolved");
    if (env.num_ports < 2) return;
    // Two register-file events in one cycle: the AND of their masks, tval the lower port's.
    rf_event(0, SrcIntPrf, 56'h42, 8'b0000_0011);
    rf_event(last, SrcFpPrf, 56'h43, 8'b0000_0001);
    env.tick();
    mispredict(1);
    env.tick();
    expect_req(0, '0, "two events in one cycle, younger reader squashed: not shown");
    held(1, "two events in one cycle, younger reader squashed: held");
    resolve(0);
    env.tick();
    ack(64'h42, "two events in one cycle: the older reader");
  endtask

  // An event of no instruction makes a waiting register read's request unconditional.
  task run_kept();
    rf_event(0, SrcIntPrf, 56'h44, 8'b0000_0100);
    env.tick();
    expect_req(0, '0, "register read waiting");
    kept_event(last, 56'h00A2_0000_0010);
    env.tick();
    expect_req(1, 64'h44, "event of no instruction: shown at once, tval the register");
    mispredict(2);
    env.tick();
    expect_req(1, 64'h44, "unconditional: kept at the mispredict of the reader's branch");
    env.in.flush = 1'b1;
    env.tick();
    expect_req(1, 64'h44, "unconditional: kept at the flush");
    env.tick();
    ack(64'h44, "unconditional request");
    // An event of no instruction ignores its port's mask, also when that mask has the cycle's
    // mispredicted branch.
    kept_event(last, 56'h00A3_0000_0018);
    env.in.br_mask[last] = 8'b0000_0001;
    mispredict(0);
    env.tick();
    expect_req(1, 64'h00A3_0000_0018, "event of no instruction with a mask on its port: shown");
    mispredict(0);
    env.tick();
    ack(64'h00A3_0000_0018, "event of no instruction: kept at a mispredict");
    if (env.num_ports < 2) return;
    // In one cycle with a register-file event: tval the register (lower port), unconditional.
    rf_event(0, SrcFpPrf, 56'h45, 8'b0000_0010);
    kept_event(last, 56'h00A4_0000_0020);
    env.tick();
    expect_req(1, 64'h45, "register read and event of no instruction in one cycle: shown");
    mispredict(1);
    env.tick();
    ack(64'h45, "register read and event of no instruction in one cycle: kept");
  endtask

  // A commit flush drops a waiting register read's request; an event of no instruction in the
  // flush cycle sets a new one; an event in the acknowledge cycle waits and the trap's flush
  // drops it.
  task run_flush();
    rf_event(0, SrcIntPrf, 56'h46, 8'b0000_1000);
    env.tick();
    env.in.flush = 1'b1;
    env.tick();
    expect_req(0, '0, "waiting register read: dropped by the flush");
    held(0, "waiting register read: nothing held after the flush");
    rf_event(0, SrcIntPrf, 56'h47, 8'b0000_1000);
    env.tick();
    env.in.flush = 1'b1;
    kept_event(last, 56'h00A5_0000_0028);
    env.tick();
    ack(64'h00A5_0000_0028, "event of no instruction in the flush cycle");
    rf_event(0, SrcFpPrf, 56'h48, 8'b0000_0000);
    env.tick();
    expect_req(1, 64'h48, "register read shown");
    env.in.hw_ack = 1'b1;
    rf_event(0, SrcIntPrf, 56'h49, 8'b0000_0100);
    env.tick();
    expect_req(0, '0, "register-file event in the acknowledge cycle: waiting");
    env.in.flush = 1'b1;
    held(1, "register-file event in the acknowledge cycle: held");
    expect_req(0, '0, "the trap's flush: dropped");
    held(0, "the trap's flush: nothing held");
  endtask

  task run_random();
    env.gen_events = 1;
    env.trap_pct   = 50;
    env.gen_hw_ack = 1;
    env.gen_flush  = 1;
    env.flush_pct  = 2;
    env.rf_ev_pct  = 12;
    env.gen_branch = 1;
    env.ticks(30000);
    env.gen_events = 0;
    env.gen_hw_ack = 0;
    env.gen_flush  = 0;
    env.gen_branch = 0;
    env.ticks(30);
    env.report();
    env.expect_true(env.m.n_hw_wait > 100 && env.m.n_hw_shown_late > 50,
                    "too few register-read requests waiting for a branch, or shown after it");
    env.expect_true(env.m.n_hw_br_drop > 20 && env.m.n_hw_br_other > 20,
                    "too few mispredicts of a held branch, or of another one");
    env.expect_true(env.m.n_hw_br_ignored > 20, "too few events squashed in their own cycle");
    env.expect_true(env.m.n_hw_merge > 20 && env.m.n_hw_merge_cut > 5,
                    "too few register-file events merged into a held request");
    env.expect_true(env.m.n_hw_kept_conv > 5, "too few waiting requests made unconditional");
    env.expect_true(env.m.n_hw_flush_drop > 10, "too few register-read requests ended by a flush");
    env.expect_true(env.n_br_free > 1000 && env.n_br_free < env.cycle - 1000,
                    "branch generator did not run in both modes");
  endtask
endclass
