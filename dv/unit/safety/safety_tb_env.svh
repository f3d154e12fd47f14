// safety_tb_env: drives elm_safety one core cycle at a time and compares every output with the
// reference model in every cycle.
//
// tick(): drives the inputs of the current cycle DriveDelay ps after the rising edge, compares
// the outputs CheckDelay ps later (the CSR answer is combinational), waits for the next edge,
// steps the model with the inputs just sampled, then lets the background generators choose
// the next cycle's inputs. A test changes env.in (or the level variables) between ticks.
//
// Background generators (each enabled by a knob): random events on every error port, the bus
// timeout and the write-back error (with bursts that fill the pending registers); random CSR
// traffic over the implemented and unimplemented addresses; random acknowledges (pulses,
// levels, held levels); the commit model (retirements, WFI, hardware-error acknowledges while a
// request is shown); commit flushes with register-file events in the flush cycles; branch
// resolution with the readers' branch masks of the register-file events; the array owners of
// injection; the safety manager's safe-state request; the bus-interface model.
// When no CSR access is generated the CSR port reads a rotating address with valid low, which
// the specification makes side-effect free and combinational, so every register is compared
// every few cycles.
//
// Watchdog: the commit model runs in one of three modes. Active keeps every quiet interval
// below the bound that must not expire; Stall stops retirement until the watchdog expires (or
// for a fixed time when it is off); Wfi holds WFI and expects no expiry. In Stall and Wfi the
// CSR port reads msafestat every cycle with valid low; the edge at which its expiry flag rises
// is the expiry, checked against safety_tb_wdt_bounds and fed to the model.
//
// Independent timing check: every event must be followed by its fault output high within 16
// cycles ("within 16 cycles of detection"). A cycle limit stops a hung test.
class safety_tb_env;
  typedef enum int {
    WdtActive,
    WdtStall,
    WdtWfi
  } wdt_mode_e;

  virtual safety_tb_if vif;
  int unsigned num_ports;
  logic [63:0] seed;
  safety_tb_rng rng;
  safety_tb_model m;
  safety_tb_wdt_bounds wb;
  safety_tb_bus bus;
  longint tcore;

  stim_t in;
  stim_t prev;
  longint cycle;
  longint max_cycles;
  csr_rsp_t rsp;  // CSR answer in the last compared cycle
  bit halt_now;
  bit trace;  // +trace: one line per cycle with the inputs and the model's update

  // Levels held across cycles (tests set them directly when the generators are off)
  bit ack_level[3];
  bit safe_req_level;
  bit wfi_level;
  bit retire_level;
  int idle_force;  // -1: bus_idle_i from the bus model, 0 or 1: forced by a test

  // Generator knobs
  bit gen_events;
  int unsigned ev_pct;  // chance of an event per port and cycle (percent)
  int unsigned burst_pct;  // chance per cycle of starting a burst on every source (permille)
  int unsigned unc_pct;  // uncorrectable share (percent)
  int unsigned fatal_pct;  // uncontained share of the uncorrectable (percent)
  int unsigned trap_pct;  // trap share of the uncorrectable (percent)
  bit fatal_with_safe;  // allow fatal events while FATAL_SAFE is set
  int unsigned addr_pool;  // distinct addresses per source (small: many repeats)
  bit gen_csr;
  int unsigned csr_pct;
  bit gen_acks;
  bit gen_hw_ack;
  bit gen_flush;
  int unsigned flush_pct;  // chance of a commit flush per cycle (percent)
  int unsigned flush_ack_pct;  // chance of the trap's flush in the cycle after an acknowledge
  int unsigned rf_ev_pct;  // chance per cycle of a trapping register-file event (percent)
  bit gen_branch;
  int unsigned num_ckpt;  // checkpoints of the configuration (unresolved branches at most)
  int unsigned br_alloc_pct;  // chance per cycle of a new unresolved branch (percent)
  int unsigned br_res_pct;  // chance per cycle of a branch resolution (percent)
  int unsigned br_mis_pct;  // mispredicted share of the resolutions (percent)
  int unsigned br_switch_pm;  // chance per cycle of a change of branch mode (permille)
  bit gen_owner;
  bit gen_safe;
  bit gen_commit;
  int unsigned retire_pct;
  int unsigned stall_pm;  // chance per cycle of a watchdog stall (per 100000)
  int unsigned wfi_pm;  // chance per cycle of a WFI period (per 100000)

  // Generator state
  int unsigned burst_left;
  int unsigned ack_mode[3];
  int unsigned ack_left[3];
  int unsigned safe_left;
  wdt_mode_e wdt_mode;
  longint mode_left;
  bit wdt_fired;
  longint fired_at;
  bit clear_wdt_flag;
  int unsigned rotate;
  int br_live[$];  // tags of the unresolved branches, oldest first
  bit br_free;  // branch mode: masks and broadcasts at random (else as a core makes them)

  // Independent 16-cycle check
  longint lat_cycle[$];
  int unsigned lat_lvl[$];
  longint last_high[3];

  // Statistics
  longint n_checks;
  longint n_csr_checked;
  longint n_csr_illegal;
  longint n_events;
  longint n_ack_edges;
  longint n_wdt_fire;
  longint n_wdt_stall_off;
  longint n_wfi_quiet;
  longint n_resets;
  longint n_br_res;  // branch resolutions driven
  longint n_br_mis;  // mispredicts driven
  longint n_br_free;  // cycles in the free branch mode
  int unsigned n_ev_src[32];

  function new(virtual safety_tb_if bus_if, int unsigned ports, logic [63:0] seed_i,
               longint core_ps, longint tref_min, longint tref_max);
    vif             = bus_if;
    num_ports       = ports;
    seed            = seed_i;
    tcore           = core_ps;
    rng             = new(seed_i);
    trace           = $test$plusargs("trace");
    m               = new(ports);
    wb              = new(tref_min, tref_max, tcore);
    bus             = new(rng);
    max_cycles      = 2_000_000;
    gen_events      = 0;
    ev_pct          = 5;
    burst_pct       = 2;
    unc_pct         = 40;
    fatal_pct       = 10;
    trap_pct        = 30;
    fatal_with_safe = 0;
    addr_pool       = 6;
    gen_csr         = 0;
    csr_pct         = 20;
    gen_acks        = 0;
    gen_hw_ack      = 0;
    gen_flush       = 0;
    flush_pct       = 4;
    flush_ack_pct   = 70;
    rf_ev_pct       = 3;
    gen_branch      = 0;
    num_ckpt        = $bits(br_mask_t);
    br_alloc_pct    = 30;
    br_res_pct      = 25;
    br_mis_pct      = 25;
    br_switch_pm    = 2;
    gen_owner       = 0;
    gen_safe        = 0;
    gen_commit      = 0;
    retire_pct      = 60;
    stall_pm        = 30;
    wfi_pm          = 30;
    bus.open_pct    = 0;
    clear_state();
    in   = idle_stim();
    prev = in;
  endfunction

  function void clear_state();
    for (int l = 0; l < 3; l++) begin
      ack_level[l] = 0;
      ack_mode[l]  = 0;
      ack_left[l]  = 0;
      last_high[l] = -1;
    end
    safe_req_level = 0;
    idle_force     = -1;
    wfi_level      = 0;
    retire_level   = 0;
    burst_left     = 0;
    safe_left      = 0;
    wdt_mode       = WdtActive;
    mode_left      = 0;
    wdt_fired      = 0;
    clear_wdt_flag = 0;
    lat_cycle.delete();
    lat_lvl.delete();
    br_live.delete();
    br_free = 0;
  endfunction

  function void fail(string msg);
    for (int r = 0; r < NumRecords; r++) begin
      $display("  model record %0d: valid %0d sev %0d src %0d addr %h syn %h count %0d", r,
               m.rec[r].valid, m.rec[r].sev, m.rec[r].src, m.rec[r].addr, m.rec[r].syn,
               m.rec[r].count);
    end
    $display("  model msafesel %0d, overflow %0d/%0d dropped %0d/%0d", m.sel, m.overflow.val,
             m.overflow.unk, m.dropped.val, m.dropped.unk);
    $fatal(1, "tb_elm_safety: cycle %0d time %0t ps seed %0d: %s", cycle, $time, seed, msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drive and compare
  // ---------------------------------------------------------------------------------------------
  function void drive();
    vif.csr_req.valid = in.csr_valid;
    vif.csr_req.op    = in.csr_op;
    vif.csr_req.addr  = in.csr_addr;
    vif.csr_req.wdata = in.csr_wdata;
    vif.csr_req.read  = in.csr_read;
    vif.csr_req.write = in.csr_write;
    for (int p = 0; p < TbMaxPorts; p++) begin
      vif.arr_err[p]     = in.arr[p];
      vif.err_br_mask[p] = in.br_mask[p];
    end
    vif.bus_timeout_ev = in.bto_ev;
    vif.wb_err         = in.wb_err;
    vif.wb_err_addr    = in.wb_addr;
    vif.inj_fire       = in.inj_fire;
    vif.rf_inj_fire    = in.rf_inj_fire;
    vif.retire         = in.retire;
    vif.wfi            = in.wfi;
    vif.hw_err_ack     = in.hw_ack;
    vif.flush          = in.flush;
    vif.br_update      = in.br_upd;
    vif.fault_ack      = in.ack;
    vif.safe_req       = in.safe_req;
    vif.bus_idle       = in.bus_idle;
  endfunction

  function void cmp(string what, logic [63:0] got, logic [63:0] exp);
    if (got !== exp) fail($sformatf("%s: expected %h, got %h", what, exp, got));
  endfunction

  function void check();
    logic [63:0] exp;
    logic [63:0] care;
    bit          ill;
    bit          cur_req;
    n_checks++;
    rsp     = vif.csr_rsp;
    cur_req = in.safe_req || m.fatal_latch;
    ill     = m.csr_illegal(in.csr_addr, in.csr_write);
    cmp($sformatf("csr_rsp_o.illegal (addr %h write %0d)", in.csr_addr, in.csr_write),
        64'(rsp.illegal), 64'(ill));
    if (!ill) begin
      exp  = m.csr_value(in.csr_addr);
      care = m.csr_care(in.csr_addr, cur_req);
      cmp($sformatf("csr_rsp_o.rdata of %h (bits compared %h)", in.csr_addr, care),
          rsp.rdata & care, exp & care);
      n_csr_checked++;
    end else begin
      n_csr_illegal++;
    end
    for (int l = 0; l < 3; l++) begin
      if (!m.fault[l].unk)
        cmp($sformatf("fault output %0d", l), 64'(vif.fault[l]), 64'(m.fault[l].val));
      if (vif.fault[l]) last_high[l] = cycle;
    end
    cmp("hw_err_req_o.valid", 64'(vif.hw_err_req.valid), 64'(m.hw_shown()));
    if (m.hw_shown()) cmp("hw_err_req_o.tval", vif.hw_err_req.tval, m.hw_tval);
    for (int k = 0; k < NumInjArrays; k++) begin
      cmp($sformatf("inj_o[%0d]", k), 64'(vif.inj[k]), 64'(m.inj_exp(InjIdWidth'(k))));
    end
    for (int f = 0; f < NumRfInj; f++) begin
      cmp($sformatf("rf_inj_o[%0d]", f), 64'(vif.rf_inj[f]), 64'(m.rf_inj_exp(f)));
    end
    cmp("bus_timeout_o", 64'(vif.bus_timeout), 64'(m.bto));
    cmp("core_halt_o", 64'(vif.core_halt), 64'(m.halt_exp()));
    cmp("bus_quiesce_o", 64'(vif.bus_quiesce), 64'(m.halt_exp()));
    cmp("safe_state_grant_o", 64'(vif.safe_grant), 64'(m.grant_exp()));
    if (vif.safe_grant && idle_force < 0 && !bus.idle())
      fail("safe state granted with a bus transaction open");
    halt_now = vif.core_halt;
    // Every event of cycle d has its fault output high in some cycle of d + 1 .. d + 16.
    while (lat_cycle.size() > 0 && lat_cycle[0] + 16 <= cycle) begin
      if (last_high[lat_lvl[0]] < lat_cycle[0] + 1) begin
        fail($sformatf(
             "fault output %0d not raised within 16 cycles of the event in cycle %0d",
             lat_lvl[0],
             lat_cycle[0]
             ));
      end
      void'(lat_cycle.pop_front());
      void'(lat_lvl.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------------
  task tick();
    #(DriveDelay - 1);
    drive();
    #(CheckDelay);
    check();
    prev = in;
    @(posedge vif.clk);
    #1;
    edge_update();
    cycle++;
    if (cycle > max_cycles) fail("cycle limit reached (test hangs)");
    in = idle_stim();
    generate_inputs();
  endtask

  task ticks(int unsigned n);
    repeat (n) tick();
  endtask

  function void edge_update();
    bit     pulse;
    bit     first_q;
    longint now;
    now   = $time;
    pulse = 0;
    if (prev.csr_addr == CsrSafeStat && !prev.csr_write && vif.csr_rsp.rdata[10] &&
        !m.wdt_exp.val && !m.wdt_exp.unk && !m.clr_q[ClrWdtBit]) begin
      pulse = 1;
      wdt_expiry(now);
    end
    for (int p = 0; p < int'(num_ports); p++) begin
      if (prev.arr[p].err.valid) begin
        lat_cycle.push_back(cycle);
        lat_lvl.push_back(sev_lvl(arr_sev(prev.arr[p])));
        n_ev_src[prev.arr[p].src]++;
        n_events++;
      end
    end
    if (prev.bto_ev.valid || prev.wb_err) begin
      lat_cycle.push_back(cycle);
      lat_lvl.push_back(LvlUncorr);
      n_events++;
    end
    if (prev.bto_ev.valid) n_ev_src[SrcBusTimeout]++;
    if (prev.wb_err) n_ev_src[SrcBusWrErr]++;
    if (pulse) begin
      lat_cycle.push_back(cycle);
      lat_lvl.push_back(LvlFatal);
      n_ev_src[SrcWatchdog]++;
    end
    for (int l = 0; l < 3; l++) if (prev.ack[l] && !m.ack_q[l]) n_ack_edges++;
    first_q = (m.st == TbSafeQuiesce && m.q_first);
    if (trace) trace_line();
    m.step(prev, pulse);
    if (trace && m.note != "") $display("trace %0d: model %s", cycle, m.note);
    if (m.error_msg != "") fail(m.error_msg);
    wb.clock_edge(now, prev.retire, prev.wfi || halt_now, m.wdt);
    bus.clock_edge(halt_now, m.bto, 1'b1, first_q);
  endfunction

  function void trace_line();
    string t;
    t = $sformatf("trace %0d:", cycle);
    for (int p = 0; p < int'(num_ports); p++) begin
      if (prev.arr[p].err.valid) begin
        t = {
          t,
          $sformatf(
              " p%0d(src %0d a %h s %h sev %0d%s)",
              p,
              prev.arr[p].src,
              prev.arr[p].err.addr,
              prev.arr[p].err.syndrome,
              arr_sev(
                  prev.arr[p]
              ),
              prev.arr[p].trap ? " trap" : ""
          )
        };
      end
    end
    if (prev.bto_ev.valid)
      t = {t, $sformatf(" bto(%h)", {prev.bto_ev.write, prev.bto_ev.port, prev.bto_ev.id})};
    if (prev.wb_err) t = {t, $sformatf(" wb(%h)", prev.wb_addr)};
    if (prev.hw_ack) t = {t, " hw_ack"};
    if (prev.flush) t = {t, " flush"};
    if (prev.br_upd.valid) begin
      t = {
        t, $sformatf(" br %0d%s", prev.br_upd.br_tag, prev.br_upd.mispredict ? " mispredict" : "")
      };
    end
    for (int p = 0; p < int'(num_ports); p++) begin
      if (prev.br_mask[p] != '0) t = {t, $sformatf(" m%0d %b", p, prev.br_mask[p])};
    end
    if (prev.csr_valid) begin
      t = {
        t,
        $sformatf(
            " csr %s %h d %h w %0d",
            prev.csr_op.name(),
            prev.csr_addr,
            prev.csr_wdata,
            prev.csr_write
        )
      };
    end
    if (m.upd_v) begin
      t = {t, $sformatf(" | upd src %0d a %h sev %0d", m.upd.src, m.upd.addr, m.upd.sev)};
    end
    if (m.clr_q != 0) t = {t, $sformatf(" | clr %h", m.clr_q)};
    $display("%s", t);
  endfunction

  // A rise of the expiry flag: allowed only in a stall, once, inside the bounds.
  function void wdt_expiry(longint now);
    n_wdt_fire++;
    if (wdt_mode != WdtStall)
      fail($sformatf("watchdog expired outside a stall (mode %s)", wdt_mode.name()));
    if (m.wdt == 0) fail("watchdog expired with msafewdt = 0 (off)");
    if (wdt_fired) fail("watchdog expired twice in one stall");
    if (now < wb.lo()) begin
      fail($sformatf(
           "watchdog expired at %0t ps, before the earliest %0t ps (timeout %0d)",
           now,
           wb.lo(),
           m.wdt
           ));
    end
    if (now > wb.hi()) begin
      fail($sformatf(
           "watchdog expired at %0t ps, after the latest %0t ps (timeout %0d)", now, wb.hi(), m.wdt
           ));
    end
    $display("tb_elm_safety: watchdog expired %0d ps after the quiet start, timeout %0d (%0d..%0d)",
             now - wb.quiet_start, m.wdt, wb.lo() - wb.quiet_start, wb.hi() - wb.quiet_start);
    wdt_fired = 1;
    fired_at = now;
    clear_wdt_flag = 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset of both domains: asserted together at a random point of a cycle, the reference reset
  // released after a reference edge, the core reset just after a core edge.
  // ---------------------------------------------------------------------------------------------
  // ref_late: -1 random order, 0 reference reset first, k > 0 core first and the reference
  // reset k reference edges later.
  task reset_dut(int unsigned cycles, int ref_late = -1);
    #(rng.range(0, 2000));
    vif.rst_n     = 1'b0;
    vif.rst_ref_n = 1'b0;
    n_resets++;
    m.reset();
    bus.reset();
    clear_state();
    in = idle_stim();
    #(100);
    drive();
    for (int c = 0; c < int'(cycles); c++) begin
      in.csr_addr = 12'h7C0 + 12'(c % 9);
      drive();
      #(100);
      check();
      @(posedge vif.clk);
      #(DriveDelay);
      cycle++;
    end
    // Release order: the reference reset first, or the core reset first and the reference
    // reset one to four reference edges later (as a reset synchronizer in the reference domain
    // would release it).
    if (ref_late < 0) ref_late = rng.chance(1, 2) ? 0 : int'(rng.range(1, 4));
    if (ref_late == 0) begin
      @(posedge vif.clk_ref);
      #(100);
      vif.rst_ref_n = 1'b1;
      @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
    end else begin
      @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      fork
        begin
          repeat (ref_late) @(posedge vif.clk_ref);
          #(100);
          vif.rst_ref_n = 1'b1;
        end
      join_none
    end
    wb.restart($time);
    in = idle_stim();
    generate_inputs();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------------------------
  // One CSR access in the next cycle; returns the answer of that cycle.
  task csr(csr_op_e op, logic [11:0] addr, logic [63:0] wdata, bit rd, bit wr,
           output logic [63:0] rdata, output bit illegal, input bit valid = 1);
    in.csr_valid = valid;
    in.csr_op    = op;
    in.csr_addr  = addr;
    in.csr_wdata = wdata;
    in.csr_read  = rd;
    in.csr_write = wr;
    tick();
    rdata   = rsp.rdata;
    illegal = rsp.illegal;
  endtask

  task csr_write(logic [11:0] addr, logic [63:0] wdata);
    logic [63:0] unused_rdata;
    bit          ill;
    csr(CsrRw, addr, wdata, 1'b0, 1'b1, unused_rdata, ill);
    if (ill) fail($sformatf("write of %h answered illegal", addr));
  endtask

  task csr_read(logic [11:0] addr, output logic [63:0] rdata);
    bit ill;
    csr(CsrRs, addr, '0, 1'b1, 1'b0, rdata, ill);
    if (ill) fail($sformatf("read of %h answered illegal", addr));
  endtask

  // Read record r through msafesel, msafeinfo and msafeaddr.
  task read_record(int unsigned r, output logic [63:0] info, output logic [63:0] addr);
    csr_write(CsrSafeSel, 64'(r));
    csr_read(CsrSafeInfo, info);
    csr_read(CsrSafeAddr, addr);
  endtask

  function err_event_t mk_arr(logic [4:0] src, logic [PAddrWidth-1:0] addr, logic [7:0] syn,
                              bit unc, bit uncont, bit trap);
    err_event_t e;
    e                   = '0;
    e.err.valid         = 1'b1;
    e.err.uncorrectable = unc;
    e.err.addr          = addr;
    e.err.syndrome      = syn;
    e.src               = err_src_e'(src);
    e.uncontained       = unc && uncont;
    e.trap              = unc && trap;
    return e;
  endfunction

  // Wait until the unit is quiet: nothing pending or being updated.
  task drain();
    int unsigned n;
    n = 0;
    while (m.upd_v || m.pend_any() || m.drop_win != 0 || m.fwin_open()) begin
      tick();
      n++;
      if (n > 100) fail("events still pending after 100 cycles");
    end
    tick();
  endtask

  // Directed watchdog control (gen_commit on, stall_pm and wfi_pm 0): one retiring cycle that
  // clears the expiry flag, then a stall until the expiry (or 1500 cycles with the watchdog off).
  task start_stall();
    in.retire    = !halt_now;
    in.csr_valid = 1'b1;
    in.csr_op    = CsrRw;
    in.csr_addr  = CsrSafeClr;
    in.csr_wdata = 64'(1) << ClrWdtBit;
    in.csr_read  = 1'b0;
    in.csr_write = 1'b1;
    tick();
    wdt_mode    = WdtStall;
    wdt_fired   = 0;
    mode_left   = (m.wdt == 0) ? 1500 : -1;
    in.retire   = 1'b0;
    in.csr_addr = CsrSafeStat;
  endtask

  task start_wfi(longint cycles);
    in.retire    = !halt_now;
    in.csr_valid = 1'b1;
    in.csr_op    = CsrRw;
    in.csr_addr  = CsrSafeClr;
    in.csr_wdata = 64'(1) << ClrWdtBit;
    in.csr_read  = 1'b0;
    in.csr_write = 1'b1;
    tick();
    wdt_mode    = WdtWfi;
    mode_left   = cycles;
    in.retire   = 1'b0;
    in.wfi      = 1'b1;
    in.csr_addr = CsrSafeStat;
  endtask

  task wait_active();
    while (wdt_mode != WdtActive) tick();
  endtask

  function void expect_true(bit c, string msg);
    if (!c) fail(msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Background generators
  // ---------------------------------------------------------------------------------------------
  function void generate_inputs();
    for (int l = 0; l < 3; l++) in.ack[l] = ack_level[l];
    in.safe_req  = safe_req_level;
    in.wfi       = wfi_level;
    in.retire    = retire_level && !halt_now;
    in.bus_idle  = (idle_force < 0) ? bus.idle() : idle_force[0];
    in.bto_ev    = bus.timeout_ev;
    // Default CSR port: a side-effect-free read (valid low) of a rotating address, or of
    // msafestat while the watchdog may expire.
    in.csr_valid = 1'b0;
    in.csr_op    = CsrRs;
    in.csr_read  = 1'b1;
    in.csr_write = 1'b0;
    in.csr_wdata = '0;
    rotate       = (rotate + 1) % 9;
    in.csr_addr  = (wdt_mode != WdtActive) ? CsrSafeStat : 12'h7C0 + 12'(rotate);
    if (gen_commit) gen_commit_inputs();
    if (gen_events) gen_event_inputs();
    if (gen_csr && wdt_mode == WdtActive) gen_csr_inputs();
    if (clear_wdt_flag) begin
      clear_wdt_flag = 0;
      in.csr_valid   = 1'b1;
      in.csr_op      = CsrRw;
      in.csr_addr    = CsrSafeClr;
      in.csr_wdata   = 64'(1) << ClrWdtBit;
      in.csr_read    = 1'b0;
      in.csr_write   = 1'b1;
    end
    if (gen_acks) gen_ack_inputs();
    // Commit takes the request only while the model shows it (the request is held with no
    // unresolved reader branch).
    if (gen_hw_ack) in.hw_ack = m.hw_shown() && !halt_now && rng.chance(30, 100);
    if (gen_owner) gen_owner_inputs();
    if (gen_safe) gen_safe_inputs();
    if (gen_flush) gen_flush_inputs();
    if (gen_branch) gen_branch_inputs();
  endfunction

  // Would an event on source s in this cycle be dropped (pending full and not selected)?
  function bit would_drop(int unsigned s);
    return m.pend_v[s] && m.sel_now() != int'(s);
  endfunction

  function bit fatal_allowed(int unsigned s);
    if (wdt_mode != WdtActive && m.ctl_fs) return 0;
    if (m.ctl_fs && (!fatal_with_safe || would_drop(s))) return 0;
    return 1;
  endfunction

  function logic [PAddrWidth-1:0] pool_addr(int unsigned s);
    return PAddrWidth'(64'h8000_0000 + 64'(s) * 64'h1_0000 + 64'(rng.below(addr_pool)) * 64'h40);
  endfunction

  function void gen_event_inputs();
    int unsigned pct;
    bit          unc;
    bit          uncont;
    if (burst_left > 0) burst_left--;
    else if (rng.chance(burst_pct, 1000)) burst_left = rng.range(2, 12);
    pct = (burst_left > 0) ? 90 : ev_pct;
    for (int p = 0; p < int'(num_ports); p++) begin
      if (rng.chance(pct, 100)) begin
        unc = rng.chance(unc_pct, 100);
        uncont = unc && rng.chance(fatal_pct, 100) && fatal_allowed(p);
        in.arr[p] = mk_arr(5'(rng.below(16)), pool_addr(p), 8'(rng.next()), unc, uncont,
                           rng.chance(trap_pct, 100));
      end
    end
    if (rng.chance(pct / 3, 100)) begin
      in.wb_err  = 1'b1;
      in.wb_addr = rng.chance(1, 8) ? '0 : pool_addr(20);
    end
    if (!in.bto_ev.valid && rng.chance(pct / 4, 100)) begin
      in.bto_ev.valid = 1'b1;
      in.bto_ev.write = rng.chance(1, 2);
      in.bto_ev.port  = 2'(rng.below(4));
      in.bto_ev.id    = 4'(rng.below(4));
    end
  endfunction

  // Commit flushes ("Precise hardware-error request"): at random, and as the trap's flush in
  // the cycle after a hardware-error acknowledge (commit decides the trap in cycle t and
  // flushes after it). Trapping register-file events (sources 8 and 9, on any port) come at
  // random, often in a flush cycle (their reader is squashed: no request) or just before one
  // (the flush ends their request). The issue unit reads no register in a flush cycle, so no
  // register-file event is driven in the cycle after a flush.
  function void gen_flush_inputs();
    int unsigned       p;
    bit                rf_now;
    logic        [4:0] src;
    in.flush = rng.chance(flush_pct, 100) || (prev.hw_ack && rng.chance(flush_ack_pct, 100));
    rf_now   = rng.chance(in.flush ? 5 * rf_ev_pct : rf_ev_pct, 100);
    if (rf_now && !prev.flush) begin
      p = rng.below(num_ports);
      src = rng.chance(1, 2) ? 5'(SrcIntPrf) : 5'(SrcFpPrf);
      in.arr[p] = mk_arr(src, PAddrWidth'(rng.below(128)), 8'(rng.below(8)), 1'b1, 1'b0, 1'b1);
    end
    if (prev.flush) begin
      for (int q = 0; q < int'(num_ports); q++) begin
        if (in.arr[q].src == SrcIntPrf || in.arr[q].src == SrcFpPrf) in.arr[q] = '0;
      end
    end
  endfunction

  // Branch resolution and the readers' masks ("Precise hardware-error request", "Register
  // files"). In the core mode the unresolved branches are a list in program order (at most the
  // configuration's checkpoints, a free tag for each new one); the oldest reader of a
  // register-file event depends on some oldest part of that list (the list as it stands after
  // the previous cycle's resolution), so masks of events in flight nest. One broadcast per
  // cycle resolves any listed branch: correctly (the branch leaves the list) or mispredicted
  // (it and every younger branch leave, their micro-ops are squashed); a commit flush empties
  // the list. In the free mode every mask and broadcast is random (also masks on ports with no
  // register-file event, which the unit ignores); the model must follow any input. With valid
  // low the broadcast's other fields are random too.
  function void gen_branch_inputs();
    bit          rf;
    int unsigned k;
    int unsigned i;
    int unsigned t;
    br_mask_t    pre;
    if (rng.chance(br_switch_pm, 1000)) br_free = !br_free;
    if (br_free) n_br_free++;
    for (int p = 0; p < int'(num_ports); p++) begin
      rf = in.arr[p].err.valid && (in.arr[p].src == SrcIntPrf || in.arr[p].src == SrcFpPrf);
      if (br_free) begin
        in.br_mask[p] = (rf || rng.chance(1, 4)) ? br_mask_t'(rng.next() & rng.next()) : '0;
      end else if (rf) begin
        k   = rng.below(br_live.size() + 1);
        pre = '0;
        for (int b = 0; b < int'(k); b++) pre[br_live[b]] = 1'b1;
        in.br_mask[p] = pre;
      end
    end
    in.br_upd            = '0;
    in.br_upd.mispredict = rng.chance(1, 2);
    in.br_upd.br_tag     = br_tag_t'(rng.below($bits(br_mask_t)));
    in.br_upd.rob_idx    = rob_idx_t'(rng.next());
    if (br_free) begin
      in.br_upd.valid      = rng.chance(1, 2);
      in.br_upd.mispredict = rng.chance(3, 10);
    end else if (br_live.size() > 0 && rng.chance(br_res_pct, 100)) begin
      i                    = rng.below(br_live.size());
      in.br_upd.valid      = 1'b1;
      in.br_upd.mispredict = rng.chance(br_mis_pct, 100);
      in.br_upd.br_tag     = br_tag_t'(br_live[i]);
      if (in.br_upd.mispredict) begin
        while (br_live.size() > int'(i)) void'(br_live.pop_back());
      end else begin
        br_live.delete(i);
      end
    end
    if (in.br_upd.valid) begin
      n_br_res++;
      if (in.br_upd.mispredict) n_br_mis++;
    end
    if (in.flush) br_live.delete();
    if (br_live.size() < int'(num_ckpt) && rng.chance(br_alloc_pct, 100)) begin
      // A free tag, chosen at random among the free ones.
      k = rng.below(num_ckpt - br_live.size());
      for (t = 0; t < num_ckpt; t++) begin
        bit used;
        used = 0;
        foreach (br_live[b]) if (br_live[b] == int'(t)) used = 1;
        if (!used) begin
          if (k == 0) break;
          k--;
        end
      end
      br_live.push_back(int'(t));
    end
  endfunction

  function void gen_csr_inputs();
    int unsigned k;
    logic [11:0] a;
    logic [63:0] d;
    if (!rng.chance(csr_pct, 100)) return;
    k = rng.below(100);
    if (k < 15) a = CsrSafeClr;
    else if (k < 88) a = 12'h7C0 + 12'(rng.below(11));
    else a = 12'h7CB + 12'(rng.below(53));
    unique case (a)
      CsrSafeClr: begin
        d = rng.chance(1, 2) ? 64'(1) << rng.below(11) : rng.next();
      end
      CsrSafeSel: d = rng.next() & (rng.chance(1, 2) ? 64'h7 : '1);
      CsrSafeInj: begin
        d = rng.next() & 64'hFFFF_0F03;
        if (rng.chance(1, 4)) d[23:16] = 8'(rng.below(80));
      end
      CsrSafeInjX, CsrSafeInjF: begin
        d = rng.next() & 64'hFFFF_FF03;
        if (rng.chance(1, 4)) d[23:16] = 8'(rng.below(80));
      end
      CsrSafeBto: d = rng.chance(1, 3) ? '0 : rng.chance(1, 2) ? 64'(rng.range(4, 60)) : rng.next();
      CsrSafeWdt: begin
        // Written only in a retiring cycle, so that the counter is near zero when the value
        // arrives (a smaller timeout below the count is not specified).
        if (!in.retire || halt_now) a = CsrSafeSel;
        k = rng.below(10);
        d = (k < 2) ? '0 : (k < 4) ?
            64'(rng.range(1, 15)) : (k < 8) ? 64'(rng.range(16, 80)) : 64'(rng.range(81, 300));
        if (a == CsrSafeSel) d = rng.next();
      end
      CsrSafeCtl: d = rng.chance(1, 6) ? 64'(rng.next() | 1) : 64'(rng.next() & ~64'h1);
      default: d = rng.next();
    endcase
    in.csr_valid = rng.chance(95, 100);
    in.csr_addr  = a;
    unique case (rng.below(
        3
    ))
      0: in.csr_op = CsrRw;
      1: in.csr_op = CsrRs;
      default: in.csr_op = CsrRc;
    endcase
    in.csr_read  = rng.chance(3, 4);
    in.csr_write = (in.csr_op == CsrRw) || rng.chance(1, 2);
    in.csr_wdata = in.csr_write ? d : '0;
    if (in.csr_op == CsrRw) in.csr_wdata = d;
  endfunction

  function void gen_ack_inputs();
    for (int l = 0; l < 3; l++) begin
      if (ack_left[l] > 0) begin
        ack_left[l]--;
        if (ack_left[l] == 0) ack_mode[l] = 0;
      end
      unique case (ack_mode[l])
        0: begin
          ack_level[l] = 0;
          if (rng.chance(vif.fault[l] ? 8 : 1, 100)) begin
            ack_mode[l] = 1 + rng.below(3);
            ack_left[l] = (ack_mode[l] == 1) ?
                rng.range(1, 3) : (ack_mode[l] == 2) ? 400 : rng.range(30, 300);
            ack_level[l] = 1;
          end
        end
        1: ack_level[l] = 1;  // pulse of 1..3 cycles
        2: begin  // level, falls a few cycles after the output fell
          ack_level[l] = 1;
          if (!vif.fault[l] && ack_left[l] > 3) ack_left[l] = rng.range(1, 3);
        end
        default: ack_level[l] = 1;  // held high for a long time
      endcase
      in.ack[l] = ack_level[l];
    end
  endfunction

  function void gen_owner_inputs();
    bit inj_write;
    inj_write = in.csr_valid && in.csr_write && in.csr_addr == CsrSafeInj;
    for (int k = 0; k < NumInjArrays; k++) begin
      if (vif.inj[k].arm && !inj_write && rng.chance(15, 100)) in.inj_fire[k] = 1'b1;
    end
    for (int f = 0; f < NumRfInj; f++) begin
      inj_write = in.csr_valid && in.csr_write &&
          in.csr_addr == ((f == 0) ? CsrSafeInjX : CsrSafeInjF);
      if (vif.rf_inj[f].arm && !inj_write && rng.chance(15, 100)) in.rf_inj_fire[f] = 1'b1;
    end
  endfunction

  function void gen_safe_inputs();
    if (safe_left > 0) begin
      safe_left--;
    end else if (safe_req_level) begin
      safe_req_level = 0;
      safe_left      = rng.range(100, 3000);
    end else if (wdt_mode == WdtActive) begin
      safe_req_level = 1;
      safe_left      = rng.range(5, 300);
    end
    if (wdt_mode != WdtActive) safe_req_level = 0;
    in.safe_req = safe_req_level;
  endfunction

  // Commit model: retirements, WFI and stalls (see the class header).
  function void gen_commit_inputs();
    longint        now;
    longint        gap;
    logic   [31:0] t;
    now = $time;
    unique case (wdt_mode)
      WdtActive: begin
        t = (wb.prev_val != 0 && wb.prev_val < m.wdt && wb.last_write + 40 * wb.tref_max > now) ?
            wb.prev_val : m.wdt;
        gap = (t == 0) ? 300 * tcore : wb.safe_gap(t);
        in.retire = !halt_now &&
            (now + tcore - wb.quiet_start >= gap || rng.chance(retire_pct, 100));
        in.wfi = 1'b0;
        if (!halt_now && m.st == TbSafeRun && !m.fatal_latch && !safe_req_level &&
            !m.fatal_in_flight() &&
            wb.last_write + 40 * wb.tref_max < now && in.retire) begin
          if (rng.chance(stall_pm, 100000)) begin
            wdt_mode  = WdtStall;
            wdt_fired = 0;
            mode_left = (m.wdt == 0) ? 1500 : -1;
            if (m.wdt_exp.val || m.wdt_exp.unk) clear_wdt_flag = 1;
          end else if (rng.chance(wfi_pm, 100000)) begin
            wdt_mode  = WdtWfi;
            mode_left = longint'(rng.range(200, 2000)) + 3 * longint'(m.wdt) * wb.tref_max / tcore;
            if (m.wdt_exp.val || m.wdt_exp.unk) clear_wdt_flag = 1;
          end
        end
      end
      WdtStall: begin
        in.retire = 1'b0;
        in.wfi    = 1'b0;
        if (mode_left > 0) begin
          mode_left--;
          if (mode_left == 0) begin
            n_wdt_stall_off++;
            wdt_mode = WdtActive;
          end
        end else if (wdt_fired) begin
          if (now > fired_at + 30 * wb.tref_max) wdt_mode = WdtActive;
        end else if (now > wb.hi()) begin
          fail($sformatf(
               "watchdog did not expire by %0t ps (timeout %0d, quiet since %0t ps)",
               wb.hi(),
               m.wdt,
               wb.quiet_start
               ));
        end
      end
      default: begin
        in.retire = 1'b0;
        in.wfi    = 1'b1;
        mode_left--;
        if (mode_left <= 0) begin
          n_wfi_quiet++;
          wdt_mode = WdtActive;
          in.wfi   = 1'b0;
        end
      end
    endcase
    retire_level = in.retire;
    wfi_level    = in.wfi;
  endfunction

  function void report();
    $display("tb_elm_safety: %0d cycles, %0d compared, %0d CSR answers compared, %0d illegal",
             cycle, n_checks, n_csr_checked, n_csr_illegal);
    $display("tb_elm_safety: %0d events, %0d updates: %0d allocated, %0d counted, %0d saturated,",
             n_events, m.n_upd, m.n_alloc, m.n_match, m.n_sat);
    $display("  %0d overflowed, %0d dropped, %0d severity raises, %0d skipped a cleared record",
             m.n_overflow, m.n_merge, m.n_sev_raise, m.n_clear_excl);
    $display("tb_elm_safety: %0d CSR writes, %0d acknowledge edges, %0d injections fired,",
             m.n_csr_wr, n_ack_edges, m.n_inj_fire);
    $display("  %0d hardware-error requests, %0d fatal safe-state latches, %0d grants", m.n_hw_req,
             m.n_fatal_latch, m.n_grant);
    $display("  %0d register-read requests: %0d ended by a flush; %0d %s, %0d %s", m.n_hw_req_rf,
             m.n_hw_flush_drop, m.n_hw_flush_kept, "requests of no instruction kept at a flush",
             m.n_hw_flush_ignored, "register-file trap events in a flush cycle");
    $display("  register reads: %0d %s, %0d shown %s, %0d %s, %0d %s,", m.n_hw_wait,
             "requests set waiting for a branch", m.n_hw_shown_late, "once it resolved",
             m.n_hw_br_drop, "ended by a mispredict", m.n_hw_br_other,
             "kept at a mispredict of another branch");
    $display("  %0d %s, %0d events ANDed in (%0d %s), %0d %s", m.n_hw_br_ignored,
             "events squashed by their cycle's mispredict", m.n_hw_merge, m.n_hw_merge_cut,
             "removed a branch", m.n_hw_kept_conv,
             "made unconditional by an event of no instruction");
    $display("  branches: %0d resolutions, %0d mispredicts, %0d cycles of random masks", n_br_res,
             n_br_mis, n_br_free);
    $display("tb_elm_safety: watchdog: %0d expiries, %0d stalls with it off, %0d quiet WFI;",
             n_wdt_fire, n_wdt_stall_off, n_wfi_quiet);
    $display("  bus: %0d transactions, %0d timeouts, %0d opened in the first quiesce cycle;",
             bus.n_open, bus.n_timeout, bus.n_opened_in_first);
    $display("  %0d resets", n_resets);
  endfunction
endclass
