// safety_tb_model: cycle-level reference model of elm_safety in the core clock domain, written
// from doc/units/safety.rst ("Records", "CSRs", "Fault injection", "Bus response timeout",
// "Fault outputs and acknowledge", "Precise hardware-error request", "Safe-state sequencing").
//
// step() advances the model over one rising edge of the core clock with the inputs of the
// cycle that ends there; the state then equals the unit's registers in the next cycle. The
// watchdog expiry pulse enters as an input (wdt_pulse): the environment aligns it with the
// cycle in which the unit's expiry flag rises and checks that cycle against the bounds of the
// "Commit watchdog" section (safety_tb_wdt_bounds).
//
// Where the specification leaves a cycle open, the model keeps the value unknown for the few
// cycles concerned and compares nothing there:
// - an event that joins a waiting one (pending register full) raises its fault output and the
//   merged flag at one of the edges ending cycles d, d + 1 or d + 2; an acknowledge edge or
//   msafeclr in that window leaves the value unknown until the next definite set or clear;
// - a status flag set and cleared by msafeclr at the same edge;
// - FIRED after a write of msafeinj with ARM = 0 ("reads 1 until ARM is written again");
// - msafestat[15] in a cycle in which the request changes.
// Stimulus the specification does not define is reported by error_msg (an injection fire and a
// msafeinj write at the same edge, bus idle falling in SafeGranted).
class safety_tb_model;
  int unsigned num_ports;
  int unsigned num_src;
  int unsigned src_timeout;
  int unsigned src_wberr;

  // Records, pending registers, update register, arbiter priority
  tb_record_t rec[NumRecords];
  bit pend_v[TbMaxSrc];
  tb_event_t pend[TbMaxSrc];
  bit upd_v;
  tb_event_t upd;
  bit [TbMaxSrc-1:0] rr_mask;

  // Status flags and the clear command register
  tb_flag_t overflow;
  tb_flag_t dropped;
  tb_flag_t wdt_exp;
  int unsigned drop_win;
  bit drop_win_clr;
  logic [10:0] clr_q;

  // Fault outputs (unknown windows after dropped events) and registered acknowledges
  tb_flag_t fault[3];
  int unsigned fwin[3];
  bit fwin_ack[3];
  bit ack_q[3];

  // Hardware-error request. hw_v: a request is held (msafestat[11]); hw_uop: it is a register
  // read's (a commit flush, or a mispredict of a branch in hw_mask, ends it); hw_mask: the
  // unresolved branches of its oldest reader; shown to commit while held with hw_mask zero.
  bit hw_v;
  bit hw_uop;
  br_mask_t hw_mask;
  logic [63:0] hw_tval;

  // CSR registers
  logic [2:0] sel;
  bit inj_arm;
  bit inj_dbl;
  tb_flag_t inj_fired;
  logic [3:0] inj_id;
  logic [7:0] inj_b0;
  logic [7:0] inj_b1;
  // Register-file injection (msafeinjx, msafeinjf)
  bit rfi_arm[NumRfInj];
  bit rfi_dbl[NumRfInj];
  tb_flag_t rfi_fired[NumRfInj];
  logic [7:0] rfi_reg[NumRfInj];
  logic [7:0] rfi_b0[NumRfInj];
  logic [7:0] rfi_b1[NumRfInj];
  logic [15:0] bto;
  logic [31:0] wdt;
  bit ctl_fs;

  // Safe state
  bit fatal_latch;
  tb_safe_e st;
  bit q_first;
  int unsigned idle_run;
  bit req_prev;

  // Stimulus the specification leaves undefined (the environment stops on it)
  string error_msg;
  string note;  // what the last update did (trace)

  // Statistics
  int unsigned n_upd;
  int unsigned n_alloc;
  int unsigned n_match;
  int unsigned n_overflow;
  int unsigned n_merge;
  int unsigned n_sat;
  int unsigned n_sev_raise;
  int unsigned n_clear_excl;  // updates that skipped a record being cleared
  int unsigned n_csr_wr;
  int unsigned n_inj_fire;
  int unsigned n_hw_req;
  int unsigned n_hw_req_rf;  // requests of a register read
  int unsigned n_hw_flush_drop;  // a register read's request ended by a flush
  int unsigned n_hw_flush_kept;  // a request of no instruction that a flush left waiting
  int unsigned n_hw_flush_ignored;  // register-file trap events in a flush cycle (no request)
  int unsigned n_hw_br_ignored;  // register-file trap events killed by their cycle's mispredict
  int unsigned n_hw_wait;  // requests set with an unresolved reader branch
  int unsigned n_hw_shown_late;  // held requests shown once their last reader branch resolved
  int unsigned n_hw_br_drop;  // register-read requests ended by a mispredict of a held branch
  int unsigned n_hw_br_other;  // mispredicts of another branch while a request waits (kept)
  int unsigned n_hw_merge;  // register-file events ANDed into a held register read's request
  int unsigned n_hw_merge_cut;  // ... that removed a branch from the held mask
  int unsigned n_hw_kept_conv;  // waiting register-read requests made unconditional
  int unsigned n_fatal_latch;
  int unsigned n_grant;

  function new(int unsigned ports);
    num_ports   = ports;
    num_src     = ports + 3;
    src_timeout = ports;
    src_wberr   = ports + 1;
    reset();
  endfunction

  // Reset values of doc/units/safety.rst (msafectl = 1, everything else 0).
  function void reset();
    for (int r = 0; r < NumRecords; r++) rec[r] = '{valid: 0, sev: SevNone, default: 0};
    for (int s = 0; s < TbMaxSrc; s++) begin
      pend_v[s] = 0;
      pend[s]   = '{sev: SevNone, first_sev: SevNone, default: 0};
    end
    upd_v        = 0;
    upd          = '{sev: SevNone, first_sev: SevNone, default: 0};
    rr_mask      = '0;
    overflow     = '{0, 0};
    dropped      = '{0, 0};
    wdt_exp      = '{0, 0};
    drop_win     = 0;
    drop_win_clr = 0;
    clr_q        = '0;
    for (int l = 0; l < 3; l++) begin
      fault[l]    = '{0, 0};
      fwin[l]     = 0;
      fwin_ack[l] = 0;
      ack_q[l]    = 0;
    end
    hw_v      = 0;
    hw_uop    = 0;
    hw_mask   = '0;
    hw_tval   = '0;
    sel       = '0;
    inj_arm   = 0;
    inj_dbl   = 0;
    inj_fired = '{0, 0};
    inj_id    = '0;
    inj_b0    = '0;
    inj_b1    = '0;
    for (int f = 0; f < NumRfInj; f++) begin
      rfi_arm[f]   = 0;
      rfi_dbl[f]   = 0;
      rfi_fired[f] = '{0, 0};
      rfi_reg[f]   = '0;
      rfi_b0[f]    = '0;
      rfi_b1[f]    = '0;
    end
    bto         = '0;
    wdt         = '0;
    ctl_fs      = 1;
    fatal_latch = 0;
    st          = TbSafeRun;
    q_first     = 0;
    idle_run    = 0;
    req_prev    = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Normalized events of the inputs
  // ---------------------------------------------------------------------------------------------
  function bit src_event(stim_t in, bit wdt_pulse, int unsigned s, output tb_event_t e);
    e = '{sev: SevNone, first_sev: SevNone, default: 0};
    if (s < num_ports) begin
      e.sev  = arr_sev(in.arr[s]);
      e.src  = in.arr[s].src;
      e.addr = in.arr[s].err.addr;
      e.syn  = in.arr[s].err.syndrome;
      return in.arr[s].err.valid;
    end
    if (s == src_timeout) begin
      e.sev  = SevUncorrected;
      e.src  = SrcBusTimeout;
      e.addr = in.bto_ev.addr;
      e.syn  = {1'b0, in.bto_ev.write, in.bto_ev.port, in.bto_ev.id};
      return in.bto_ev.valid;
    end
    if (s == src_wberr) begin
      e.sev  = SevUncorrected;
      e.src  = SrcBusWrErr;
      e.addr = in.wb_addr;
      return in.wb_err;
    end
    e.sev = SevFatal;
    e.src = SrcWatchdog;
    return wdt_pulse;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // CSR decode and read
  // ---------------------------------------------------------------------------------------------
  function bit csr_illegal(logic [11:0] addr, logic write);
    if (addr > CsrLastImpl) return 1;
    if (write && (addr == CsrSafeStat || addr == CsrSafeInfo || addr == CsrSafeAddr)) return 1;
    return 0;
  endfunction

  function logic [63:0] stat_value();
    logic [63:0] v = '0;
    for (int r = 0; r < NumRecords; r++) v[r] = rec[r].valid;
    v[8]  = overflow.val;
    v[9]  = dropped.val;
    v[10] = wdt_exp.val;
    v[11] = hw_v;
    v[12] = fault[LvlCorr].val;
    v[13] = fault[LvlUncorr].val;
    v[14] = fault[LvlFatal].val;
    v[15] = req_prev;
    v[16] = (st == TbSafeGranted);
    v[17] = fatal_latch;
    return v;
  endfunction

  function logic [63:0] inj_value();
    logic [63:0] v = '0;
    v[0]     = inj_arm;
    v[1]     = inj_dbl;
    v[2]     = inj_fired.val;
    v[11:8]  = inj_id;
    v[23:16] = inj_b0;
    v[31:24] = inj_b1;
    return v;
  endfunction

  // msafeinjx (f = 0) and msafeinjf (f = 1): the msafeinj layout with the register in [15:8].
  function logic [63:0] rf_inj_value(int f);
    logic [63:0] v = '0;
    v[0]     = rfi_arm[f];
    v[1]     = rfi_dbl[f];
    v[2]     = rfi_fired[f].val;
    v[15:8]  = rfi_reg[f];
    v[23:16] = rfi_b0[f];
    v[31:24] = rfi_b1[f];
    return v;
  endfunction

  // Register value at addr (the old value of an access).
  function logic [63:0] csr_value(logic [11:0] addr);
    logic [63:0] v = '0;
    tb_record_t r = rec[sel];
    unique case (addr)
      CsrSafeStat: v = stat_value();
      CsrSafeClr:  v = '0;
      CsrSafeSel:  v[2:0] = sel;
      CsrSafeInfo: begin
        if (r.valid) begin
          v[0]     = 1'b1;
          v[3:2]   = r.sev;
          v[12:8]  = r.src;
          v[23:16] = r.syn;
          v[47:32] = 16'(r.count);
        end
      end
      CsrSafeAddr: if (r.valid) v[PAddrWidth-1:0] = r.addr;
      CsrSafeInj:  v = inj_value();
      CsrSafeBto:  v[15:0] = bto;
      CsrSafeWdt:  v[31:0] = wdt;
      CsrSafeCtl:  v[0] = ctl_fs;
      CsrSafeInjX: v = rf_inj_value(0);
      CsrSafeInjF: v = rf_inj_value(1);
      default:     v = '0;
    endcase
    return v;
  endfunction

  // The bits of csr_value that the model knows in this cycle (cur_req: the request now).
  function logic [63:0] csr_care(logic [11:0] addr, bit cur_req);
    logic [63:0] care = '1;
    if (addr == CsrSafeStat) begin
      if (overflow.unk) care[8] = 0;
      if (dropped.unk) care[9] = 0;
      if (wdt_exp.unk) care[10] = 0;
      for (int l = 0; l < 3; l++) if (fault[l].unk) care[12+l] = 0;
      if (cur_req != req_prev) care[15] = 0;
    end
    if (addr == CsrSafeInj && inj_fired.unk) care[2] = 0;
    if (addr == CsrSafeInjX && rfi_fired[0].unk) care[2] = 0;
    if (addr == CsrSafeInjF && rfi_fired[1].unk) care[2] = 0;
    if (addr > CsrLastImpl) care = '0;
    return care;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected outputs in the current cycle
  // ---------------------------------------------------------------------------------------------
  function inj_req_t inj_exp(logic [InjIdWidth-1:0] k);
    inj_req_t q;
    q.arm         = inj_arm && (inj_id == k);
    q.bit0        = inj_b0;
    q.double_flip = inj_dbl;
    q.bit1        = inj_b1;
    return q;
  endfunction

  function rf_inj_req_t rf_inj_exp(int f);
    rf_inj_req_t q;
    q.arm         = rfi_arm[f];
    q.preg        = rfi_reg[f];
    q.bit0        = rfi_b0[f];
    q.double_flip = rfi_dbl[f];
    q.bit1        = rfi_b1[f];
    return q;
  endfunction

  // hw_err_req_o.valid: a request is held and its oldest reader is under no unresolved branch.
  function bit hw_shown();
    return hw_v && (hw_mask == '0);
  endfunction

  function bit halt_exp();
    return st != TbSafeRun;
  endfunction

  function bit grant_exp();
    return st == TbSafeGranted;
  endfunction

  // Round-robin selection in the current cycle: the lowest pending source above the last
  // selected one, else the lowest pending source; -1 when none is pending.
  function int sel_now();
    int r;
    r = -1;
    for (int s = int'(num_src) - 1; s >= 0; s--) if (pend_v[s]) r = s;
    for (int s = int'(num_src) - 1; s >= 0; s--) if (pend_v[s] && rr_mask[s]) r = s;
    return r;
  endfunction

  function bit pend_any();
    for (int s = 0; s < int'(num_src); s++) if (pend_v[s]) return 1;
    return 0;
  endfunction

  function bit fwin_open();
    return fwin[0] != 0 || fwin[1] != 0 || fwin[2] != 0;
  endfunction

  // A fatal event is on its way to the records (it may still latch the safe-state request).
  function bit fatal_in_flight();
    if (upd_v && upd.sev == SevFatal) return 1;
    for (int s = 0; s < int'(num_src); s++) if (pend_v[s] && pend[s].sev == SevFatal) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One rising edge of the core clock
  // ---------------------------------------------------------------------------------------------
  function tb_flag_t flag_next(tb_flag_t f, bit set, bit clr);
    if (set && clr) return '{val: 1, unk: 1};
    if (set) return '{val: 1, unk: 0};
    if (clr) return '{val: 0, unk: 0};
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Branch resolution ("Precise hardware-error request"): a mispredict squashes the readers whose
  // mask has its branch; a resolution clears that branch's bit from every mask.
  // ---------------------------------------------------------------------------------------------
  function bit br_squashes(br_mask_t mask, br_update_t u);
    return u.valid && u.mispredict && mask[u.br_tag];
  endfunction

  function br_mask_t br_resolved(br_mask_t mask, br_update_t u);
    br_mask_t r = mask;
    if (u.valid) r[u.br_tag] = 1'b0;
    return r;
  endfunction

  function void step(stim_t in, bit wdt_pulse);
    bit               ack_edge     [3];
    bit               set_fault    [3];
    bit               drop_lvl     [3];
    bit               set_ov;
    bit               any_drop;
    bit               latch_d;
    int               sel_src;
    tb_event_t        ev;
    bit               ev_v;
    bit               req;
    bit               wr;
    logic      [63:0] old;
    logic      [63:0] nv;
    logic      [31:0] unused_nv_hi;
    int               m;
    int               f;

    for (int l = 0; l < 3; l++) begin
      ack_edge[l]  = in.ack[l] && !ack_q[l];
      set_fault[l] = 0;
      drop_lvl[l]  = 0;
    end
    set_ov = 0;
    any_drop = 0;
    latch_d = fatal_latch;

    // Update register against the records; records being cleared take no part.
    note = "";
    if (upd_v) begin
      n_upd++;
      m = -1;
      f = -1;
      for (int r = 0; r < NumRecords; r++) begin
        if (clr_q[r] && rec[r].valid && rec[r].src == upd.src && rec[r].addr == upd.addr) begin
          n_clear_excl++;
        end
        if (!clr_q[r] && rec[r].valid && rec[r].src == upd.src && rec[r].addr == upd.addr) begin
          if (m >= 0) error_msg = "model: two records match one event";
          m = r;
        end
      end
      for (int r = NumRecords - 1; r >= 0; r--) begin
        if (!clr_q[r] && !rec[r].valid) f = r;
      end
      if (m >= 0) begin
        n_match++;
        if (rec[m].count + upd.cnt > 65535) n_sat++;
        rec[m].count = (rec[m].count + upd.cnt > 65535) ? 65535 : rec[m].count + upd.cnt;
        if (upd.sev > rec[m].sev) begin
          rec[m].sev = upd.sev;
          n_sev_raise++;
        end
        rec[m].syn = upd.syn;
        note = $sformatf("match %0d", m);
      end else if (f >= 0) begin
        n_alloc++;
        note = $sformatf("alloc %0d", f);
        rec[f] = '{
            valid: 1,
            sev: upd.sev,
            src: upd.src,
            addr: upd.addr,
            syn: upd.syn,
            count: upd.cnt
        };
      end else begin
        n_overflow++;
        set_ov = 1;
        note   = "overflow";
      end
      // The update raises the output of the event that loaded the pending register; every
      // event that joined it raised its own output when it was captured.
      set_fault[sev_lvl(upd.first_sev)] = 1;
      if (upd.first_sev == SevFatal && ctl_fs) begin
        if (!fatal_latch) n_fatal_latch++;
        latch_d = 1;
      end
    end
    for (int r = 0; r < NumRecords; r++) if (clr_q[r]) rec[r].valid = 0;

    sel_src = sel_now();
    upd_v   = (sel_src >= 0);
    if (sel_src >= 0) begin
      upd = pend[sel_src];
      for (int s = 0; s < TbMaxSrc; s++) rr_mask[s] = (s > sel_src);
    end

    // Pending registers: load with count 1 when empty or selected now; otherwise the event joins
    // the waiting one (count + 1, saturating; the higher severity for the record; the waiting
    // event's address and syndrome), sets the merged flag and raises its own severity's fault
    // output; a joining fatal event with FATAL_SAFE latches the safe-state request at once.
    for (int s = 0; s < int'(num_src); s++) begin
      ev_v = src_event(in, wdt_pulse, s, ev);
      if (ev_v && (!pend_v[s] || sel_src == s)) begin
        pend_v[s] = 1;
        pend[s] = ev;
        pend[s].first_sev = ev.sev;
        pend[s].cnt = 1;
      end else if (ev_v) begin
        n_merge++;
        any_drop = 1;
        drop_lvl[sev_lvl(ev.sev)] = 1;
        if (pend[s].cnt < 65535) pend[s].cnt++;
        if (ev.sev > pend[s].sev) pend[s].sev = ev.sev;
        if (ev.sev == SevFatal && ctl_fs) begin
          if (!latch_d) n_fatal_latch++;
          latch_d = 1;
        end
      end else if (sel_src == s) begin
        pend_v[s] = 0;
      end
    end

    // Status flags
    overflow = flag_next(overflow, set_ov, clr_q[ClrOverflowBit]);
    wdt_exp  = flag_next(wdt_exp, wdt_pulse, clr_q[ClrWdtBit]);
    if (any_drop && drop_win == 0) drop_win_clr = 0;
    if (any_drop) drop_win = 3;
    if (drop_win > 0) begin
      if (clr_q[ClrMergedBit]) drop_win_clr = 1;
      drop_win--;
      dropped = '{val: 1, unk: 1};
      if (drop_win == 0) dropped = '{val: 1, unk: drop_win_clr};
    end else begin
      dropped = flag_next(dropped, 0, clr_q[ClrMergedBit]);
    end

    // Fault outputs: set by an update (or a joining event), cleared by an acknowledge edge; a set
    // at the edge of the acknowledge wins.
    for (int l = 0; l < 3; l++) begin
      if (drop_lvl[l] && fwin[l] == 0) fwin_ack[l] = 0;
      if (drop_lvl[l]) fwin[l] = 3;
      if (fwin[l] > 0) begin
        if (ack_edge[l]) fwin_ack[l] = 1;
        fwin[l]--;
        fault[l] = '{val: 1, unk: 1};
        if (fwin[l] == 0) fault[l] = '{val: 1, unk: fwin_ack[l]};
      end else if (set_fault[l]) begin
        fault[l] = '{val: 1, unk: 0};
      end else if (ack_edge[l]) begin
        fault[l] = '{val: 0, unk: 0};
      end
      ack_q[l] = in.ack[l];
    end

    // Hardware-error request: the lowest port with an uncorrectable trapping event sets it when
    // none is held, or in the cycle that ends the held one. It ends at the acknowledge. A
    // register read's request (an event of source 8 or 9: it belongs to the micro-op that read
    // the register) follows its oldest reader: it holds the reader's branch mask with this
    // cycle's resolution applied, is shown to commit only while that mask is zero, and also
    // ends at the commit flush or at a mispredict of a branch in the held mask, which squash
    // the reader. A register-file event in the flush cycle, or whose mask has this cycle's
    // mispredicted branch, sets no request (its reader is squashed). A later register-file
    // event while a register read's request is held ANDs its mask into the held one. Any other
    // trapping event belongs to no instruction and is kept until its own trap: a request it
    // sets, or one it finds held (its tval stays), is not ended by a squash and has mask zero.
    begin
      bit              trap_v;
      bit              kept_ev;
      bit              rf_any;
      bit              rf_ev;
      bit              br_drop;
      bit              ends;
      bit              was_waiting;
      br_mask_t        rf_mask;
      br_mask_t        held;
      logic     [63:0] trap_a;
      trap_v  = 0;
      kept_ev = 0;
      rf_any  = 0;
      rf_mask = '1;
      trap_a  = '0;
      if (in.hw_ack && !hw_shown()) error_msg = "stimulus: hw_err_ack_i with no request shown";
      for (int p = int'(num_ports) - 1; p >= 0; p--) begin
        if (in.arr[p].err.valid && in.arr[p].err.uncorrectable && in.arr[p].trap) begin
          rf_ev = (in.arr[p].src == SrcIntPrf) || (in.arr[p].src == SrcFpPrf);
          if (rf_ev && in.flush) begin
            n_hw_flush_ignored++;
          end else if (rf_ev && br_squashes(in.br_mask[p], in.br_upd)) begin
            n_hw_br_ignored++;
          end else begin
            trap_v = 1;
            trap_a = 64'(in.arr[p].err.addr);
            if (rf_ev) begin
              rf_any  = 1;
              rf_mask = rf_mask & br_resolved(in.br_mask[p], in.br_upd);
            end else begin
              kept_ev = 1;
            end
          end
        end
      end
      was_waiting = hw_v && (hw_mask != '0);
      br_drop = hw_v && hw_uop && br_squashes(hw_mask, in.br_upd);
      ends = hw_v && (in.hw_ack || (hw_uop && (in.flush || br_drop)));
      if (hw_v && in.flush && !in.hw_ack) begin
        if (hw_uop) n_hw_flush_drop++;
        else n_hw_flush_kept++;
      end
      if (hw_v && !in.hw_ack && !in.flush && br_drop) n_hw_br_drop++;
      if (was_waiting && in.br_upd.valid && in.br_upd.mispredict && !br_drop) n_hw_br_other++;
      if (trap_v && (!hw_v || ends)) begin
        hw_v    = 1;
        hw_uop  = !kept_ev;
        hw_mask = kept_ev ? '0 : rf_mask;
        hw_tval = trap_a;
        n_hw_req++;
        if (!kept_ev) n_hw_req_rf++;
        if (hw_mask != '0) n_hw_wait++;
      end else if (ends) begin
        hw_v    = 0;
        hw_uop  = 0;
        hw_mask = '0;
      end else if (hw_v && kept_ev) begin
        if (hw_uop && was_waiting) n_hw_kept_conv++;
        hw_uop  = 0;
        hw_mask = '0;
      end else if (hw_v) begin
        held = br_resolved(hw_mask, in.br_upd);
        if (rf_any && hw_uop) begin
          n_hw_merge++;
          if ((held & rf_mask) != held) n_hw_merge_cut++;
        end
        hw_mask = rf_any ? (held & rf_mask) : held;
        if (was_waiting && hw_mask == '0) n_hw_shown_late++;
      end
    end

    // Safe-state sequencer (request of this cycle: the input level or the latched fatal).
    req = in.safe_req || fatal_latch;
    unique case (st)
      TbSafeRun: begin
        if (req) begin
          st       = TbSafeQuiesce;
          q_first  = 1;
          idle_run = 0;
        end
      end
      TbSafeQuiesce: begin
        if (!req) begin
          st = TbSafeRun;
        end else if (q_first) begin
          q_first  = 0;
          idle_run = 0;
        end else if (in.bus_idle) begin
          idle_run++;
          if (idle_run >= 2) begin
            st = TbSafeGranted;
            n_grant++;
          end
        end else begin
          idle_run = 0;
        end
      end
      default: begin
        if (!req) st = TbSafeRun;
        else if (!in.bus_idle) error_msg = "stimulus: bus_idle_i fell in SafeGranted";
      end
    endcase
    req_prev    = req;
    fatal_latch = latch_d;

    // Injection: the fire input of the armed array clears ARM and sets FIRED.
    wr = in.csr_valid && in.csr_write && !csr_illegal(in.csr_addr, 1'b1);
    if (inj_arm && in.inj_fire[inj_id]) begin
      if (wr && in.csr_addr == CsrSafeInj) begin
        error_msg = "stimulus: injection fire and msafeinj write at the same edge (unspecified)";
      end
      inj_arm   = 0;
      inj_fired = '{val: 1, unk: 0};
      n_inj_fire++;
    end

    for (int f = 0; f < NumRfInj; f++) begin
      if (rfi_arm[f] && in.rf_inj_fire[f]) begin
        if (wr && in.csr_addr == ((f == 0) ? CsrSafeInjX : CsrSafeInjF)) begin
          error_msg = "stimulus: register-file fire and its CSR write at the same edge";
        end
        rfi_arm[f]   = 0;
        rfi_fired[f] = '{val: 1, unk: 0};
        n_inj_fire++;
      end
    end

    // CSR write: read-modify-write of the old value, applied at the end of the access cycle;
    // msafeclr is registered and applied at the next edge.
    clr_q = '0;
    if (wr) begin
      n_csr_wr++;
      old = csr_value(in.csr_addr);
      unique case (in.csr_op)
        CsrRw:   nv = in.csr_wdata;
        CsrRs:   nv = old | in.csr_wdata;
        default: nv = old & ~in.csr_wdata;
      endcase
      unused_nv_hi = nv[63:32];
      unique case (in.csr_addr)
        CsrSafeClr: clr_q = nv[10:0];
        CsrSafeSel: sel = nv[2:0];
        CsrSafeInj: begin
          if (nv[0]) inj_fired = '{val: 0, unk: 0};
          else if (inj_fired.val || inj_fired.unk) inj_fired = '{val: 1, unk: 1};
          inj_arm = nv[0];
          inj_dbl = nv[1];
          inj_id  = nv[11:8];
          inj_b0  = nv[23:16];
          inj_b1  = nv[31:24];
        end
        CsrSafeInjX, CsrSafeInjF: begin
          int f;
          f = (in.csr_addr == CsrSafeInjX) ? 0 : 1;
          if (nv[0]) rfi_fired[f] = '{val: 0, unk: 0};
          else if (rfi_fired[f].val || rfi_fired[f].unk) rfi_fired[f] = '{val: 1, unk: 1};
          rfi_arm[f] = nv[0];
          rfi_dbl[f] = nv[1];
          rfi_reg[f] = nv[15:8];
          rfi_b0[f]  = nv[23:16];
          rfi_b1[f]  = nv[31:24];
        end
        CsrSafeBto: bto = nv[15:0];
        CsrSafeWdt: wdt = (nv[31:0] != 0 && nv[31:0] < WdtMinTimeout) ? WdtMinTimeout : nv[31:0];
        CsrSafeCtl: ctl_fs = nv[0];
        default: ;
      endcase
    end
  endfunction
endclass
