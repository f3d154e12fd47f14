// Directed check of the DC2 write rules of the L1 data cache (elm_dcache_dc2 alone, Application
// configuration, two pipes), with the DC1 results forced. Expected outcomes are the rules of the
// D-cache specification ("Writes on any port", "Tag-parity drops and writes in flight"):
// - two writes with a DC1 hit in one DC2 cycle: the lower pipe's answers DcConflict, the last
//   pipe's is answered DcHit and its word is the DC3 write of the next cycle; with the last
//   pipe's write in port conflict the lower one is performed;
// - a write hit into a way that the other pipe drops for a tag-parity error in the same cycle
//   (either pipe order) answers DcConflict and writes nothing;
// - a tag-parity drop in the DC3 cycle of a write into the failed way is an uncorrected event;
// - a write hit into a way the snoop drops for tag parity in the same cycle answers DcConflict,
//   a write into another way of that set is performed.
module tb_elm_dcache_dc2_rules;
  import elm_pkg::*;
  import elm_mem_pkg::*;

  localparam elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp;
  localparam int unsigned NumAgus = Cfg.num_agus;
  localparam int unsigned NumWays = Cfg.dcache_ways;
  localparam int unsigned NumSets = elm_cfg_pkg::dcache_sets(Cfg);
  localparam int unsigned NumMshrs = Cfg.mshr_entries;
  localparam int unsigned WayW = elm_cfg_pkg::idx_width(NumWays);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned BankW = $clog2(LineWords);
  localparam int unsigned LineW = PAddrWidth - SetIdxLsb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NumAgus-1:0] d1_vld;
  dc_req_t [NumAgus-1:0] d1_req;
  logic [NumAgus-1:0] d1_hit;
  logic [NumAgus-1:0][WayW-1:0] d1_way;
  logic [NumAgus-1:0][CodeWidth-1:0] d1_code;
  logic [NumAgus-1:0] d1_conflict;
  logic [NumAgus-1:0][NumWays-1:0] d1_perr;
  logic [NumAgus-1:0] d1_perr_dirty;
  dc_rsp_t [NumAgus-1:0] rsp;
  logic [NumSets-1:0][NumWays-1:0] valid;
  logic [NumSets-1:0][NumWays-1:0] dirty;
  logic [SetW-1:0] snp_set;
  logic [NumWays-1:0] snp_drop;
  logic [NumAgus-1:0] inv_valid;
  logic [NumAgus-1:0][NumWays-1:0] inv_ways;
  logic [NumAgus-1:0] ev_want;
  elm_safety_pkg::err_event_t [NumAgus-1:0] ev;
  logic dc3_valid;
  logic [SetW-1:0] dc3_set;
  logic [WayW-1:0] dc3_way;
  logic [BankW-1:0] dc3_bank;
  logic [CodeWidth-1:0] dc3_code;
  int unsigned errors = 0;

  /* verilator lint_off PINCONNECTEMPTY */
  elm_dcache_dc2 #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .d1_vld_i        (d1_vld),
      .d1_req_i        (d1_req),
      .d1_hit_i        (d1_hit),
      .d1_tag_hit_i    (d1_hit),
      .d1_mshr_only_i  ('0),
      .d1_way_i        (d1_way),
      .d1_code_i       (d1_code),
      .d1_conflict_i   (d1_conflict),
      .d1_mshr_match_i ('0),
      .d1_vic_valid_i  ('1),
      .d1_vic_way_i    ('0),
      .d1_vic_tag_i    ('0),
      .d1_poisoned_i   ('0),
      .d1_perr_i       (d1_perr),
      .d1_perr_dirty_i (d1_perr_dirty),
      .dc_kill_i       ('0),
      .dc_rsp_o        (rsp),
      .valid_i         (valid),
      .dirty_i         (dirty),
      .mshr_busy_i     ('0),
      .mshr_line_i     ('0),
      .mshr_way_i      ('0),
      .mshr_free_i     (1'b1),
      .mshr_alloc_idx_i('0),
      .wbb_free_i      (1'b1),
      .res_valid_i     (1'b0),
      .res_addr_i      ('0),
      .snp_open_i      (1'b0),
      .snp_line_i      ('0),
      .snp_resv_i      (1'b0),
      .snp_set_i       (snp_set),
      .snp_way_i       ('0),
      .snp_drop_i      (snp_drop),
      .ev_busy_i       (1'b0),
      .alloc_valid_o   (),
      .alloc_pa_o      (),
      .alloc_way_o     (),
      .alloc_set_o     (),
      .alloc_evict_o   (),
      .alloc_vic_tag_o (),
      .hit_ok_o        (),
      .s2_tag_hit_o    (),
      .s2_way_o        (),
      .s2_op_o         (),
      .s2_pa_o         (),
      .sc_clear_o      (),
      .inv_valid_o     (inv_valid),
      .inv_set_o       (),
      .inv_ways_o      (inv_ways),
      .drain_busy_o    (),
      .poison_drop_o   (),
      .ev_want_o       (ev_want),
      .ev_o            (ev),
      .dc3_valid_o     (dc3_valid),
      .dc3_scrub_o     (),
      .dc3_set_o       (dc3_set),
      .dc3_way_o       (dc3_way),
      .dc3_bank_o      (dc3_bank),
      .dc3_code_o      (dc3_code)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic logic [CodeWidth-1:0] encode(word_t data);
    return {elm_secded72_pkg::check_bits(data), data};
  endfunction

  function automatic paddr_t pa_of(int unsigned set, int unsigned bank);
    return paddr_t'(64'h8000_0000) | paddr_t'(set << SetIdxLsb) | paddr_t'(bank << BankLsb);
  endfunction

  task automatic idle_inputs();
    d1_vld        = '0;
    d1_req        = '0;
    d1_hit        = '0;
    d1_way        = '0;
    d1_conflict   = '0;
    d1_perr       = '0;
    d1_perr_dirty = '0;
    for (int p = 0; p < NumAgus; p++) d1_code[p] = encode(64'h1111_2222_3333_4444);
  endtask

  // A lookup of pipe p in DC1 in this cycle (registered at the next edge).
  task automatic put(int unsigned p, dc_op_e op, int unsigned set, int unsigned way,
                     int unsigned bank, word_t wdata, logic hit, logic conflict,
                     logic [NumWays-1:0] perr);
    d1_vld[p]       = 1'b1;
    d1_req[p].valid = 1'b1;
    d1_req[p].op    = op;
    d1_req[p].pa    = pa_of(set, bank);
    d1_req[p].be    = '1;
    d1_req[p].wdata = wdata;
    d1_hit[p]       = hit;
    d1_way[p]       = WayW'(way);
    d1_conflict[p]  = conflict;
    d1_perr[p]      = perr;
  endtask

  task automatic expect_status(string what, int unsigned p, dc_status_e st);
    if (!rsp[p].valid || rsp[p].status != st) begin
      $display("FAIL: %s: pipe %0d status %s, expected %s", what, p, rsp[p].status.name(),
               st.name());
      errors++;
    end else begin
      $display("ok: %s: pipe %0d %s", what, p, st.name());
    end
  endtask

  task automatic expect_dc3(string what, logic vld, int unsigned set, int unsigned way,
                            int unsigned bank, word_t data);
    if (dc3_valid !== vld || (vld && (dc3_set != SetW'(set) || dc3_way != WayW'(way) ||
        dc3_bank != BankW'(bank) || dc3_code != encode(
            data
        )))) begin
      $display("FAIL: %s: DC3 valid %b set %0d way %0d bank %0d code %h", what, dc3_valid, dc3_set,
               dc3_way, dc3_bank, dc3_code);
      errors++;
    end else begin
      $display("ok: %s: DC3 write %b", what, vld);
    end
  endtask

  // DC1 inputs are applied after the falling edge, registered at the rising edge; the DC2
  // outcome is sampled one cycle later, after the next falling edge.
  task automatic step();
    @(posedge clk);
    @(negedge clk);
  endtask

  initial begin
    idle_inputs();
    valid    = '1;
    dirty    = '0;
    snp_set  = '0;
    snp_drop = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // One write per cycle: pipe 0's drain beside the last pipe's write hit.
    put(0, DcOpStore, 1, 0, 2, 64'hA0A0_0000_0000_0001, 1'b1, 1'b0, '0);
    put(1, DcOpStore, 2, 1, 3, 64'hB1B1_0000_0000_0002, 1'b1, 1'b0, '0);
    step();
    idle_inputs();
    expect_status("two writes, lower pipe", 0, DcConflict);
    expect_status("two writes, last pipe", 1, DcHit);
    step();
    expect_dc3("two writes: the last pipe's word", 1'b1, 2, 1, 3, 64'hB1B1_0000_0000_0002);

    // The last pipe's write in port conflict: the lower one is performed.
    put(0, DcOpStore, 3, 2, 4, 64'hA0A0_0000_0000_0003, 1'b1, 1'b0, '0);
    put(1, DcOpStore, 4, 3, 5, 64'hB1B1_0000_0000_0004, 1'b1, 1'b1, '0);
    step();
    idle_inputs();
    expect_status("last pipe in conflict, lower write", 0, DcHit);
    expect_status("last pipe in conflict", 1, DcConflict);
    step();
    expect_dc3("last pipe in conflict: the lower pipe's word", 1'b1, 3, 2, 4,
               64'hA0A0_0000_0000_0003);

    // Tag-parity drop by pipe 0 (its copy) of the way that pipe 1 writes through its copy.
    put(0, DcOpLoad, 5, 0, 0, '0, 1'b0, 1'b0, NumWays'(1) << 2);
    put(1, DcOpStore, 5, 2, 1, 64'hB1B1_0000_0000_0005, 1'b1, 1'b0, '0);
    step();
    idle_inputs();
    expect_status("write into a way dropped by pipe 0", 1, DcConflict);
    if (!(inv_valid[0] && inv_ways[0][2])) begin
      $display("FAIL: pipe 0 did not drop way 2 for its tag-parity error");
      errors++;
    end
    step();
    expect_dc3("write into a way dropped by pipe 0", 1'b0, 0, 0, 0, '0);

    // The same with the pipes swapped.
    put(0, DcOpStore, 6, 3, 1, 64'hA0A0_0000_0000_0006, 1'b1, 1'b0, '0);
    put(1, DcOpLoad, 6, 0, 0, '0, 1'b0, 1'b0, NumWays'(1) << 3);
    step();
    idle_inputs();
    expect_status("write into a way dropped by pipe 1", 0, DcConflict);
    step();
    expect_dc3("write into a way dropped by pipe 1", 1'b0, 0, 0, 0, '0);

    // A drop in the DC3 cycle of a write into the failed way: the write's data is lost, so
    // the event is uncorrected (the dirty bit is not set yet).
    put(0, DcOpStore, 7, 4, 2, 64'hA0A0_0000_0000_0007, 1'b1, 1'b0, '0);
    step();
    idle_inputs();
    expect_status("write before the drop", 0, DcHit);
    put(1, DcOpLoad, 7, 0, 0, '0, 1'b0, 1'b0, NumWays'(1) << 4);
    step();
    idle_inputs();
    // The load finds no other hit: it takes the precise exception itself (DcHit, ecc_err).
    if (!(ev[1].err.valid && ev[1].err.uncorrectable && rsp[1].valid &&
          (rsp[1].status == DcHit) && rsp[1].ecc_err)) begin
      $display("FAIL: drop in the DC3 cycle of a write into the way: event valid %b unc %b",
               ev[1].err.valid, ev[1].err.uncorrectable);
      errors++;
    end else begin
      $display("ok: drop in the DC3 cycle of a write into the way: uncorrected event");
    end

    // A write into a way the snoop drops for tag parity in the same cycle.
    step();
    put(0, DcOpStore, 8, 5, 1, 64'hA0A0_0000_0000_0008, 1'b1, 1'b0, '0);
    step();
    snp_set  = SetW'(8);
    snp_drop = NumWays'(1) << 5;
    #1;
    idle_inputs();
    expect_status("write into a way the snoop drops", 0, DcConflict);
    step();
    expect_dc3("write into a way the snoop drops", 1'b0, 0, 0, 0, '0);
    snp_drop = NumWays'(1) << 6;
    put(0, DcOpStore, 8, 5, 1, 64'hA0A0_0000_0000_0009, 1'b1, 1'b0, '0);
    step();
    idle_inputs();
    expect_status("write into another way of the snooped set", 0, DcHit);
    step();
    expect_dc3("write into another way of the snooped set", 1'b1, 8, 5, 1, 64'hA0A0_0000_0000_0009);
    snp_drop = '0;

    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "time-out");
  end

endmodule
