// mmu_tb_port: one requester on one lookup port of a micro-TLB (an I-cache fetch port or an
// LSU address pipe). Keeps a few accesses in flight and looks one up per cycle (back to back,
// oldest ready first), drops lookups at random with kill in the response cycle, and follows the
// status protocol of doc/units/mmu.rst: TlbMiss waits for the slot, TlbMissFull for a free slot,
// TlbNeedHead repeats as an access at the ROB head. Every response that is not killed is checked
// against the reference model under the control state of the lookup: TlbHit with the physical
// address, only for an allowed access and with the leaf's A bit (and D for a store) in memory;
// TlbFault with the cause; TlbMiss/TlbMissFull only when a walk is needed; TlbNeedHead only for
// a speculative store that the page allows or a speculative data access whose walk faults.
class mmu_tb_port;
  typedef enum int {
    SFree,      // no access
    SReady,     // look up when chosen
    SLookup,    // looked up last cycle, response this cycle
    SWaitSlot,  // TlbMiss: until the slot is no longer busy
    SWaitFree,  // TlbMissFull: until a slot is free (or, data side, until at the ROB head)
    SDelay      // until cycle wake
  } st_e;

  typedef struct {
    st_e         st;
    u64          va;
    tlb_access_e acc;
    int          size;
    logic        nonspec;
    int          slot;
    longint      wake;
    longint      born;
    int          n_look;
    bit          squashed;
    bit          pin;       // last response named a slot whose outcome is this access's
    int          pin_slot;
  } acc_t;

  string name;
  bit is_insn;
  int unsigned lat;  // response in the lookup cycle (0) or the next (1)
  int unsigned num_slots;
  mmu_tb_rng rng;
  mmu_tb_model model;
  mmu_tb_ctrl ctrl;
  acc_t pool[];
  int prev;  // access looked up in the previous cycle
  bit prev_kill;
  int cur;
  int unsigned kill_pct;
  int unsigned issue_pct;
  bit draining;
  longint last_done;
  longint last_issue;
  // Statistics
  int unsigned n_lookups;
  int unsigned n_hit[4];  // by leaf level, [3]: translation off
  int unsigned n_fault[16];  // by reason_e
  int unsigned n_status[5];
  int unsigned n_killed;
  int unsigned n_done;
  int unsigned n_b2b;

  function new(string n, bit insn, int unsigned slots, int unsigned depth, int unsigned latency,
               mmu_tb_rng r, mmu_tb_model md, mmu_tb_ctrl c);
    name      = n;
    lat       = latency;
    is_insn   = insn;
    num_slots = slots;
    rng       = r;
    model     = md;
    ctrl      = c;
    pool      = new[depth];
    kill_pct  = 5;
    issue_pct = 85;
    reset(0);
  endfunction

  function void reset(longint cycle);
    foreach (pool[k]) pool[k].st = SFree;
    prev      = -1;
    cur       = -1;
    prev_kill = 1'b0;
    last_done = cycle;
  endfunction

  function bit idle();
    foreach (pool[k]) if (pool[k].st != SFree) return 1'b0;
    return 1'b1;
  endfunction

  // Squash (a pipeline flush): accesses are dropped; a lookup in flight is still checked.
  function void squash();
    foreach (pool[k]) begin
      if (pool[k].st == SLookup) pool[k].squashed = 1'b1;
      else pool[k].st = SFree;
    end
  endfunction

  function bit busy_va(u64 lo, u64 hi);
    foreach (pool[k]) begin
      if (pool[k].st != SFree && pool[k].va >= lo && pool[k].va <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void new_access(int k, longint cycle);
    tlb_access_e acc = is_insn ? AccFetch : (rng.chance(1, 2) ? AccLoad : AccStore);
    int size = is_insn ? 4 : rng.below(4);
    u64 va;
    if (!ctrl.gen_va(acc, size, cycle, va)) return;
    pool[k].st       = SReady;
    pool[k].va       = va;
    pool[k].acc      = acc;
    pool[k].size     = size;
    pool[k].nonspec  = !is_insn && rng.chance(1, 4);
    pool[k].born     = cycle;
    pool[k].n_look   = 0;
    pool[k].squashed = 1'b0;
    pool[k].pin      = 1'b0;
  endfunction

  // A live access of this port waits for the outcome of slot s (the LSU's parked load): its
  // last response was TlbMiss for s, or TlbNeedHead for the fault record in s.
  function bit waits(int s);
    foreach (pool[k]) begin
      if (pool[k].st != SFree && !pool[k].squashed && pool[k].pin && pool[k].pin_slot == s) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Negedge: kill of last cycle's lookup, and this cycle's lookup.
  function tlb_lookup_req_t drive(longint cycle, bit allow, output logic kill);
    tlb_lookup_req_t req = '0;
    prev      = (lat == 1) ? cur : -1;
    cur       = -1;
    prev_kill = (prev >= 0) && rng.chance(kill_pct, 100);
    kill      = prev_kill;
    foreach (pool[k]) begin
      if (pool[k].st == SDelay && pool[k].wake <= cycle) pool[k].st = SReady;
      if (pool[k].st == SFree && !draining && allow && rng.chance(1, 3)) new_access(k, cycle);
      if (pool[k].st != SFree && cycle - pool[k].born > 8000) begin
        tb_fail($sformatf(
                "cyc %0d %s: access va %h %s not done after 8000 cycles (%0d lookups, state %s)",
                cycle,
                name,
                pool[k].va,
                acc_name(
                    pool[k].acc
                ),
                pool[k].n_look,
                pool[k].st.name()
                ));
      end
    end
    if (!allow || !rng.chance(issue_pct, 100)) return req;
    foreach (pool[k]) begin
      if (pool[k].st == SReady && (cur < 0 || pool[k].born < pool[cur].born || rng.chance(
              1, 4
          ))) begin
        cur = k;
      end
    end
    if (cur < 0) return req;
    if (lat == 1 ? prev >= 0 : last_issue == cycle - 1) n_b2b++;
    last_issue   = cycle;
    pool[cur].st = SLookup;
    pool[cur].n_look++;
    n_lookups++;
    req.valid   = 1'b1;
    req.vaddr   = pool[cur].va;
    req.access  = pool[cur].acc;
    req.size    = 3'(pool[cur].size);
    req.nonspec = pool[cur].nonspec;
    if (lat == 0) begin
      // Combinational port: the response of this lookup comes in this cycle.
      prev      = cur;
      cur       = -1;
      prev_kill = rng.chance(kill_pct, 100);
      kill      = prev_kill;
    end
    return req;
  endfunction

  function string acc_str(acc_t a, mmu_tb_ctrl c);
    return $sformatf(
        "%s va %h %s size %0d nonspec %0d (%s)",
        name,
        a.va,
        acc_name(
            a.acc
        ),
        a.size,
        a.nonspec,
        c.ctrl_str()
    );
  endfunction

  function void done(int k, longint cycle);
    pool[k].st = SFree;
    n_done++;
    last_done = cycle;
  endfunction

  function void check_rsp(longint cycle, tlb_lookup_rsp_t rsp, mmu_ctrl_t c);
    acc_t a = pool[prev];
    xlat_t e = model.lookup(a.va, a.acc, a.size, c, a.nonspec);
    bit final_only = !e.translated || e.reason == RsnNonCanon;
    string what = $sformatf("cyc %0d %s", cycle, acc_str(a, ctrl));
    string exp = e.fault ? $sformatf(
        "expected %s (%s)", e.cause.name(), e.reason.name()
    ) : $sformatf(
        "expected pa %h (level %0d, leaf %h at %h)", e.pa, e.level, e.leaf, e.leaf_addr
    );
    if (traced(a.va)) begin
      $display("trace %s: status %s cause %s pa %h slot %0d; %s", what, rsp.status.name(),
               rsp.cause.name(), rsp.pa, rsp.slot, exp);
    end
    if (!rsp.valid) tb_fail($sformatf("%s: no response", what));
    pool[prev].pin = 1'b0;
    if (int'(rsp.status) < 5) n_status[rsp.status]++;
    unique case (rsp.status)
      TlbHit: begin
        if (e.fault || u64'(rsp.pa) != e.pa) begin
          tb_fail($sformatf("%s: %s, got TlbHit pa %h", what, exp, rsp.pa));
        end
        if (e.translated && (!e.leaf[PteA] || (a.acc == AccStore && !e.leaf[PteD]))) begin
          tb_fail($sformatf(
                  "%s: TlbHit but the leaf %h at %h has A or D clear in memory",
                  what,
                  e.leaf,
                  e.leaf_addr
                  ));
        end
        n_hit[e.translated?e.level : 3]++;
        if (e.translated) ctrl.note_hit(a.va);
        if (!a.squashed) done(prev, cycle);
      end
      TlbFault: begin
        if (!e.fault || rsp.cause != e.cause) begin
          tb_fail($sformatf("%s: %s, got TlbFault %s", what, exp, rsp.cause.name()));
        end
        n_fault[int'(e.reason)]++;
        if (!a.squashed) done(prev, cycle);
      end
      TlbMiss, TlbMissFull: begin
        if (final_only) tb_fail($sformatf("%s: %s, got %s", what, exp, rsp.status.name()));
        if (rsp.status == TlbMiss && int'(rsp.slot) >= int'(num_slots)) begin
          tb_fail($sformatf("%s: TlbMiss slot %0d", what, rsp.slot));
        end
        pool[prev].st = rsp.status == TlbMiss ? SWaitSlot : SWaitFree;
        pool[prev].wake = cycle;
        pool[prev].slot = int'(rsp.slot);
        pool[prev].pin = rsp.status == TlbMiss;
        pool[prev].pin_slot = int'(rsp.slot);
      end
      TlbNeedHead: begin
        // A speculative store to a page with D clear that it may write, or a speculative data
        // access whose walk faulted (the fault record is kept for the access at the ROB head).
        bit d_case = a.acc == AccStore && c.adue && !(e.fault && e.walk_fault);
        bit rec_case = !is_insn && e.fault && e.walk_fault;
        if (a.nonspec || final_only || !(d_case || rec_case)) begin
          tb_fail($sformatf("%s: %s, got TlbNeedHead", what, exp));
        end
        pool[prev].nonspec  = 1'b1;
        pool[prev].st       = SDelay;
        pool[prev].pin      = rec_case;
        pool[prev].pin_slot = int'(rsp.slot);
        pool[prev].wake     = cycle + longint'(rng.below(6));
      end
      default: tb_fail($sformatf("%s: status %0d", what, rsp.status));
    endcase
    if (a.squashed) pool[prev].st = SFree;
  endfunction

  // Negedge + 1: response to last cycle's lookup, and the slot levels.
  function void sample (longint cycle, tlb_lookup_rsp_t rsp, tlb_status_t st, mmu_ctrl_t c);
    if (prev >= 0) begin
      if (prev_kill) begin
        n_killed++;
        pool[prev].st   = pool[prev].squashed ? SFree : SDelay;
        pool[prev].wake = cycle + longint'(rng.below(4));
      end else begin
        check_rsp(cycle, rsp, c);
      end
    end
    foreach (pool[k]) begin
      if (pool[k].st == SWaitSlot && !st.slot_busy[pool[k].slot]) pool[k].st = SReady;
      if (pool[k].st == SWaitFree && st.slot_free) pool[k].st = SReady;
      // Slots held by fault records are reclaimed only by an access at the ROB head: a data
      // access that waited long has reached the head (the LSU refetches it until then).
      if (pool[k].st == SWaitFree && !is_insn && cycle - pool[k].wake > 200) begin
        pool[k].nonspec = 1'b1;
        pool[k].st      = SReady;
      end
    end
  endfunction
endclass
