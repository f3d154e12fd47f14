// Directed check of the snoop rules against write-backs and tag-parity events
// (elm_dcache_snoop alone, Application configuration), with a model of the valid and dirty bits
// that applies the snoop's line updates. Expected behaviour from the D-cache specification
// ("Snoops", "Ordering"):
// - a snoop of a line that is valid and clean in the tags while a write-back of that line waits
//   for its B (a clean sweep ended early) is answered only after that B, hit = dirty = 1, and
//   with ERROR when that B was SLVERR;
// - a snoop whose SnpAct waits for a write-back buffer entry logs its tag-parity event once;
// - after 4 cycles of asking for an entry it has priority over dirty victims (wbb_prio_o) until
//   it has its entry, and it then answers hit = dirty = 1 after its own write-back's B.
module tb_elm_dcache_snoop_rules;
  import elm_pkg::*;
  import elm_mem_pkg::*;

  localparam elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp;
  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg);
  localparam int unsigned NumMshrs = Cfg.mshr_entries;
  localparam int unsigned NumWbb = Cfg.wbb_entries;
  localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays);
  localparam int unsigned WbbW = elm_cfg_pkg::idx_width(NumWbb);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned LineW = PAddrWidth - SetIdxLsb;
  localparam int unsigned TagEntryW = TagWidth + 1;

  typedef logic [LineW-1:0] line_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  elm_bus_pkg::elm_snoop_req_t snp_req;
  elm_bus_pkg::elm_snoop_rsp_t snp_rsp;
  logic tag_req;
  logic [SetW-1:0] tag_set;
  logic [NumWays-1:0][TagEntryW-1:0] tag_rdata;
  logic [NumSets-1:0][NumWays-1:0] valid;
  logic [NumSets-1:0][NumWays-1:0] dirty;
  logic upd_valid;
  logic [SetW-1:0] upd_set;
  logic [NumWays-1:0] upd_inv;
  logic [NumWays-1:0] upd_clean;
  logic [NumWbb-1:0] wbb_busy;
  logic [NumWbb-1:0][LineW-1:0] wbb_line;
  logic [NumWbb-1:0] wbb_done;
  logic wbb_done_err;
  logic wbb_prio;
  logic rsv_req;
  logic rsv_gnt_en;
  logic rd_req;
  logic [WbbW-1:0] rd_wbb;
  logic ev_want;
  elm_safety_pkg::err_event_t ev;
  int unsigned ev_count = 0;
  int unsigned errors = 0;

  /* verilator lint_off PINCONNECTEMPTY */
  elm_dcache_snoop #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .snoop_req_i   (snp_req),
      .snoop_rsp_o   (snp_rsp),
      .held_i        (1'b0),
      .cln_active_i  (1'b0),
      .mshr_busy_i   ('0),
      .mshr_line_i   ('0),
      .busy_o        (),
      .waiting_o     (),
      .tag_req_o     (tag_req),
      .tag_steal_o   (),
      .tag_set_o     (tag_set),
      .tag_gnt_i     (tag_req),
      .tag_rdata_i   (tag_rdata),
      .valid_i       (valid),
      .dirty_i       (dirty),
      .dc3_valid_i   (1'b0),
      .dc3_scrub_i   (1'b0),
      .dc3_set_i     ('0),
      .dc3_way_i     ('0),
      .drop_o        (),
      .upd_valid_o   (upd_valid),
      .upd_set_o     (upd_set),
      .upd_inv_o     (upd_inv),
      .upd_clean_o   (upd_clean),
      .open_o        (),
      .line_o        (),
      .resv_o        (),
      .resv_set_o    (),
      .resv_way_o    (),
      .snoop_inv_o   (),
      .wbb_busy_i    (wbb_busy),
      .wbb_line_i    (wbb_line),
      .wbb_done_i    (wbb_done),
      .wbb_done_err_i(wbb_done_err),
      .wbb_free_idx_i(WbbW'(2)),
      .wbb_prio_o    (wbb_prio),
      .rsv_req_o     (rsv_req),
      .rsv_gnt_i     (rsv_req && rsv_gnt_en),
      .rd_req_o      (rd_req),
      .rd_way_o      (),
      .rd_wbb_o      (rd_wbb),
      .rd_gnt_i      (rd_req),
      .ev_want_o     (ev_want),
      .ev_o          (ev),
      .ev_grant_i    (ev_want)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line-state model: the snoop's invalidations and cleanings take effect at the edge.
  always @(posedge clk) begin : lstate_model
    if (upd_valid) begin
      valid[upd_set] <= valid[upd_set] & ~upd_inv;
      dirty[upd_set] <= dirty[upd_set] & ~upd_inv & ~upd_clean;
    end
    if (rst_n && ev.err.valid) ev_count <= ev_count + 1;
  end

  function automatic logic [TagEntryW-1:0] tag_entry(logic [TagWidth-1:0] tag, logic bad);
    return {(^tag) ^ bad, tag};
  endfunction

  localparam line_t LineL = line_t'(50'h2_0000_0143);  // set 3
  localparam line_t LineM = line_t'(50'h2_0000_0285);  // set 5

  task automatic snoop(elm_bus_pkg::snoop_op_e op, line_t line);
    snp_req.req_valid = 1'b1;
    snp_req.op        = op;
    snp_req.addr      = elm_bus_pkg::axi_addr_t'({line, 6'b0});
    while (!snp_rsp.req_ready) @(negedge clk);
    @(negedge clk);
    snp_req.req_valid = 1'b0;
  endtask

  task automatic wait_rsp(int unsigned max, output int unsigned cycles);
    cycles = 0;
    while (!snp_rsp.rsp_valid && cycles < max) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  task automatic take_rsp(string what, logic hit, logic dirty_exp, elm_bus_pkg::snoop_resp_e resp);
    int unsigned c;
    wait_rsp(100, c);
    if (!snp_rsp.rsp_valid) begin
      $display("FAIL: %s: no response", what);
      errors++;
      return;
    end
    if (snp_rsp.hit != hit || snp_rsp.dirty != dirty_exp || snp_rsp.resp != resp) begin
      $display("FAIL: %s: hit %b dirty %b resp %s, expected hit %b dirty %b resp %s", what,
               snp_rsp.hit, snp_rsp.dirty, snp_rsp.resp.name(), hit, dirty_exp, resp.name());
      errors++;
    end else begin
      $display("ok: %s: hit %b dirty %b %s", what, hit, dirty_exp, resp.name());
    end
    snp_req.rsp_ready = 1'b1;
    @(negedge clk);
    snp_req.rsp_ready = 1'b0;
  endtask

  // A write-back of LineL in entry 1 waits for its B; the line is valid and clean in way 3.
  task automatic pending_wb_case(string what, logic b_err);
    int unsigned c;
    valid       = '0;
    dirty       = '0;
    valid[3][3] = 1'b1;
    tag_rdata   = '0;
    for (int w = 0; w < NumWays; w++) tag_rdata[w] = tag_entry(TagWidth'(w + 100), 1'b0);
    tag_rdata[3] = tag_entry(LineL[LineW-1:SetW], 1'b0);
    wbb_busy     = '0;
    wbb_busy[1]  = 1'b1;
    wbb_line[1]  = LineL;
    snoop(elm_bus_pkg::SnoopClean, LineL);
    wait_rsp(30, c);
    if (snp_rsp.rsp_valid) begin
      $display("FAIL: %s: answered while the write-back of the line waits for its B", what);
      errors++;
    end else begin
      $display("ok: %s: no response while the write-back waits for its B", what);
    end
    // The B of that write-back: the entry is free from the next cycle.
    wbb_done[1]  = 1'b1;
    wbb_done_err = b_err;
    @(negedge clk);
    wbb_done     = '0;
    wbb_done_err = 1'b0;
    wbb_busy[1]  = 1'b0;
    take_rsp(what, 1'b1, 1'b1, b_err ? elm_bus_pkg::SnoopRespError : elm_bus_pkg::SnoopRespOkay);
  endtask

  initial begin
    int unsigned c;
    int unsigned asked;
    snp_req      = '0;
    valid        = '0;
    dirty        = '0;
    tag_rdata    = '0;
    wbb_busy     = '0;
    wbb_line     = '0;
    wbb_done     = '0;
    wbb_done_err = 1'b0;
    rsv_gnt_en   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    pending_wb_case("snoop of a clean line with its write-back waiting for B", 1'b0);
    pending_wb_case("the same with SLVERR on that B", 1'b1);

    // LineM dirty in way 2; way 5 of its set fails tag parity. The entry is refused for a while.
    valid       = '0;
    dirty       = '0;
    valid[5][2] = 1'b1;
    dirty[5][2] = 1'b1;
    valid[5][5] = 1'b1;
    for (int w = 0; w < NumWays; w++) tag_rdata[w] = tag_entry(TagWidth'(w + 200), 1'b0);
    tag_rdata[2] = tag_entry(LineM[LineW-1:SetW], 1'b0);
    tag_rdata[5] = tag_entry(TagWidth'(205), 1'b1);
    ev_count     = 0;
    snoop(elm_bus_pkg::SnoopClean, LineM);
    asked = 0;
    c     = 0;
    while (asked < 12 && c < 100) begin
      if (rsv_req) begin
        asked++;
        if (asked <= 4 && wbb_prio) begin
          $display("FAIL: write-back priority after %0d cycles of asking (before 5)", asked);
          errors++;
        end
      end
      @(negedge clk);
      c++;
    end
    if (asked < 12) $fatal(1, "the snoop did not ask for a write-back entry");
    if (!wbb_prio) begin
      $display("FAIL: no write-back priority after %0d cycles of asking", asked);
      errors++;
    end else begin
      $display("ok: write-back priority after 4 cycles of asking");
    end
    if (ev_count != 1) begin
      $display("FAIL: %0d tag-parity events while waiting for an entry, expected 1", ev_count);
      errors++;
    end else begin
      $display("ok: one tag-parity event while waiting for an entry");
    end
    if (valid[5][5]) begin
      $display("FAIL: the way with the tag-parity error is still valid");
      errors++;
    end
    rsv_gnt_en = 1'b1;
    @(negedge clk);
    rsv_gnt_en = 1'b0;
    if (wbb_prio) begin
      $display("FAIL: write-back priority kept after the entry was granted");
      errors++;
    end
    // Its own write-back: busy until the B.
    wbb_busy[2] = 1'b1;
    wbb_line[2] = LineM;
    repeat (5) @(negedge clk);
    wbb_done[2] = 1'b1;
    @(negedge clk);
    wbb_done    = '0;
    wbb_busy[2] = 1'b0;
    take_rsp("snoop after its own write-back", 1'b1, 1'b1, elm_bus_pkg::SnoopRespOkay);
    if (ev_count != 1) begin
      $display("FAIL: %0d tag-parity events in all, expected 1", ev_count);
      errors++;
    end

    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "time-out");
  end

endmodule
