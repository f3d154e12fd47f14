// elm_tb_snoop: snoop-channel model of the inclusive cluster L2, with its response checks.
//
// Function: idle by default. With +snoop_pct=<percent> it issues, at random times, random
//   Clean and CleanInvalidate requests on lines of [clean_lo, clean_hi] and Invalidate requests
//   on lines of [inval_lo, inval_hi] (+snoop_clean=LO:HI, +snoop_inval=LO:HI, hex; Invalidate
//   discards dirty data, so its range must be one the program never writes), at most MaxOpen
//   at a time. host_request() queues a request of the HTIF host (before it writes a cacheable
//   word); those go first. Every request and response is checked: a request not accepted within
//   ReqTimeout cycles, a response missing after RspTimeout cycles or without a request, dirty
//   without hit, ERROR without a failed write-back of the line, a hit on a line that was
//   invalidated and not read on the bus since, a Clean or CleanInvalidate answered dirty
//   without a completed write-back of the line (B seen) after the request, or answered before
//   a write-back of the line that was open at the request completed. Monitoring the AXI
//   master, it checks that every byte a write to RAM carries is a value the byte has held:
//   the memory image's or one the retired stores or the host wrote (store_committed(),
//   host_wrote()); on by default when snoops are on, +wb_check=0/1 overrides.
//   SC outcomes (from the core's retire trace, u_dut.trace_o by hierarchical reference; the
//   program runs without translation, so its addresses are physical): an SC that succeeded
//   without an LR of the same address since the last SC, or after an invalidating snoop
//   (Invalidate, CleanInvalidate) of its line that was accepted after the LR retired and
//   answered before the instruction ahead of the SC retired, fails the test: that snoop
//   reached its ordering point while the reservation was held, which clears it. With
//   +sc_fail_cause=1 an SC that failed after an LR of the same address must have an
//   invalidating snoop of its line that may have reached its ordering point after the LR
//   (accepted before the SC retired, answered at most ScCauseSlack cycles before the LR
//   retired or later): for programs in which nothing else can clear the reservation. On with
//   the snoops; +sc_check=0/1 overrides.
//   Second agent (+agent=1, +agent_seed=N): elm_tb_l2_agent runs the program's script
//   elm_agent_script, writing and reading lines of the AXI model's memory as another core
//   would, through this channel (after the host's requests, before the random ones); the write
//   and SC checks above are on with it, and its writes are values the bytes have held.
//   Hardware A/D updates (Svadu): for each compare-and-set the MMU's walkers send to the D-cache
//   (u_dut.ptw_req by hierarchical reference: its physical address only), the PTE's low byte
//   may next hold any value it has held that is a valid leaf (V and R or X set) with A, or A
//   and D, set; those values join the write check's history (the PTE's other bytes keep theirs).
// Handshakes: req_valid/req_ready, rsp_valid/rsp_ready; rsp_ready at random (80%).
module elm_tb_snoop #(
    parameter type req_t = elm_bus_pkg::elm_snoop_req_t,  // L2 to core
    parameter type rsp_t = elm_bus_pkg::elm_snoop_rsp_t,  // core to L2
    parameter type axi_req_t = elm_bus_pkg::elm_axi_req_t,  // AXI master to slave (monitored)
    parameter type axi_rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // AXI slave to master (monitored)
    parameter int unsigned ReqTimeout = 2000,  // cycles a request may wait for req_ready
    parameter int unsigned RspTimeout = 10000,  // cycles from acceptance to response
    parameter int unsigned MaxOpen = 4,  // random requests outstanding at most
    parameter int unsigned ScCauseSlack = 16  // cycles an LR may have performed before it retired
) (
    input  logic     clk_i,      // core clock
    input  logic     rst_ni,     // reset, active low
    output req_t     req_o,      // snoop request and response ready
    input  rsp_t     rsp_i,      // request ready and snoop response
    input  axi_req_t axi_req_i,  // core's AXI master port (monitor)
    input  axi_rsp_t axi_rsp_i   // slave's answers (monitor)
);
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  localparam int unsigned LineBytes = 64;
  localparam longint unsigned LineMask = ~64'(LineBytes - 1);

  // ---------------------------------------------------------------------------------------------
  // Knobs and statistics
  // ---------------------------------------------------------------------------------------------
  int unsigned     pct = 0;
  longint unsigned clean_lo = 64'h8000_0000;
  longint unsigned clean_hi = 64'h8000_ffff;
  longint unsigned inval_lo = 64'h8000_0000;
  longint unsigned inval_hi = 64'h8000_0fff;
  longint unsigned ram_base = 64'h8000_0000;
  longint unsigned ram_size = 64'h8000_0000;
  bit              wb_check = 1'b0;
  elm_tb_mem       init_img;  // memory before the program ran (copy of the ELF image)
  elm_tb_rng       rng;
  longint unsigned cycle = 0;
  int unsigned     num_req = 0;
  int unsigned     num_rsp = 0;
  int unsigned     num_hit = 0;
  int unsigned     num_dirty = 0;
  int unsigned     num_bytes_checked = 0;
  int unsigned     num_errors = 0;
  int unsigned     host_answered = 0;  // host requests answered so far
  int unsigned     page_lines = 0;  // +snoop_page_lines=N: only the first N lines of each page
  bit              sc_check = 1'b0;
  bit              sc_fail_cause = 1'b0;
  int unsigned     num_lr = 0;
  int unsigned     num_sc_ok = 0;
  int unsigned     num_sc_fail = 0;
  int unsigned     num_sc_fail_snooped = 0;  // failed SCs with an invalidating snoop in reach
  bit              agent_on = 1'b0;  // +agent=1
  bit              agent_loaded = 1'b0;
  elm_tb_l2_agent  agent;
  elm_tb_mem       bus_mem;  // the AXI model's memory (set by the testbench)

  typedef struct {
    snoop_op_e       op;
    longint unsigned line;
    bit              host;
    bit              agent;  // a request of the second agent
  } snoop_t;

  typedef struct {
    snoop_t          s;
    longint unsigned accepted;  // cycle of the request handshake
    int unsigned     b_seen;    // write responses of the line seen before the request
    int unsigned     wr_open;   // writes of the line open at the request
    bit              b_error;   // a write of the line got an error response before the request
  } open_t;

  snoop_t host_q[$];
  open_t  open_q[$];
  // Invalidating snoops, for the SC check: line, request and response cycles (0: open).
  typedef struct {
    longint unsigned line;
    longint unsigned accepted;
    longint unsigned answered;
    int unsigned     id;
  } inv_t;
  localparam int unsigned InvKeep = 1024;  // invalidating snoops remembered
  inv_t inv_q[$];
  int unsigned inv_id = 0;
  int unsigned open_inv_id[$];  // per entry of open_q: its inv_q id, or 0 (not invalidating)
  // The last LR since the last SC (address, trace cycle) and the trace cycle of the last
  // retirement.
  bit lr_valid = 1'b0;
  longint unsigned lr_addr = 0;
  longint unsigned lr_cycle = 0;
  longint unsigned last_retire_cycle = 0;
  longint unsigned req_since = 0;  // cycle the request on req_o became valid

  // Per line: writes open (AW seen, no B), B responses seen, last B with an error, reads open
  // (AR seen, no RLAST), known absent from the L1 (invalidated, not read since).
  int unsigned ln_wr_open[longint unsigned];
  int unsigned ln_b_seen[longint unsigned];
  int unsigned ln_b_err[longint unsigned];
  int unsigned ln_rd_open[longint unsigned];
  bit ln_absent[longint unsigned];
  // Values each RAM byte has held (beyond its initial one), from stores and host writes.
  bit [7:0] byte_hist[longint unsigned][$];

  // AXI transactions in flight, for the monitor.
  typedef struct {
    axi_ax_t     ax;
    int unsigned beat;
  } mon_t;
  mon_t aw_mon[$];  // write addresses whose data is still coming
  axi_w_t w_mon[$];  // write beats not yet matched to an address
  longint unsigned wr_by_id[int unsigned][$];  // lines of writes awaiting B, by ID
  longint unsigned rd_by_id[int unsigned][$];  // first lines of open reads, by ID
  int unsigned rd_lines_by_id[int unsigned][$];  // lines each open read covers

  function automatic void error(string msg);
    num_errors++;
    $display("SNOOP: %s (cycle %0d)", msg, cycle);
  endfunction

  initial begin
    string v;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned w;
    if (!$value$plusargs("snoop_pct=%d", pct)) pct = 0;
    if ($value$plusargs("snoop_clean=%s", v) && $sscanf(v, "%h:%h", lo, hi) == 2) begin
      clean_lo = lo;
      clean_hi = hi;
    end
    if ($value$plusargs("snoop_inval=%s", v) && $sscanf(v, "%h:%h", lo, hi) == 2) begin
      inval_lo = lo;
      inval_hi = hi;
    end
    wb_check = (pct != 0);
    if ($value$plusargs("wb_check=%d", w)) wb_check = (w != 0);
    sc_check = (pct != 0);
    if ($value$plusargs("sc_check=%d", w)) sc_check = (w != 0);
    if ($value$plusargs("sc_fail_cause=%d", w)) sc_fail_cause = (w != 0);
    if (!$value$plusargs("snoop_page_lines=%d", page_lines)) page_lines = 0;
    if ($value$plusargs("agent=%d", w)) agent_on = (w != 0);
    if (agent_on) begin
      automatic longint unsigned seed = 64'h2a9e;
      void'($value$plusargs("agent_seed=%d", seed));
      agent = new(seed);
      wb_check = 1'b1;
      sc_check = 1'b1;
      if ($value$plusargs("wb_check=%d", w)) wb_check = (w != 0);
      if ($value$plusargs("sc_check=%d", w)) sc_check = (w != 0);
    end
    rng = new(64'h5e0e);
  end

  // ---------------------------------------------------------------------------------------------
  // Calls from the testbench
  // ---------------------------------------------------------------------------------------------
  function automatic bit in_ram(longint unsigned a);
    return a >= ram_base && a - ram_base < ram_size;
  endfunction

  function automatic void note_byte(longint unsigned a, bit [7:0] b);
    if (!wb_check || !in_ram(a)) return;
    if (byte_hist.exists(a) && byte_hist[a].size() != 0 && byte_hist[a][$] == b) return;
    byte_hist[a].push_back(b);
  endfunction

  // A store retired to physical address pa (n bytes of data).
  function automatic void store_committed(longint unsigned pa, longint unsigned data,
                                          int unsigned n);
    for (int unsigned i = 0; i < n; i++) note_byte(pa + 64'(i), data[8*i+:8]);
  endfunction

  // The HTIF host wrote n bytes at physical address pa.
  function automatic void host_wrote(longint unsigned pa, longint unsigned data, int unsigned n);
    store_committed(pa, data, n);
  endfunction

  function automatic void host_request(snoop_op_e op, longint unsigned pa);
    host_q.push_back('{op: op, line: pa & LineMask, host: 1'b1, agent: 1'b0});
  endfunction

  // A byte of a write to RAM must be a value the byte has held.
  function automatic void check_byte(longint unsigned a, bit [7:0] b);
    bit ok;
    if (!wb_check || !in_ram(a)) return;
    num_bytes_checked++;
    ok = (init_img != null) && (init_img.read8(a) == b);
    if (!ok && byte_hist.exists(a)) begin
      for (int i = 0; i < byte_hist[a].size(); i++) if (byte_hist[a][i] == b) ok = 1'b1;
    end
    if (!ok) error($sformatf("write to %h carries %h, a value the byte never held", a, b));
  endfunction

  function automatic int unsigned get(const ref int unsigned m[longint unsigned],
                                      input longint unsigned k);
    return m.exists(k) ? m[k] : 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Hardware A/D updates of the walkers (write check)
  // ---------------------------------------------------------------------------------------------
  localparam bit [7:0] PteByteV = 8'h01;
  localparam bit [7:0] PteByteRx = 8'h0a;  // R and X
  localparam bit [7:0] PteByteA = 8'h40;
  localparam bit [7:0] PteByteD = 8'h80;
  int unsigned num_ad_cas = 0;  // compare-and-set requests seen

  // The values the PTE's low byte at pa may take by an A/D update: each value it has held
  // (initial image, stores, earlier updates) that is a valid leaf, with A or with A and D set.
  function automatic void ad_update_seen(longint unsigned pa);
    bit [7:0] held[$];
    if (!wb_check || !in_ram(pa)) return;
    num_ad_cas++;
    if (init_img != null) held.push_back(init_img.read8(pa));
    if (byte_hist.exists(pa)) foreach (byte_hist[pa][i]) held.push_back(byte_hist[pa][i]);
    foreach (held[i]) begin
      if ((held[i] & PteByteV) != 0 && (held[i] & PteByteRx) != 0) begin
        add_byte_value(pa, held[i] | PteByteA);
        add_byte_value(pa, held[i] | PteByteA | PteByteD);
      end
    end
  endfunction

  function automatic void add_byte_value(longint unsigned a, bit [7:0] b);
    if (byte_hist.exists(a)) foreach (byte_hist[a][i]) if (byte_hist[a][i] == b) return;
    byte_hist[a].push_back(b);
  endfunction

  task automatic monitor_ad_updates();
    if (u_dut.ptw_req.valid && u_dut.ptw_ready && u_dut.ptw_req.op == elm_mmu_pkg::PtwCas) begin
      ad_update_seen(64'(u_dut.ptw_req.pa) & ~64'h7);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // AXI monitor
  // ---------------------------------------------------------------------------------------------
  task automatic monitor_axi();
    if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
      automatic axi_ax_t ax = axi_req_i.ar;
      automatic longint unsigned first = beat_addr(ax, 0) & LineMask;
      automatic int unsigned n = 0;
      for (int unsigned b = 0; b <= ax.len; b++) begin
        automatic longint unsigned l = beat_addr(ax, b) & LineMask;
        if (b == 0 || l != (beat_addr(ax, b - 1) & LineMask)) begin
          ln_rd_open[l] = get(ln_rd_open, l) + 1;
          ln_absent[l]  = 1'b0;
          n++;
        end
      end
      rd_by_id[int'(ax.id)].push_back(first);
      rd_lines_by_id[int'(ax.id)].push_back(n);
    end
    if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last) begin
      automatic int unsigned id = int'(axi_rsp_i.r.id);
      if (rd_by_id.exists(id) && rd_by_id[id].size() != 0) begin
        automatic longint unsigned l = rd_by_id[id].pop_front();
        automatic int unsigned n = rd_lines_by_id[id].pop_front();
        for (int unsigned k = 0; k < n; k++) begin
          automatic longint unsigned lk = l + 64'(k) * LineBytes;
          if (get(ln_rd_open, lk) != 0) ln_rd_open[lk]--;
        end
      end
    end
    if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
      automatic longint unsigned l = 64'(axi_req_i.aw.addr) & LineMask;
      aw_mon.push_back('{ax: axi_req_i.aw, beat: 0});
      ln_wr_open[l] = get(ln_wr_open, l) + 1;
      wr_by_id[int'(axi_req_i.aw.id)].push_back(l);
    end
    // W beats may reach the bus before their AW (AXI4 allows it): match them in order.
    if (axi_req_i.w_valid && axi_rsp_i.w_ready) w_mon.push_back(axi_req_i.w);
    while (aw_mon.size() != 0 && w_mon.size() != 0) begin
      automatic axi_w_t w = w_mon.pop_front();
      automatic longint unsigned a = beat_addr(aw_mon[0].ax, aw_mon[0].beat) & ~64'hf;
      for (int b = 0; b < 16; b++) begin
        if (w.strb[b]) check_byte(a + 64'(b), w.data[8*b+:8]);
      end
      aw_mon[0].beat++;
      if (w.last) void'(aw_mon.pop_front());
    end
    if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
      automatic int unsigned id = int'(axi_rsp_i.b.id);
      if (wr_by_id.exists(id) && wr_by_id[id].size() != 0) begin
        automatic longint unsigned l = wr_by_id[id].pop_front();
        if (get(ln_wr_open, l) != 0) ln_wr_open[l]--;
        ln_b_seen[l] = get(ln_b_seen, l) + 1;
        if (axi_rsp_i.b.resp != AxiRespOkay) ln_b_err[l] = get(ln_b_err, l) + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Response check
  // ---------------------------------------------------------------------------------------------
  function automatic void check_response(open_t o, rsp_t r);
    longint unsigned l = o.s.line;
    bit clean_op = (o.s.op != SnoopInvalidate);
    bit wb_after = get(ln_b_seen, l) > o.b_seen;
    string what = $sformatf("%s of line %h accepted in cycle %0d", o.s.op.name(), l, o.accepted);
    num_rsp++;
    if (r.hit) num_hit++;
    if (r.dirty) num_dirty++;
    if (r.resp != SnoopRespOkay && r.resp != SnoopRespError) begin
      error($sformatf("%s: reserved response code %0d", what, r.resp));
    end
    if (r.dirty && !r.hit) error($sformatf("%s: dirty without hit", what));
    if (r.resp == SnoopRespError && get(ln_b_err, l) == 0) begin
      error($sformatf("%s: ERROR without a failed write-back of the line", what));
    end
    if (r.hit && ln_absent.exists(l) && ln_absent[l]) begin
      error($sformatf("%s: hit on a line invalidated and not read on the bus since", what));
    end
    if (clean_op && r.dirty && !wb_after) begin
      error($sformatf("%s: answered dirty before the write-back's B response", what));
    end
    if (clean_op && o.wr_open != 0 && get(ln_b_seen, l) < o.b_seen + o.wr_open) begin
      error($sformatf("%s: answered before the write-back open at the request completed", what));
    end
    if (o.s.op != SnoopClean) ln_absent[l] = (get(ln_rd_open, l) == 0);
    if (o.s.host) host_answered++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // SC outcomes against the invalidating snoops
  // ---------------------------------------------------------------------------------------------
  localparam logic [6:0] OpcAmo = 7'h2f;
  localparam logic [4:0] Funct5Lr = 5'h02;
  localparam logic [4:0] Funct5Sc = 5'h03;

  function automatic void inv_answered(int unsigned id);
    foreach (inv_q[i]) if (inv_q[i].id == id) inv_q[i].answered = cycle;
  endfunction

  // An invalidating snoop of the line that certainly reached its ordering point between the
  // LR's access and the SC's: accepted after the LR retired, answered before the instruction
  // ahead of the SC retired (the SC performs only at the ROB head after it).
  function automatic int snooped_within(longint unsigned line, longint unsigned t_prev);
    foreach (inv_q[i]) begin
      if (inv_q[i].line == line && inv_q[i].accepted >= lr_cycle && inv_q[i].answered != 0 &&
          inv_q[i].answered <= t_prev) begin
        return i;
      end
    end
    return -1;
  endfunction

  // An invalidating snoop of the line that may have reached its ordering point after the LR.
  function automatic bit snooped_maybe(longint unsigned line, longint unsigned t_sc);
    foreach (inv_q[i]) begin
      if (inv_q[i].line == line && inv_q[i].accepted <= t_sc &&
          (inv_q[i].answered == 0 || inv_q[i].answered + ScCauseSlack >= lr_cycle)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The last invalidating snoops of a line, for failure reports.
  function automatic string inv_history(longint unsigned line);
    string h = "";
    int n = 0;
    for (int i = inv_q.size() - 1; i >= 0 && n < 3; i--) begin
      if (inv_q[i].line == line) begin
        h = {
          h, $sformatf("; snoop accepted %0d answered %0d", inv_q[i].accepted, inv_q[i].answered)
        };
        n++;
      end
    end
    return (n == 0) ? "; no invalidating snoop of the line kept" : h;
  endfunction

  // A failed SC makes no memory access, so its trace entry carries no address: it is taken as
  // the address of the LR before it (an SC to another address fails by rule).
  function automatic void check_trace_slot(elm_pkg::trace_t t, longint unsigned t_prev);
    bit amo = t.valid && !t.trap && t.insn[6:0] == OpcAmo &&
        (t.insn[14:12] == 3'b010 || t.insn[14:12] == 3'b011);
    longint unsigned a = 64'(t.mem_addr);
    if (!amo) return;
    if (t.insn[31:27] == Funct5Lr) begin
      num_lr++;
      lr_valid = 1'b1;
      lr_addr  = a;
      lr_cycle = cycle;
    end else if (t.insn[31:27] == Funct5Sc && t.rd_valid && t.rd != 0) begin
      bit ok = (t.rd_wdata == 0);
      string at;
      if (!t.mem_valid) a = lr_addr;
      at = $sformatf("SC at pc %h to %h", t.pc, a);
      if (ok) num_sc_ok++;
      else num_sc_fail++;
      if (ok && !(lr_valid && lr_addr == a)) begin
        error({at, " succeeded without an LR of that address since the last SC"});
      end else if (ok) begin
        int k = snooped_within(a & LineMask, t_prev);
        if (k >= 0) begin
          error({
                at,
                $sformatf(
                    " succeeded after an invalidating snoop of its line (accepted in cycle %0d,",
                    inv_q[k].accepted
                ),
                $sformatf(
                    " answered in %0d) that followed its LR (cycle %0d)",
                    inv_q[k].answered,
                    lr_cycle
                )
                });
        end
      end else if (lr_valid) begin
        if (snooped_maybe(a & LineMask, cycle)) num_sc_fail_snooped++;
        else if (sc_fail_cause) begin
          error({
                at,
                $sformatf(
                    " failed with no invalidating snoop of its line after its LR (cycle %0d)",
                    lr_cycle
                ),
                inv_history(a & LineMask)
                });
        end
      end
      lr_valid = 1'b0;
    end
  endfunction

  task automatic monitor_trace();
    longint unsigned t_prev = last_retire_cycle;
    for (int i = 0; i < $size(u_dut.trace_o); i++) begin
      if (u_dut.trace_o[i].valid) begin
        if (sc_check) check_trace_slot(u_dut.trace_o[i], t_prev);
        t_prev = cycle;
        last_retire_cycle = cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Request generation and the channel
  // ---------------------------------------------------------------------------------------------
  function automatic snoop_t random_snoop();
    snoop_t s;
    int unsigned k = rng.range(0, 2);
    longint unsigned lo = (k == 0) ? inval_lo : clean_lo;
    longint unsigned hi = (k == 0) ? inval_hi : clean_hi;
    s.op   = (k == 0) ? SnoopInvalidate : (k == 1) ? SnoopClean : SnoopCleanInvalidate;
    s.line = (lo + 64'(rng.range(0, int'((hi - lo) / LineBytes))) * LineBytes) & LineMask;
    if (page_lines != 0) begin
      // Only the first page_lines lines of each 4 KiB page (sets the program uses).
      s.line = (s.line & ~64'hfff) | (64'(rng.range(0, int'(page_lines) - 1)) * LineBytes);
      if (s.line < lo) s.line = lo & LineMask;
    end
    s.host  = 1'b0;
    s.agent = 1'b0;
    return s;
  endfunction

  snoop_t cur;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      open_q.delete();
      open_inv_id.delete();
      inv_q.delete();
      lr_valid = 1'b0;
      aw_mon.delete();
      w_mon.delete();
      wr_by_id.delete();
      rd_by_id.delete();
      rd_lines_by_id.delete();
      ln_wr_open.delete();
      ln_rd_open.delete();
      ln_absent.delete();
    end else begin
      automatic req_t nxt = req_o;
      cycle++;
      monitor_axi();
      monitor_trace();
      monitor_ad_updates();
      if (req_o.req_valid && rsp_i.req_ready) begin
        automatic open_t o;
        o.s = cur;
        o.accepted = cycle;
        o.b_seen = get(ln_b_seen, cur.line);
        o.wr_open = get(ln_wr_open, cur.line);
        o.b_error = get(ln_b_err, cur.line) != 0;
        open_q.push_back(o);
        if (cur.op != SnoopClean) begin
          inv_id++;
          inv_q.push_back('{line: cur.line, accepted: cycle, answered: 0, id: inv_id});
          if (inv_q.size() > InvKeep) void'(inv_q.pop_front());
          open_inv_id.push_back(inv_id);
        end else begin
          open_inv_id.push_back(0);
        end
        nxt.req_valid = 1'b0;
        num_req++;
      end else if (req_o.req_valid && cycle - req_since > ReqTimeout) begin
        error($sformatf(
              "%s of line %h not accepted within %0d cycles", cur.op.name(), cur.line, ReqTimeout));
        nxt.req_valid = 1'b0;
      end
      if (agent_on && !agent_loaded && init_img != null && bus_mem != null) begin
        automatic longint script = elm_elf_symbol("elm_agent_script");
        agent_loaded = 1'b1;
        agent.mem = bus_mem;
        if (script < 0) error("+agent=1, but the ELF has no symbol elm_agent_script");
        else begin
          automatic longint present = elm_elf_symbol("elm_agent_present");
          agent.load(init_img, longint'(script));
          // The program's sign that the agent runs (before the core can have read it).
          if (present >= 0) begin
            agent.write64(longint'(present), 64'd1, cycle);
            note_byte(longint'(present), 8'd1);
          end
        end
      end
      if (req_o.rsp_ready && rsp_i.rsp_valid) begin
        if (open_q.size() == 0) error("response without an outstanding request");
        else begin
          automatic bit by_agent = open_q[0].s.agent;
          check_response(open_q.pop_front(), rsp_i);
          if (by_agent) begin
            // The agent's access happens in the response cycle; its writes are values the
            // bytes have held, for the write-back check.
            automatic int unsigned n0 = agent.wr_q.size();
            agent.answered(cycle);
            for (int unsigned i = n0; i < agent.wr_q.size(); i++) begin
              for (int unsigned b = 0; b < 8; b++) begin
                note_byte(agent.wr_q[i].addr + 64'(b), agent.wr_q[i].data[8*b+:8]);
              end
            end
          end
          if (open_inv_id[0] != 0) inv_answered(open_inv_id[0]);
          void'(open_inv_id.pop_front());
        end
      end
      if (open_q.size() != 0 && cycle - open_q[0].accepted > RspTimeout) begin
        error($sformatf(
              "no response within %0d cycles to %s of line %h",
              RspTimeout,
              open_q[0].s.op.name(),
              open_q[0].s.line
              ));
        void'(open_q.pop_front());
        void'(open_inv_id.pop_front());
      end
      if (!nxt.req_valid && host_q.size() == 0 && agent_loaded && agent.active) begin
        automatic int unsigned op;
        automatic longint unsigned line;
        if (agent.next_request(cycle, op, line)) begin
          cur = '{op: snoop_op_e'(op), line: line, host: 1'b0, agent: 1'b1};
          nxt.req_valid = 1'b1;
          nxt.op = cur.op;
          nxt.addr = axi_addr_t'(cur.line);
          req_since = cycle;
        end
      end
      if (!nxt.req_valid && (host_q.size() != 0 ||
                             (pct != 0 && open_q.size() < MaxOpen && rng.chance(
              pct
          )))) begin
        cur = (host_q.size() != 0) ? host_q.pop_front() : random_snoop();
        nxt.req_valid = 1'b1;
        nxt.op = cur.op;
        nxt.addr = axi_addr_t'(cur.line);
        req_since = cycle;
      end
      nxt.rsp_ready = rng.chance(80);
      req_o <= nxt;
    end
  end

  // Requests still waiting at the end of the test are missing responses.
  function automatic int unsigned open_requests();
    return open_q.size() + (req_o.req_valid ? 1 : 0);
  endfunction

  function automatic void report();
    $display("snoops: %0d requests, %0d responses (%0d hit, %0d dirty), %0d bytes of writes %s",
             num_req, num_rsp, num_hit, num_dirty, num_bytes_checked, "checked");
    if (wb_check) $display("snoop write check: %0d A/D compare-and-set requests seen", num_ad_cas);
    if (sc_check) begin
      $display("snoop SC check: %0d LR, %0d SC succeeded, %0d failed", num_lr, num_sc_ok,
               num_sc_fail);
      $display("snoop SC check: %0d failed SCs had an invalidating snoop of the line after the LR",
               num_sc_fail_snooped);
    end
    if (agent_on && agent != null) $display("second agent: %s", agent.status());
  endfunction
endmodule : elm_tb_snoop
