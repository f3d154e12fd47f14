// tb_elm_biu: unit bench of the bus interface unit (elm_biu) against the reference models of
// its four requesters (biu_tb_requester) and the testbench's AXI slave model.
//
// Function: four requesters issue random reads (INCR, WRAP) and writes on four local IDs each
//   through the BIU to elm_tb_axi_slave (latency 1-60, reordering, read interleaving,
//   back-pressure everywhere; the AXI checker on the master). Checked: each response reaches its
//   requester with its local ID, data and response; memory ends as the requesters wrote it (W
//   bursts in AW order); no external ID carries two open transactions; idle_o is high exactly
//   when nothing is open. Timers on (Timeout): one response at a time is dropped and answered
//   late (+late=N, default 400): SLVERR within [Timeout, Timeout + AnswerSlack] cycles of the
//   port handshake, one timeout_o event naming it, the late response reaching nobody. R and B
//   stalled by a requester for 3 * Timeout: no timeout. Timers off, AR, AW and W taken in 10 %
//   of the cycles (ARs, AWs accepted while the master holds one). A write to a slave that takes
//   no write, and one whose W stops after a beat: answered in the same window, reported once, a
//   prefix of the burst in memory and fill beats (WSTRB = 0) for the rest, later writes whole.
//   Last, a read dropped for good: answered, idle_o high again (the quarantined ID abandoned).
// Plusargs: +seed=N, +txns=N (about the random transactions per requester, default 3000),
//   +drops=N (default 24), +late=N. Pass: the last line is PASS.
module tb_elm_biu #(
    parameter elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp  // configuration under test
);
  timeunit 1ps; timeprecision 1ps;
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned Timeout = 200;
  // Cycles beyond the timeout from the port handshake to the first answer beat: the BIU
  // starts a generated error burst only while no other burst to the port is open.
  localparam int unsigned AnswerSlack = 32;
  localparam longint unsigned DropBase = 64'h3000_0000;
  localparam longint unsigned StallBase = 64'h3800_0000;  // writes the slave stalls
  localparam int unsigned StallLen = 7;  // their AWLEN: more beats than the W slice holds
  localparam int unsigned BackPressureCycles = 4000;  // phase of slow address and W channels

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  elm_axi_req_t                             port_req                   [NumPorts];
  elm_axi_rsp_t                             port_rsp                   [NumPorts];
  elm_axi_req_t              [NumPorts-1:0] port_req_packed;
  elm_axi_rsp_t              [NumPorts-1:0] port_rsp_packed;
  elm_axi_req_t                             axi_req;
  elm_axi_rsp_t                             axi_rsp;
  elm_biu_pkg::biu_timeout_t                timeout_ev;
  logic                      [NumPorts-1:0] b_err;
  logic                                     idle;
  logic                      [        15:0] timeout_val = 16'(Timeout);
  int unsigned                              axi_open;

  // Back-pressure phase: running, and its ARs and AWs accepted while the master held one.
  bit                                       bp_phase = 1'b0;
  int unsigned                              bp_ar_accepts = 0;
  int unsigned                              bp_aw_accepts = 0;

  always #1250 clk = ~clk;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ports
    assign port_req_packed[p] = port_req[p];
    assign port_rsp[p] = port_rsp_packed[p];
    biu_tb_requester #(
        .Port(p)
    ) u_req (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_o (port_req[p]),
        .rsp_i (port_rsp[p])
    );
  end

  elm_biu #(
      .Cfg      (Cfg),
      .NumPorts (NumPorts),
      .axi_req_t(elm_axi_req_t),
      .axi_rsp_t(elm_axi_rsp_t)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .port_req_i(port_req_packed),
      .port_rsp_o(port_rsp_packed),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp),
      .timeout_i (timeout_val),
      .timeout_o (timeout_ev),
      .quiesce_i (1'b0),
      .priv_i    (1'b1),
      .b_err_o   (b_err),
      .idle_o    (idle),
      .open_ids_o()
  );

  elm_tb_axi_slave #(
      .NumIds(16)
  ) u_slave (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  elm_axi_checker #(
      .NumIds(Cfg.axi_ids)
  ) u_chk (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(axi_req),
      .rsp_i(axi_rsp),
      .ar_path_i(3'd0),
      .aw_path_i(3'd0),
      .priv_i(1'b1),
      .open_o(axi_open),
      .open_ids_o()
  );

  elm_tb_mem ref_mem;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void error(string msg);
    errors++;
    $display("BIU TB: %s (cycle %0d)", msg, cycle);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Master-side tracker: one open transaction per external ID
  // ---------------------------------------------------------------------------------------------
  bit ext_open[16];
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        if (ext_open[axi_req.ar.id])
          error($sformatf("AR on external ID %0d, still open", axi_req.ar.id));
        ext_open[axi_req.ar.id] = 1'b1;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (ext_open[axi_req.aw.id])
          error($sformatf("AW on external ID %0d, still open", axi_req.aw.id));
        ext_open[axi_req.aw.id] = 1'b1;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last) ext_open[axi_rsp.r.id] = 1'b0;
      if (axi_rsp.b_valid && axi_req.b_ready) ext_open[axi_rsp.b.id] = 1'b0;
    end
  end

  // Cycles in which the BIU back-pressures R or B on the master (its timers pause then).
  longint unsigned r_pause = 0;
  longint unsigned b_pause = 0;
  always @(posedge clk) begin
    if (rst_n && !axi_req.r_ready) r_pause++;
    if (rst_n && !axi_req.b_ready) b_pause++;
  end

  // Fill beats (WSTRB = 0) on the master; the requesters always drive every strobe.
  int unsigned fill_beats = 0;
  always @(posedge clk) begin
    if (rst_n && axi_req.w_valid && axi_rsp.w_ready && axi_req.w.strb == '0) fill_beats++;
  end

  // ---------------------------------------------------------------------------------------------
  // Timeout events against the expected drop
  // ---------------------------------------------------------------------------------------------
  bit          expect_timeout = 1'b0;
  bit          exp_write;
  int unsigned exp_port;
  int unsigned exp_lid;
  int unsigned timeouts = 0;
  always @(posedge clk) begin
    if (rst_n && timeout_ev.valid) begin
      timeouts++;
      if (!expect_timeout) begin
        error($sformatf(
              "timeout event (port %0d, local ID %0d, %s) without a dropped response",
              timeout_ev.port,
              timeout_ev.id,
              timeout_ev.write ? "write" : "read"
              ));
      end else if (timeout_ev.write != exp_write || int'(timeout_ev.port) != exp_port ||
                   int'(timeout_ev.id) != exp_lid) begin
        error($sformatf(
              "timeout event names port %0d ID %0d %s, expected port %0d ID %0d %s",
              timeout_ev.port,
              timeout_ev.id,
              timeout_ev.write ? "write" : "read",
              exp_port,
              exp_lid,
              exp_write ? "write" : "read"
              ));
      end
      expect_timeout = 1'b0;
    end
  end

  // idle_o against the requesters' and the slave's view.
  function automatic int unsigned open_all();
    int unsigned n = u_slave.open_transactions();
    n += gen_ports[0].u_req.open_count() + gen_ports[1].u_req.open_count();
    n += gen_ports[2].u_req.open_count() + gen_ports[3].u_req.open_count();
    return n;
  endfunction

  function automatic int unsigned port_errors();
    return gen_ports[0].u_req.num_errors + gen_ports[1].u_req.num_errors +
        gen_ports[2].u_req.num_errors + gen_ports[3].u_req.num_errors;
  endfunction

  function automatic void set_random(bit on);
    gen_ports[0].u_req.random_on = on;
    gen_ports[1].u_req.random_on = on;
    gen_ports[2].u_req.random_on = on;
    gen_ports[3].u_req.random_on = on;
  endfunction

  function automatic void set_valid_pct(int unsigned pct);
    gen_ports[0].u_req.valid_pct = pct;
    gen_ports[1].u_req.valid_pct = pct;
    gen_ports[2].u_req.valid_pct = pct;
    gen_ports[3].u_req.valid_pct = pct;
  endfunction

  function automatic void push_write_p(int unsigned p, longint unsigned addr, int unsigned len,
                                       int unsigned lid, bit drop, bit record);
    unique case (p)
      0: gen_ports[0].u_req.push_write(addr, len, lid, drop, record);
      1: gen_ports[1].u_req.push_write(addr, len, lid, drop, record);
      2: gen_ports[2].u_req.push_write(addr, len, lid, drop, record);
      default: gen_ports[3].u_req.push_write(addr, len, lid, drop, record);
    endcase
  endfunction

  function automatic void push_read_p(int unsigned p, longint unsigned addr, int unsigned len,
                                      int unsigned lid, bit drop);
    unique case (p)
      0: gen_ports[0].u_req.push_read(addr, len, 1'b0, lid, drop);
      1: gen_ports[1].u_req.push_read(addr, len, 1'b0, lid, drop);
      2: gen_ports[2].u_req.push_read(addr, len, 1'b0, lid, drop);
      default: gen_ports[3].u_req.push_read(addr, len, 1'b0, lid, drop);
    endcase
  endfunction

  // Expect one timeout of (write, p, lid) and wait for its requester's SLVERR answer, which must
  // come [Timeout, Timeout + pause + AnswerSlack] cycles after the port handshake (the timer's
  // start), pause being the cycles the BIU back-pressured the transaction's response channel.
  task automatic expect_answer(int unsigned p, bit write, int unsigned lid, int unsigned prior,
                               string what);
    longint unsigned start = cycle;
    longint unsigned pause0 = write ? b_pause : r_pause;
    while (answered(p) == prior && cycle - start < 20 * Timeout) @(posedge clk);
    if (answered(p) == prior) begin
      error($sformatf("%s on port %0d never answered", what, p));
    end else begin
      longint unsigned dt = answer_at(p) - issue_at(p);
      longint unsigned pause = (write ? b_pause : r_pause) - pause0;
      longint unsigned hi = 64'(Timeout) + pause + 64'(AnswerSlack);
      $display("%s on port %0d answered %0d cycles after its port handshake (%0d paused)", what, p,
               dt, pause);
      if (dt < 64'(Timeout) || dt > hi) begin
        error($sformatf(
              "answer %0d cycles after the port handshake, outside [%0d, %0d]", dt, Timeout, hi));
      end
    end
    repeat (4) @(posedge clk);
    if (expect_timeout) error($sformatf("no timeout event for the %s", what));
  endtask

  function automatic void arm_timeout(int unsigned p, bit write, int unsigned lid);
    exp_write = write;
    exp_port = p;
    exp_lid = lid;
    expect_timeout = 1'b1;
  endfunction

  // One dropped transaction on port p: a read (or a write) of a fresh line, answered late.
  task automatic drop_one(int unsigned p, bit write, int unsigned k, int unsigned late);
    longint unsigned line = DropBase + 64'(k) * 64;
    int unsigned lid = 3;
    int unsigned prior = answered(p);
    u_slave.late_cycles = late;
    if (write) u_slave.drop_write_rsp(line);
    else u_slave.drop_read(line);
    arm_timeout(p, write, lid);
    if (write) push_write_p(p, line, 1, lid, 1'b1, 1'b1);
    else push_read_p(p, line, 3, lid, 1'b1);
    expect_answer(p, write, lid, prior, $sformatf("drop %0d: %s", k, write ? "write" : "read"));
  endtask

  // The beats of a stalled write that reached memory: a prefix of the burst with its own data;
  // the others were fill beats, counted on the master.
  function automatic void check_stalled(longint unsigned addr, logic [127:0] data[$],
                                        int unsigned fills, string what);
    int unsigned written = 0;
    for (int unsigned n = 0; n < data.size(); n++) begin
      longint unsigned a = addr + 64'(n) * 16;
      bit present = u_slave.mem.words.exists(a >> 3) || u_slave.mem.words.exists((a >> 3) + 1);
      if (present) begin
        if (n != written) error($sformatf("%s: beat %0d written after an unwritten beat", what, n));
        else if (u_slave.mem.read128(a) != data[n]) begin
          error($sformatf(
                "%s: beat %0d holds %h, written %h", what, n, u_slave.mem.read128(a), data[n]));
        end
        written++;
      end
    end
    $display("%s: %0d of %0d beats written, %0d fill beats", what, written, data.size(), fills);
    if (written + fills != data.size()) begin
      error($sformatf(
            "%s: %0d beats written and %0d fill beats for a burst of %0d",
            what,
            written,
            fills,
            data.size()
            ));
    end
  endfunction

  // A write the slave stalls: hold = 1, the slave takes no write until after the answer;
  // hold = 0, it stops taking W beats after one beat of the burst for Timeout + 60 cycles.
  // Writes issued right after the answer (ports p and p + 1) must land whole.
  task automatic stall_one(int unsigned p, bit hold, int unsigned k);
    longint unsigned line = StallBase + 64'(k) * 256;
    int unsigned lid = 2;
    int unsigned prior = answered(p);
    int unsigned fills0 = fill_beats;
    string what = hold ? "write to a slave that takes no write" : "write whose W stalls";
    logic [127:0] data[$];
    if (hold) u_slave.hold_write = 1'b1;
    else u_slave.stall_w(line, 1, Timeout + 60);
    arm_timeout(p, 1'b1, lid);
    push_write_p(p, line, StallLen, lid, 1'b1, 1'b0);
    unique case (p)
      0: data = gen_ports[0].u_req.last_data;
      1: data = gen_ports[1].u_req.last_data;
      2: data = gen_ports[2].u_req.last_data;
      default: data = gen_ports[3].u_req.last_data;
    endcase
    expect_answer(p, 1'b1, lid, prior, what);
    u_slave.hold_write = 1'b0;
    push_write_p(p, line + 128, 3, 0, 1'b0, 1'b1);
    push_write_p((p + 1) % NumPorts, line + 192, 2, 1, 1'b0, 1'b1);
    wait_quiet(4 * Timeout);
    check_stalled(line, data, fill_beats - fills0, what);
  endtask

  function automatic int unsigned answered(int unsigned p);
    unique case (p)
      0: return gen_ports[0].u_req.answered_drops;
      1: return gen_ports[1].u_req.answered_drops;
      2: return gen_ports[2].u_req.answered_drops;
      default: return gen_ports[3].u_req.answered_drops;
    endcase
  endfunction

  function automatic longint unsigned issue_at(int unsigned p);
    unique case (p)
      0: return gen_ports[0].u_req.issue_cycle;
      1: return gen_ports[1].u_req.issue_cycle;
      2: return gen_ports[2].u_req.issue_cycle;
      default: return gen_ports[3].u_req.issue_cycle;
    endcase
  endfunction

  function automatic longint unsigned answer_at(int unsigned p);
    unique case (p)
      0: return gen_ports[0].u_req.answer_cycle;
      1: return gen_ports[1].u_req.answer_cycle;
      2: return gen_ports[2].u_req.answer_cycle;
      default: return gen_ports[3].u_req.answer_cycle;
    endcase
  endfunction

  task automatic wait_quiet(int unsigned limit);
    longint unsigned start = cycle;
    while (open_all() != 0 && cycle - start < limit) @(posedge clk);
    if (open_all() != 0) error($sformatf("%0d transactions still open", open_all()));
  endtask

  initial begin
    int unsigned seed = 1;
    int unsigned txns = 3000;
    int unsigned drops = 24;
    int unsigned late = 400;
    elm_tb_mem mem;
    longint unsigned t0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("txns=%d", txns));
    void'($value$plusargs("drops=%d", drops));
    void'($value$plusargs("late=%d", late));
    mem = new();
    ref_mem = new();
    for (longint unsigned a = 64'h1000_0000; a < 64'h1001_0000; a += 16) begin
      mem.write128(a, gen_ports[0].u_req.expected_data(a), '1);
    end
    u_slave.mem = mem;
    u_slave.configure(64'(seed), 1, 60, 70, 70, 1'b1);
    u_slave.ram_base = 64'h0;
    u_slave.ram_size = 64'h1_0000_0000;
    gen_ports[0].u_req.ref_mem = ref_mem;
    gen_ports[1].u_req.ref_mem = ref_mem;
    gen_ports[2].u_req.ref_mem = ref_mem;
    gen_ports[3].u_req.ref_mem = ref_mem;
    gen_ports[0].u_req.rng = new(64'(seed) * 4 + 0);
    gen_ports[1].u_req.rng = new(64'(seed) * 4 + 1);
    gen_ports[2].u_req.rng = new(64'(seed) * 4 + 2);
    gen_ports[3].u_req.rng = new(64'(seed) * 4 + 3);
    repeat (3) @(posedge clk);
    #(617) rst_n = 1'b1;
    // Random traffic with one dropped, late-answered response at a time.
    set_random(1'b1);
    for (int unsigned k = 0; k < drops; k++) begin
      repeat (txns / drops * 4) @(posedge clk);
      drop_one(k % NumPorts, (k % 3) == 1, k, late);
    end
    repeat (txns * 4) @(posedge clk);
    // Responses stalled by a requester for longer than the timeout: no timeout.
    gen_ports[1].u_req.stall_rsp = 1'b1;
    repeat (3 * Timeout) @(posedge clk);
    gen_ports[1].u_req.stall_rsp = 1'b0;
    // Address back-pressure, timers off: the slave takes an AR, AW or W beat in 10 % of the
    // cycles while every requester presents each request at once, so the AR and AW slices stay
    // full and grants meet an accept in progress (doc/units/biu.rst, "Registered grants"); the
    // same checks apply, and no timer may expire.
    timeout_val = '0;
    u_slave.ready_pct = 10;
    set_valid_pct(100);
    bp_phase = 1'b1;
    repeat (BackPressureCycles) @(posedge clk);
    bp_phase = 1'b0;
    u_slave.ready_pct = 70;
    set_valid_pct(60);
    $display("back-pressure phase: %0d AR and %0d AW accepted while the master held one",
             bp_ar_accepts, bp_aw_accepts);
    if (bp_ar_accepts == 0) error("back-pressure phase: no AR accepted while the master held one");
    if (bp_aw_accepts == 0) error("back-pressure phase: no AW accepted while the master held one");
    set_random(1'b0);
    wait_quiet(20000);
    timeout_val = 16'(Timeout);
    // Late responses done and every ID free: idle.
    t0 = cycle;
    while (!idle && cycle - t0 < 2000) @(posedge clk);
    if (!idle) error("idle_o low with no transaction open");
    // Writes the slave stalls: on the address and data, and on the data after one beat.
    stall_one(1, 1'b1, 0);
    stall_one(2, 1'b0, 1);
    t0 = cycle;
    while (!idle && cycle - t0 < 2000) @(posedge clk);
    if (!idle) error("idle_o low after the stalled writes");
    // One read dropped for good: answered with SLVERR at its timeout; its ID is abandoned
    // (quarantined), so idle_o is high again although the slave still holds the read
    // (doc/units/biu.rst: idle_o ignores abandoned IDs).
    drop_one(2, 1'b0, drops, 0);
    repeat (2000) @(posedge clk);
    if (!idle) error("idle_o low with only an abandoned ID open");
    if (timeouts != drops + 3)
      error($sformatf("%0d timeout events for %0d drops and stalls", timeouts, drops + 3));
    if (u_slave.final_check() != 0) errors++;
    if (mem.words.size() == 0) error("no write reached memory");
    foreach (ref_mem.words[k]) begin
      if (mem.words[k] != ref_mem.words[k]) begin
        error($sformatf("memory at %h holds %h, written %h", k << 3, mem.words[k], ref_mem.words[k]
              ));
        break;
      end
    end
    errors += port_errors() + u_chk.num_errors + u_slave.num_check_errors;
    $display("requests: %0d/%0d/%0d/%0d reads, %0d/%0d/%0d/%0d writes; %0d timeouts",
             gen_ports[0].u_req.num_rd, gen_ports[1].u_req.num_rd, gen_ports[2].u_req.num_rd,
             gen_ports[3].u_req.num_rd, gen_ports[0].u_req.num_wr, gen_ports[1].u_req.num_wr,
             gen_ports[2].u_req.num_wr, gen_ports[3].u_req.num_wr, timeouts);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  // Reach of the back-pressure phase: a port's AR (AW) accepted while the master holds one that
  // the slave does not take, so the slice holds a request while a grant and an accept go on.
  always @(posedge clk) begin
    if (rst_n && bp_phase) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_req.ar_valid && !axi_rsp.ar_ready && port_req[p].ar_valid && port_rsp[p].ar_ready)
          bp_ar_accepts++;
        if (axi_req.aw_valid && !axi_rsp.aw_ready && port_req[p].aw_valid && port_rsp[p].aw_ready)
          bp_aw_accepts++;
      end
    end
  end

  // idle_o never high while a requester waits for the answer of a transaction the BIU has
  // accepted (the entry is Active or Answer until the requester has its final response; an
  // abandoned transaction's requester has been answered). Sampled between clock edges, where
  // the requesters' records and the BIU's table reflect the same handshakes.
  function automatic int unsigned req_issued();
    return gen_ports[0].u_req.issued_count() + gen_ports[1].u_req.issued_count() +
        gen_ports[2].u_req.issued_count() + gen_ports[3].u_req.issued_count();
  endfunction

  always @(negedge clk) begin
    if (rst_n && idle && req_issued() != 0) begin
      error($sformatf(
            "idle_o high while requesters wait for %0d accepted transactions", req_issued()));
    end
  end
endmodule : tb_elm_biu
