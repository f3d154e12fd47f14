// elm_fpu_tb_sb: scoreboard of the FPU testbench. Holds every micro-op in flight, keyed by
// rob_idx (unique while in flight; pdst is unique too), applies branch kills, mask clears,
// flushes and resets as the FPU specification defines them, and checks each result and wakeup
// bit for bit: port, cycle (FMA and misc latencies are fixed, divide/square root within a
// window), data, fflags, fp, rd_valid, pdst, illegal. Stops at the first mismatch.
class elm_fpu_tb_sb;

  localparam int FmaLatency = 4;
  localparam int MiscLatency = 3;
  localparam int DivSpecialLatency = 4;  // NaN, infinite or zero operand, divide by zero
  localparam int DivLatencyS = 30;  // smallest latency of a binary32 divide/square root
  localparam int DivLatencyD = 59;
  localparam int DivSlack = 6;  // port-1 arbitration delay allowed after the smallest latency

  elm_fpu_tb_op inflight[int];  // by rob_idx
  int pdst_owner[int];  // pdst -> rob_idx, for ops that write a register
  elm_fpu_tb_op killed_now[$];  // killed in the current cycle (their wakeup may still show)
  int free_ids[$];  // rob_idx values not in flight, least recently used first

  // Statistics
  int unsigned checked[string];  // results checked per operation name
  int unsigned flag_count[string][5];  // results with each flag set, per operation name
  longint unsigned num_checked;
  longint unsigned num_killed;
  longint unsigned num_reset_dropped;
  longint unsigned num_wakeups;
  longint unsigned num_illegal;
  int div_lat_min[string];
  int div_lat_max[string];

  function new(int num_ids);
    for (int i = 0; i < num_ids; i++) free_ids.push_back(i);
    num_checked = 0;
    num_killed = 0;
    num_reset_dropped = 0;
    num_wakeups = 0;
    num_illegal = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------------------
  // A free tag: rob_idx, and pdst derived from it (both unique while in flight). A tag is reused
  // only after all the others, so a stray late result cannot match a newer micro-op.
  function bit alloc_tag(elm_fpu_tb_op o);
    int id;
    if (free_ids.size() == 0) return 1'b0;
    id = free_ids.pop_front();
    o.rob_idx = rob_idx_t'(id);
    o.pdst = preg_t'((id * 37) % 128);
    return 1'b1;
  endfunction

  // A binary32/binary64 operand is a special case for the divider.
  function automatic bit div_special(elm_fpu_tb_op o);
    logic [63:0] a;
    logic [63:0] b;
    bit sa;
    bit sb;
    if (o.fmt == FmtSingle) begin
      a  = {32'h0, unbox(o.a)};
      b  = {32'h0, unbox(o.b)};
      sa = (a[30:23] == 8'hff) || (a[30:0] == 0) || a[31];
      sb = (b[30:23] == 8'hff) || (b[30:0] == 0);
    end else begin
      a  = o.a;
      b  = o.b;
      sa = (a[62:52] == 11'h7ff) || (a[62:0] == 0) || a[63];
      sb = (b[62:52] == 11'h7ff) || (b[62:0] == 0);
    end
    // A negative radicand is a special case too; for a divide the sign does not matter.
    if (o.op == FpDiv) begin
      sa = (o.fmt == FmtSingle) ? ((a[30:23] == 8'hff) || (a[30:0] == 0))
                                : ((a[62:52] == 11'h7ff) || (a[62:0] == 0));
      return sa || sb;
    end
    return sa;
  endfunction

  function void add(elm_fpu_tb_op o, longint cycle);
    int lat_min;
    int lat_max;
    if (inflight.exists(int'(o.rob_idx))) $fatal(1, "testbench: rob_idx %0d reused", o.rob_idx);
    o.issue_cycle = cycle;
    o.wake_cycle  = -1;
    unique case (op_pipe(
        o.op
    ))
      PipeFma: begin
        o.port  = 0;
        lat_min = FmaLatency;
        lat_max = FmaLatency;
      end
      PipeMisc: begin
        o.port  = 1;
        lat_min = MiscLatency;
        lat_max = MiscLatency;
      end
      default: begin
        o.port  = 1;
        lat_max = ((o.fmt == FmtSingle) ? DivLatencyS : DivLatencyD) + DivSlack;
        // Special operands and illegal operations may finish early.
        if (div_special(o) || o.exp_illegal) lat_min = DivSpecialLatency;
        else lat_min = (o.fmt == FmtSingle) ? DivLatencyS : DivLatencyD;
      end
    endcase
    o.min_cycle = cycle + longint'(lat_min);
    o.max_cycle = cycle + longint'(lat_max);
    inflight[int'(o.rob_idx)] = o;
    if (o.rd_type != RegNone) pdst_owner[int'(o.pdst)] = int'(o.rob_idx);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Kill, clear, flush, reset
  // ---------------------------------------------------------------------------------------------
  function void retire(elm_fpu_tb_op o);
    inflight.delete(int'(o.rob_idx));
    if (o.rd_type != RegNone) pdst_owner.delete(int'(o.pdst));
    free_ids.push_back(int'(o.rob_idx));
  endfunction

  // Kills of this cycle (before its results are checked: they gate this cycle's results).
  function void kill(br_update_t upd, logic flush);
    int keys[$];
    killed_now.delete();
    foreach (inflight[k]) keys.push_back(k);
    foreach (keys[i]) begin
      elm_fpu_tb_op o = inflight[keys[i]];
      if (flush || br_killed(o.br_mask, upd)) begin
        killed_now.push_back(o);
        retire(o);
        num_killed++;
      end
    end
  endfunction

  // Mask clears of a correctly predicted branch (after this cycle's checks).
  function void clear(br_update_t upd);
    foreach (inflight[k]) inflight[k].br_mask = br_mask_update(inflight[k].br_mask, upd);
  endfunction

  function void reset();
    num_reset_dropped += longint'(inflight.num());
    foreach (inflight[k]) free_ids.push_back(k);
    inflight.delete();
    pdst_owner.delete();
    killed_now.delete();
  endfunction

  function int num_inflight();
    return inflight.num();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  function void fail(string what, elm_fpu_tb_op o, longint cycle);
    if (o == null) $fatal(1, "MISMATCH in cycle %0d: %s", cycle, what);
    $fatal(1, "MISMATCH in cycle %0d: %s\n  op:       %s\n  expected: %s", cycle, what,
           o.describe(), o.describe_expected());
  endfunction

  // One result port in one cycle. Returns the op (for the caller's tag bookkeeping) or null.
  function elm_fpu_tb_op check_result(int port, fpu_result_t res, longint cycle);
    elm_fpu_tb_op o;
    string got;
    string name;
    int lat;
    if (!res.valid) return null;
    got = $sformatf(
        "data=%016h fflags=%05b fp=%0b illegal=%0b rd_valid=%0b pdst=%0d",
        res.data,
        res.fflags,
        res.fp,
        res.illegal,
        res.rd_valid,
        res.pdst
    );
    if (!inflight.exists(int'(res.rob_idx))) begin
      foreach (killed_now[i]) begin
        if (killed_now[i].rob_idx == res.rob_idx) begin
          fail($sformatf("result on port %0d for a micro-op killed in this cycle: %s", port, got),
               killed_now[i], cycle);
        end
      end
      fail($sformatf(
           {
             "result on port %0d with rob_idx %0d that is not in flight (killed, done or never ",
             "issued): %s"
           },
           port,
           res.rob_idx,
           got
           ), null, cycle);
    end
    o = inflight[int'(res.rob_idx)];
    if (port != o.port)
      fail($sformatf("result on port %0d, expected port %0d", port, o.port), o, cycle);
    if (cycle < o.min_cycle || cycle > o.max_cycle) begin
      fail($sformatf(
           "result after %0d cycles, expected %0d..%0d",
           cycle - o.issue_cycle,
           o.min_cycle - o.issue_cycle,
           o.max_cycle - o.issue_cycle
           ), o, cycle);
    end
    if (res.data !== o.exp_data || res.fflags !== o.exp_flags || res.fp !== o.exp_fp ||
        res.illegal !== o.exp_illegal || res.rd_valid !== (o.rd_type != RegNone) ||
        res.pdst !== o.pdst) begin
      fail($sformatf("wrong result on port %0d\n  got:      %s", port, got), o, cycle);
    end
    if (o.rd_type != RegNone && o.wake_cycle != cycle - 2) begin
      fail($sformatf(
           "result in cycle %0d without a wakeup two cycles earlier (wakeup in %0d)",
           cycle,
           o.wake_cycle
           ), o, cycle);
    end
    lat = int'(cycle - o.issue_cycle);
    if (op_pipe(o.op) == PipeDiv && !o.exp_illegal) begin
      if (!div_lat_min.exists(o.name()) || lat < div_lat_min[o.name()]) div_lat_min[o.name()] = lat;
      if (!div_lat_max.exists(o.name()) || lat > div_lat_max[o.name()]) div_lat_max[o.name()] = lat;
    end
    if (o.exp_illegal) num_illegal++;
    name = o.name();
    checked[name]++;
    for (int f = 0; f < 5; f++) if (o.exp_flags[f]) flag_count[name][f]++;
    num_checked++;
    retire(o);
    return o;
  endfunction

  // One wakeup port in one cycle.
  function void check_wakeup(int port, wakeup_t wk, longint cycle);
    elm_fpu_tb_op o;
    if (!wk.valid) return;
    o = null;
    if (pdst_owner.exists(int'(wk.pdst))) o = inflight[pdst_owner[int'(wk.pdst)]];
    else begin
      // A micro-op killed in this cycle may still show its wakeup in this cycle.
      foreach (killed_now[i]) begin
        if (killed_now[i].pdst == wk.pdst && killed_now[i].rd_type != RegNone) return;
      end
      fail($sformatf(
           "wakeup on port %0d for pdst %0d (fp=%0b), no micro-op in flight writes it",
           port,
           wk.pdst,
           wk.fp
           ), null, cycle);
    end
    if (o.port != port)
      fail($sformatf("wakeup on port %0d, result port is %0d", port, o.port), o, cycle);
    if (wk.fp !== o.exp_fp) fail($sformatf("wakeup fp=%0b", wk.fp), o, cycle);
    if (o.wake_cycle >= 0) fail($sformatf("second wakeup (first in %0d)", o.wake_cycle), o, cycle);
    if (cycle + 2 < o.min_cycle || cycle + 2 > o.max_cycle) begin
      fail($sformatf(
           "wakeup %0d cycles after issue announces a result outside %0d..%0d",
           cycle - o.issue_cycle,
           o.min_cycle - o.issue_cycle,
           o.max_cycle - o.issue_cycle
           ), o, cycle);
    end
    o.wake_cycle = cycle;
    num_wakeups++;
  endfunction

  // Results that are overdue: missing from a port.
  function void check_deadlines(longint cycle);
    foreach (inflight[k]) begin
      elm_fpu_tb_op o = inflight[k];
      if (cycle >= o.max_cycle) fail("no result by the latest cycle", o, cycle);
      if (o.wake_cycle >= 0 && cycle >= o.wake_cycle + 2) begin
        fail($sformatf("no result two cycles after the wakeup in %0d", o.wake_cycle), o, cycle);
      end
    end
  endfunction

  function void report();
    $display("fpu_tb: results checked per operation (%0d in all):", num_checked);
    foreach (checked[n]) begin
      $display("  %-10s %6d   NV %5d  DZ %5d  OF %5d  UF %5d  NX %5d", n, checked[n],
               flag_count[n][4], flag_count[n][3], flag_count[n][2], flag_count[n][1],
               flag_count[n][0]);
    end
    foreach (div_lat_min[n]) begin
      $display("fpu_tb: %s latency %0d..%0d cycles", n, div_lat_min[n], div_lat_max[n]);
    end
    $display("fpu_tb: killed in flight %0d, dropped by reset %0d, wakeups %0d, illegal %0d",
             num_killed, num_reset_dropped, num_wakeups, num_illegal);
  endfunction

endclass : elm_fpu_tb_sb
