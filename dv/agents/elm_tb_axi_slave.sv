// elm_tb_axi_slave: AXI4 slave memory model of the testbench (bus-functional model of the
// cluster L2 and the device space).
//
// Function: serves reads and writes from an elm_tb_mem image: 16 IDs, FIXED, INCR and WRAP
//   bursts of any size up to the 128-bit bus. Each transaction gets a latency drawn from a
//   fixed-seed generator; responses keep AXI4 order within an ID and are reordered across IDs
//   (read beats of different IDs may interleave when rd_interleave is set). AWREADY, WREADY and
//   ARREADY are deasserted and RVALID and BVALID delayed at random (back-pressure on all five
//   channels). Address ranges programmed with add_error() answer SLVERR or DECERR; addresses
//   outside RAM and the device windows answer DECERR. drop_read()/drop_write_rsp() make the
//   next transaction to any address of a 64-byte line lose its response (or answer it
//   late_cycles later). stall_w() makes the slave stop taking W beats for a while once it has
//   some beats of the next write to a line; hold_write keeps AWREADY and WREADY low (a slave
//   that takes no write). Writes to the HTIF word tohost are not stored (the HTIF handler
//   consumes them).
// Failed refills (+axi_refill_err=LO:HI, +axi_refill_err_resp=slverr|decerr, default slverr):
//   the first burst read of each 64-byte line in [LO, HI] answers every beat with the error,
//   its first beat one cycle after the address handshake whatever the back-pressure, each
//   further beat 2 to 8 cycles after the previous one (fixed seed); later reads of the line
//   answer OKAY. A load access-fault trap on the trace (note_trap) while such a read still
//   has beats to send is counted; final_check() fails a run in which no such read was made or
//   fewer than +axi_refill_err_races=N (default 1) traps came before the last beat.
// Lost-response checks: the ID of a dropped transaction must not be used again on the bus
//   while its response is owed (the late response would reach the new transaction); with
//   +fault_timeout=T the testbench's trap notices (note_trap) measure the cycles from the
//   dropped transaction's address handshake to the first trap on the trace of the expected
//   cause (+fault_cause=N, or +fault_irq=N for an interrupt), which must lie in
//   [T - TimerSkew, T + slack] (+fault_slack=N, default 32); final_check() fails a drop that
//   never happened and an expected trap that never came.
// Latency: at least one cycle from the address handshake to the first response beat.
// Handshakes: AXI4 valid/ready; payloads are held stable while valid and not ready.
module elm_tb_axi_slave #(
    parameter type req_t = elm_bus_pkg::elm_axi_req_t,  // master-to-slave channels
    parameter type rsp_t = elm_bus_pkg::elm_axi_rsp_t,  // slave-to-master channels
    parameter int unsigned NumIds = 16  // IDs the master may use
) (
    // ---- Clock and reset ------------------------------------------------------------------------
    input  logic clk_i,   // bus clock (core clock)
    input  logic rst_ni,  // asynchronous reset, active low
    // ---- AXI4 slave port ------------------------------------------------------------------------
    input  req_t req_i,   // AW, W, AR and B/R ready from the master
    output rsp_t rsp_o    // B, R and AW/W/AR ready to the master
);
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Knobs (set by the testbench before reset is released)
  // ---------------------------------------------------------------------------------------------
  elm_tb_mem       mem;  // memory image (shared)
  elm_tb_rng       rng;  // timing generator
  int unsigned     rd_lat_min = 1;  // read latency range in cycles
  int unsigned     rd_lat_max = 1;
  int unsigned     wr_lat_min = 1;  // write response latency range in cycles
  int unsigned     wr_lat_max = 1;
  int unsigned     ready_pct = 100;  // probability of AWREADY/WREADY/ARREADY per cycle
  int unsigned     valid_pct = 100;  // probability of presenting an R or B beat per cycle
  bit              rd_interleave = 1'b0;  // interleave read beats of different IDs
  longint unsigned ram_base = 64'h8000_0000;
  longint unsigned ram_size = 64'h8000_0000;
  longint unsigned tohost_addr = '1;  // HTIF tohost word (writes not stored)

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    axi_resp_e       resp;
  } region_t;
  region_t dev_win[$];  // device windows served from mem (OKAY)
  region_t err_win[$];  // ranges answering SLVERR or DECERR
  longint unsigned drop_rd_addr[$];  // next read to each address loses its data
  longint unsigned drop_wr_addr[$];  // next write to each address loses its B
  int unsigned late_cycles = 0;  // 0: dropped for good; else answered this much later
  bit hold_write = 1'b0;  // AWREADY and WREADY low while set

  // W stall: once the slave holds w_stall_after beats of the next write to w_stall_line, WREADY
  // stays low for w_stall_cycles.
  bit w_stall_armed = 1'b0;
  longint unsigned w_stall_line = 0;
  int unsigned w_stall_after = 0;
  int unsigned w_stall_cycles = 0;
  bit w_stall_pending = 1'b0;
  longint unsigned w_stall_at = 0;  // W beats accepted in all when the stall begins
  longint unsigned w_stall_until = 0;  // first cycle WREADY may rise again
  longint unsigned w_beats = 0;  // W beats accepted in all

  int unsigned num_reads = 0;  // statistics
  int unsigned num_writes = 0;
  int unsigned num_errors = 0;
  int unsigned num_check_errors = 0;  // lost-response check failures
  int unsigned num_lost_open = 0;  // transactions dropped for good (never answered)

  // Lost-response monitor: the drop taken (one per direction), its ID, cycle and whether its
  // late response is still owed; the trap window.
  localparam int unsigned TimerSkew = 4;  // the BIU's timer starts before the bus handshake
  bit              drop_armed = 1'b0;
  bit              drop_taken = 1'b0;
  bit              drop_is_write = 1'b0;
  longint unsigned drop_line = 0;
  int unsigned     drop_id = 0;
  longint unsigned drop_cycle = 0;
  bit              drop_owed = 1'b0;
  int unsigned     fault_timeout = 0;
  int unsigned     fault_slack = 32;
  int              fault_cause = -1;
  int              fault_irq = -1;
  bit              fault_seen = 1'b0;

  initial begin
    void'($value$plusargs("fault_timeout=%d", fault_timeout));
    void'($value$plusargs("fault_slack=%d", fault_slack));
    void'($value$plusargs("fault_cause=%d", fault_cause));
    void'($value$plusargs("fault_irq=%d", fault_irq));
  end

  function automatic void check_error(string msg);
    num_check_errors++;
    $display("AXI CHECK: %s (cycle %0d)", msg, cycle);
  endfunction

  // A trap on the trace: the first one of the expected cause after the drop is measured.
  function automatic void note_trap(bit intr, int unsigned cause);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned dt;
    refill_err_note_trap(intr, cause);
    if (!drop_taken || fault_seen || fault_timeout == 0) return;
    if (intr ? (fault_irq < 0 || cause != fault_irq) : (fault_cause < 0 || cause != fault_cause))
      return;
    fault_seen = 1'b1;
    dt = cycle - drop_cycle;
    lo = (fault_timeout > TimerSkew) ? 64'(fault_timeout - TimerSkew) : 0;
    hi = 64'(fault_timeout) + 64'(fault_slack);
    $display("lost response: %s of line %h (ID %0d) dropped in cycle %0d, trap (%s %0d) %0d %s",
             drop_is_write ? "write response" : "read", drop_line, drop_id, drop_cycle,
             intr ? "interrupt" : "cause", cause, dt, "cycles later");
    if (dt < lo || dt > hi) begin
      check_error($sformatf(
                  "trap %0d cycles after the dropped response, outside [%0d, %0d]", dt, lo, hi));
    end
  endfunction

  // End of test: a drop that was asked for happened, and the expected trap came.
  function automatic int unsigned final_check();
    refill_err_final();
    if (drop_armed && !drop_taken) check_error("no transaction matched the dropped line");
    if (drop_taken && fault_timeout != 0 && (fault_cause >= 0 || fault_irq >= 0) && !fault_seen)
      check_error("no trap of the expected cause after the dropped response");
    return num_check_errors;
  endfunction

  function void configure(longint unsigned seed, int unsigned lat_min, int unsigned lat_max,
                          int unsigned rdy_pct, int unsigned vld_pct, bit interleave);
    rng = new(seed);
    rd_lat_min = lat_min;
    rd_lat_max = lat_max;
    wr_lat_min = lat_min;
    wr_lat_max = lat_max;
    ready_pct = rdy_pct;
    valid_pct = vld_pct;
    rd_interleave = interleave;
  endfunction

  function void add_device_window(longint unsigned lo, longint unsigned hi);
    dev_win.push_back('{lo: lo, hi: hi, resp: AxiRespOkay});
  endfunction

  function void add_error(longint unsigned lo, longint unsigned hi, axi_resp_e resp);
    err_win.push_back('{lo: lo, hi: hi, resp: resp});
  endfunction

  function void drop_read(longint unsigned addr);
    drop_rd_addr.push_back(addr & ~64'h3f);
    drop_armed = 1'b1;
  endfunction

  function void drop_write_rsp(longint unsigned addr);
    drop_wr_addr.push_back(addr & ~64'h3f);
    drop_armed = 1'b1;
  endfunction

  function void stall_w(longint unsigned addr, int unsigned after_beats, int unsigned cycles);
    w_stall_armed  = 1'b1;
    w_stall_line   = addr & ~64'h3f;
    w_stall_after  = after_beats;
    w_stall_cycles = cycles;
  endfunction

  function automatic axi_resp_e decode(longint unsigned addr);
    foreach (err_win[i]) if (addr >= err_win[i].lo && addr <= err_win[i].hi) return err_win[i].resp;
    if (addr >= ram_base && addr - ram_base < ram_size) return AxiRespOkay;
    foreach (dev_win[i]) if (addr >= dev_win[i].lo && addr <= dev_win[i].hi) return AxiRespOkay;
    return AxiRespDecerr;
  endfunction

  // The first transaction to any address of a dropped line loses its response.
  function automatic bit take_drop(ref longint unsigned q[$], input longint unsigned addr,
                                   input bit is_write, input int unsigned id);
    foreach (q[i]) begin
      if (q[i] == (addr & ~64'h3f)) begin
        q.delete(i);
        drop_taken = 1'b1;
        drop_is_write = is_write;
        drop_line = addr & ~64'h3f;
        drop_id = id;
        drop_cycle = cycle;
        drop_owed = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Failed refills: error on every beat, first beat at once, then 2 to 8 cycles apart
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RefillErrGapMin = 2;  // cycles from one beat to the next
  localparam int unsigned RefillErrGapMax = 8;
  bit refill_err_on = 1'b0;
  longint unsigned refill_err_lo = 0;
  longint unsigned refill_err_hi = 0;
  axi_resp_e refill_err_resp = AxiRespSlverr;
  int unsigned refill_err_races_min = 1;
  bit refill_err_seen[longint unsigned];  // lines whose first refill failed
  int unsigned refill_err_open = 0;  // failed refills with beats still to send
  int unsigned num_refill_err = 0;  // failed refills made
  int unsigned num_refill_err_races = 0;  // load access faults before the last beat
  int unsigned num_refill_err_traps = 0;  // load access faults in all
  elm_tb_rng refill_err_rng;

  initial begin
    string v;
    longint unsigned lo;
    longint unsigned hi;
    if ($value$plusargs("axi_refill_err=%s", v)) begin
      if ($sscanf(v, "%h:%h", lo, hi) == 2) begin
        refill_err_on = 1'b1;
        refill_err_lo = lo;
        refill_err_hi = hi;
      end else begin
        check_error($sformatf("+axi_refill_err=%s is not LO:HI", v));
      end
    end
    if ($value$plusargs("axi_refill_err_resp=%s", v)) begin
      if (v == "decerr") refill_err_resp = AxiRespDecerr;
      else if (v != "slverr") check_error($sformatf("+axi_refill_err_resp=%s unknown", v));
    end
    void'($value$plusargs("axi_refill_err_races=%d", refill_err_races_min));
    refill_err_rng = new(64'h2ef1_11e5);
  end

  // A read to fail: a burst (a line refill) whose line is in the range and was never read.
  function automatic bit refill_err_take(axi_ax_t ar);
    longint unsigned l = 64'(ar.addr) & ~64'h3f;
    if (!refill_err_on || ar.len == 0 || l < (refill_err_lo & ~64'h3f) || l > refill_err_hi) begin
      return 1'b0;
    end
    if (refill_err_seen.exists(l)) return 1'b0;
    refill_err_seen[l] = 1'b1;
    num_refill_err++;
    refill_err_open++;
    return 1'b1;
  endfunction

  // Index of a failed refill whose next beat is due now (it goes before every other beat), or
  // -1; with interleaving off only the read on the bus may continue.
  function automatic int refill_err_pick();
    bit seen[NumIds];
    if (refill_err_open == 0) return -1;
    if (!rd_interleave && r_cur >= 0) return rd_q[r_cur].spaced ? r_cur : -1;
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].ax.id]) begin
        seen[rd_q[i].ax.id] = 1'b1;
        if (rd_q[i].spaced && !rd_q[i].lost && rd_q[i].due <= cycle) return i;
      end
    end
    return -1;
  endfunction

  // A beat of a failed refill was taken: the next one follows 2 to 8 cycles later.
  function automatic void refill_err_beat_taken(int i, bit last);
    if (last) refill_err_open--;
    else rd_q[i].due = cycle + 64'(refill_err_rng.range(RefillErrGapMin, RefillErrGapMax));
  endfunction

  function automatic void refill_err_note_trap(bit intr, int unsigned cause);
    localparam int unsigned CauseLoadAccess = 5;
    if (!refill_err_on || intr || cause != CauseLoadAccess) return;
    num_refill_err_traps++;
    if (refill_err_open != 0) num_refill_err_races++;
  endfunction

  function automatic void refill_err_final();
    if (!refill_err_on) return;
    $display("failed refills: %0d reads answered %s, %0d load access faults, %0d %s",
             num_refill_err, refill_err_resp.name(), num_refill_err_traps, num_refill_err_races,
             "of them taken before the failed read's last beat");
    if (num_refill_err == 0) check_error("+axi_refill_err given, but no refill of the range");
    else if (num_refill_err_races < refill_err_races_min) begin
      check_error($sformatf(
                  "%0d load access faults taken before a failed refill's last beat, fewer than %0d",
                  num_refill_err_races,
                  refill_err_races_min
                  ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transactions in flight
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    axi_ax_t         ax;
    longint unsigned due;      // first cycle the response may start
    int unsigned     beat;     // next read beat
    axi_resp_e       resp;
    bit              lost;     // dropped: never answered
    bit              dropped;  // the dropped transaction (answered late, or never)
    bit              spaced;   // a failed refill: beats at the failed-refill spacing
  } txn_t;

  txn_t rd_q[$];  // accepted reads, oldest first
  axi_ax_t aw_q[$];  // accepted write addresses waiting for their data
  axi_w_t w_q[$];  // accepted write beats not yet matched to an address
  txn_t b_q[$];  // writes done, waiting for their response
  longint unsigned cycle = 0;
  int r_cur = -1;  // read transaction of the beat on the bus
  int b_cur = -1;  // write transaction of the response on the bus
  longint unsigned last_due_rd[NumIds];
  longint unsigned last_due_wr[NumIds];

  function automatic longint unsigned due_after(longint unsigned now, int unsigned lo,
                                                int unsigned hi, longint unsigned prev);
    longint unsigned d = now + 64'(rng.range(lo, hi));
    return (d > prev) ? d : prev;
  endfunction

  // Index of a read transaction whose next beat may go now, or -1.
  function automatic int pick_read();
    int cand[$];
    bit seen[NumIds];
    if (!rd_interleave && r_cur >= 0) return r_cur;
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].ax.id]) begin
        seen[rd_q[i].ax.id] = 1'b1;
        if (!rd_q[i].lost && rd_q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rng.range(0, cand.size()-1)];
  endfunction

  function automatic int pick_write();
    int cand[$];
    bit seen[NumIds];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (b_q[i]) begin
      if (!seen[b_q[i].ax.id]) begin
        seen[b_q[i].ax.id] = 1'b1;
        if (!b_q[i].lost && b_q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rng.range(0, cand.size()-1)];
  endfunction

  // Perform the oldest write whose beats have all arrived.
  task automatic do_writes();
    while (aw_q.size() != 0 && w_q.size() >= int'(aw_q[0].len) + 1) begin
      axi_ax_t   ax = aw_q.pop_front();
      axi_resp_e resp = decode(64'(ax.addr));
      txn_t      t;
      for (int unsigned n = 0; n <= ax.len; n++) begin
        axi_w_t w = w_q.pop_front();
        longint unsigned a = beat_addr(ax, n);
        if (resp == AxiRespOkay) begin
          logic [15:0] strb = w.strb;
          for (int b = 0; b < 16; b++) begin
            if ((({a[63:4], 4'h0} + 64'(b)) & ~64'h7) == tohost_addr) strb[b] = 1'b0;
          end
          mem.write128(a, w.data, strb);
        end
      end
      num_writes++;
      if (resp != AxiRespOkay) num_errors++;
      t.ax = ax;
      t.resp = resp;
      t.beat = 0;
      t.lost = take_drop(drop_wr_addr, 64'(ax.addr), 1'b1, int'(ax.id));
      t.dropped = t.lost;
      if (t.lost && late_cycles != 0) begin
        t.lost = 1'b0;
        t.due  = cycle + late_cycles;
      end else begin
        t.due = due_after(cycle, wr_lat_min, wr_lat_max, last_due_wr[ax.id]);
      end
      if (t.lost) num_lost_open++;
      last_due_wr[ax.id] = t.due;
      b_q.push_back(t);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Channel state machine: one procedural block, outputs registered
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_cur = -1;
      b_cur = -1;
      num_lost_open = 0;
      foreach (last_due_rd[i]) last_due_rd[i] = 0;
      foreach (last_due_wr[i]) last_due_wr[i] = 0;
      if (rng == null) rng = new(1);
    end else begin
      automatic rsp_t nxt = rsp_o;
      cycle++;
      // Address and data acceptance.
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        txn_t t;
        t.ax   = req_i.ar;
        t.beat = 0;
        t.resp = decode(64'(req_i.ar.addr));
        if (drop_owed && !drop_is_write && int'(req_i.ar.id) == drop_id) begin
          check_error(
              $sformatf(
              "read ID %0d used again while the dropped read's response is %s", drop_id, "owed"));
        end
        t.lost = take_drop(drop_rd_addr, 64'(req_i.ar.addr), 1'b0, int'(req_i.ar.id));
        t.dropped = t.lost;
        t.spaced = 1'b0;
        if (t.lost && late_cycles != 0) begin
          t.lost = 1'b0;
          t.due  = cycle + late_cycles;
        end else begin
          t.due = due_after(cycle, rd_lat_min, rd_lat_max, last_due_rd[req_i.ar.id]);
        end
        if (!t.lost && refill_err_take(req_i.ar)) begin
          t.spaced = 1'b1;
          t.resp   = refill_err_resp;
          t.due    = cycle;
        end
        if (t.lost) num_lost_open++;
        last_due_rd[req_i.ar.id] = t.due;
        rd_q.push_back(t);
        num_reads++;
        if (t.resp != AxiRespOkay) num_errors++;
      end
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        if (drop_owed && drop_is_write && int'(req_i.aw.id) == drop_id) begin
          check_error($sformatf("write ID %0d used again while the dropped B is owed", drop_id));
        end
        if (w_stall_armed && (64'(req_i.aw.addr) & ~64'h3f) == w_stall_line) begin
          // Beats still owed to the earlier addresses come first (W follows AW order).
          automatic longint owed = -longint'(w_q.size());
          foreach (aw_q[i]) owed += longint'(aw_q[i].len) + 1;
          if (owed < 0) owed = 0;
          w_stall_armed = 1'b0;
          w_stall_pending = 1'b1;
          w_stall_at = w_beats + 64'(owed) + 64'(w_stall_after);
        end
        aw_q.push_back(req_i.aw);
      end
      if (req_i.w_valid && rsp_o.w_ready) begin
        w_q.push_back(req_i.w);
        w_beats++;
      end
      if (w_stall_pending && w_beats >= w_stall_at) begin
        w_stall_pending = 1'b0;
        w_stall_until   = cycle + 64'(w_stall_cycles);
      end
      do_writes();
      // Read data channel.
      if (rsp_o.r_valid && req_i.r_ready) begin
        rd_q[r_cur].beat++;
        if (rd_q[r_cur].spaced) refill_err_beat_taken(r_cur, rsp_o.r.last);
        if (rsp_o.r.last) begin
          if (rd_q[r_cur].dropped) drop_owed = 1'b0;
          rd_q.delete(r_cur);
          r_cur = -1;
        end
        nxt.r_valid = 1'b0;
      end
      if (!nxt.r_valid && (refill_err_pick() >= 0 || rng.chance(valid_pct))) begin
        automatic int i = (refill_err_pick() >= 0) ? refill_err_pick() : pick_read();
        if (i >= 0 && rd_q[i].due <= cycle) begin
          automatic longint unsigned a = beat_addr(rd_q[i].ax, rd_q[i].beat);
          r_cur = i;
          nxt.r_valid = 1'b1;
          nxt.r.id = rd_q[i].ax.id;
          nxt.r.resp = rd_q[i].resp;
          nxt.r.data = (rd_q[i].resp == AxiRespOkay) ? mem.read128(a) : '0;
          nxt.r.last = (rd_q[i].beat == int'(rd_q[i].ax.len));
        end
      end
      // Write response channel.
      if (rsp_o.b_valid && req_i.b_ready) begin
        if (b_q[b_cur].dropped) drop_owed = 1'b0;
        b_q.delete(b_cur);
        b_cur = -1;
        nxt.b_valid = 1'b0;
      end
      if (!nxt.b_valid && rng.chance(valid_pct)) begin
        automatic int i = pick_write();
        if (i >= 0) begin
          b_cur = i;
          nxt.b_valid = 1'b1;
          nxt.b.id = b_q[i].ax.id;
          nxt.b.resp = b_q[i].resp;
        end
      end
      // Ready back-pressure for the next cycle.
      nxt.ar_ready = rng.chance(ready_pct);
      nxt.aw_ready = rng.chance(ready_pct) && !hold_write;
      nxt.w_ready = rng.chance(ready_pct) && (w_q.size() < 512) && !hold_write &&
          (cycle + 1 >= w_stall_until);
      rsp_o <= nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read-sensitive device register (+dev_count_reg=ADDR, hex): a read of its doubleword returns
  // the number of reads of it so far, this one included (1 for the first). The count is written
  // into the image at the read's address handshake, before its beat can go (latency at least
  // one cycle). dev_count_reads is the register's read count.
  // ---------------------------------------------------------------------------------------------
  longint unsigned dev_count_addr = '1;  // doubleword address of the register, or all ones
  longint unsigned dev_count_reads = 0;  // reads of the register

  initial begin : dev_count_setup
    longint unsigned a;
    if ($value$plusargs("dev_count_reg=%h", a)) dev_count_addr = a & ~64'h7;
  end

  always @(posedge clk_i) begin : dev_count_read
    if (rst_ni && req_i.ar_valid && rsp_o.ar_ready && dev_count_addr != '1 &&
        (64'(req_i.ar.addr) & ~64'h7) == dev_count_addr) begin
      dev_count_reads++;
      mem.write64(dev_count_addr, dev_count_reads, 8'hff);
    end
  end

  // Transactions that have not completed (for end-of-test and safe-state checks).
  function automatic int unsigned open_transactions();
    return rd_q.size() + aw_q.size() + b_q.size();
  endfunction

endmodule : elm_tb_axi_slave
