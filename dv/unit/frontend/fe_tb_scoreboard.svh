// fe_tb_scoreboard: checks every consumed fetch packet. Structure (valid slots contiguous from
// slot 0, each slot at the predicted next address of the one before, nothing after a fault
// slot)
// and every slot's PC, raw bits, is_rvc, cf_kind and fault fields against the expectation
// from the image and the reference walker. On a mismatch it stops with the mismatch and the
// packets consumed before it.
class fe_tb_scoreboard;
  int unsigned fetch_width;
  string       hist        [$];
  longint      cycle;

  function new(int unsigned fetch_width_i);
    fetch_width = fetch_width_i;
  endfunction

  function void note(string s);
    hist.push_back(s);
    if (hist.size() > 16) void'(hist.pop_front());
  endfunction

  function void fail(string msg);
    $display("---- last packets and events before the mismatch (oldest first)");
    foreach (hist[k]) $display("  %s", hist[k]);
    $fatal(1, "cycle %0d: %s", cycle, msg);
  endfunction

  function void check_packet(fetch_slot_t pkt[$]);
    int    n = 0;
    addr_t blk;
    string s = $sformatf("cyc %0d packet:", cycle);
    foreach (pkt[k]) begin
      if (pkt[k].valid) s = {s, $sformatf("\n    [%0d] %s", k, slot_str(pkt[k]))};
    end
    note(s);
    foreach (pkt[k]) begin
      if (pkt[k].valid) begin
        if (n != k) fail($sformatf("valid slots not contiguous from slot 0 (slot %0d)", k));
        n++;
      end
    end
    if (n == 0) fail("fetch_valid with no valid slot");
    // The fetch queue holds instructions: a packet may span windows and taken branches, so
    // each slot follows the previous one's predicted next address.
    for (int k = 0; k + 1 < n; k++) begin
      fetch_slot_t s0 = pkt[k];
      addr_t nxt = s0.pred_taken ? s0.pred_target : s0.pc + (s0.is_rvc ? 2 : 4);
      if (pkt[k+1].pc != nxt) begin
        fail($sformatf(
             "slot %0d pc %h does not follow slot %0d (expected %h)", k + 1, pkt[k+1].pc, k, nxt));
      end
      if (s0.fault) fail($sformatf("fault slot %0d is followed by slot %0d", k, k + 1));
    end
  endfunction

  function void check_slot(fetch_slot_t s, slot_exp_t e, string path);
    string where = $sformatf("%s-path slot %s; expected %s", path, slot_str(s), exp_str(e));
    if (s.pc != e.pc) fail({"pc mismatch: ", where});
    if (s.fault != e.fault || (e.fault && s.fault_hi != e.fault_hi)) begin
      fail({"fault mismatch: ", where});
    end
    if (s.fault) begin
      if (s.fault_cause != ExcInsnAccessFault) fail({"fault cause not access fault: ", where});
      return;
    end
    if (s.insn != e.insn || s.is_rvc != e.is_rvc) fail({"instruction mismatch: ", where});
    if (s.cf_kind != e.cf) fail({"cf_kind mismatch: ", where});
    if (s.pred_taken && s.cf_kind == CfNone) fail({"non-branch predicted taken: ", where});
  endfunction
endclass
