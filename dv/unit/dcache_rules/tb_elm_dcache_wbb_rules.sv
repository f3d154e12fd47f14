// Directed check of the write-back buffer's send order (elm_dcache_wbb alone, Application
// configuration, four entries). Expected order from the D-cache specification ("Write-back
// buffer", "Send order"): entries send oldest capture first, not lowest index first, and an
// entry does not send its AW while another entry of the same line waits for its B, while a
// younger entry of another line may pass it. The AXI model holds AW ready low at first, accepts
// every W beat and answers B only when the test says so.
module tb_elm_dcache_wbb_rules;
  import elm_pkg::*;
  import elm_mem_pkg::*;

  localparam elm_cfg_pkg::elm_cfg_t Cfg = elm_cfg_pkg::ElmCfgApp;
  localparam int unsigned NumWbb = Cfg.wbb_entries;
  localparam int unsigned WbbW = elm_cfg_pkg::idx_width(NumWbb);
  localparam int unsigned LineW = PAddrWidth - SetIdxLsb;

  typedef logic [LineW-1:0] line_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic reserve_valid;
  line_t reserve_line;
  logic free;
  logic [WbbW-1:0] free_idx;
  logic fill_valid;
  logic [WbbW-1:0] fill_idx;
  logic [LineWords-1:0][CodeWidth-1:0] fill_code;
  elm_bus_pkg::elm_axi_req_t axi_req;
  elm_bus_pkg::elm_axi_rsp_t axi_rsp;
  logic aw_ready;
  logic b_valid;
  logic [WbbW-1:0] b_id;

  line_t aw_lines[$];
  int unsigned aw_ids[$];
  int unsigned b_count = 0;
  int unsigned errors = 0;

  /* verilator lint_off PINCONNECTEMPTY */
  elm_dcache_wbb #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reserve_valid_i(reserve_valid),
      .reserve_line_i (reserve_line),
      .free_o         (free),
      .free_idx_o     (free_idx),
      .fill_valid_i   (fill_valid),
      .fill_idx_i     (fill_idx),
      .fill_code_i    (fill_code),
      .busy_o         (),
      .line_o         (),
      .done_o         (),
      .done_err_o     (),
      .bus_err_o      (),
      .err_o          (),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // AXI model: AW ready as the test sets it, W always ready; every AW is recorded.
  always @(posedge clk) begin : axi_log
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
      aw_lines.push_back(line_t'(axi_req.aw.addr >> SetIdxLsb));
      aw_ids.push_back(int'(axi_req.aw.id));
    end
  end

  always_comb begin : axi_ready
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = 1'b1;
    axi_rsp.b_valid  = b_valid;
    axi_rsp.b.id     = elm_bus_pkg::axi_id_t'(b_id);
    axi_rsp.b.resp   = elm_bus_pkg::AxiRespOkay;
  end

  function automatic logic [LineWords-1:0][CodeWidth-1:0] codes(line_t line);
    logic [LineWords-1:0][CodeWidth-1:0] c;
    for (int unsigned b = 0; b < LineWords; b++) begin
      word_t d;
      d    = {line[31:0], 32'(b)};
      c[b] = {elm_secded72_pkg::check_bits(d), d};
    end
    return c;
  endfunction

  // Reserve the lowest free entry for a line; returns the entry.
  task automatic reserve(line_t line, output int unsigned idx);
    if (!free) $fatal(1, "no free write-back entry");
    idx           = int'(free_idx);
    reserve_valid = 1'b1;
    reserve_line  = line;
    @(negedge clk);
    reserve_valid = 1'b0;
  endtask

  task automatic fill(int unsigned idx, line_t line);
    fill_valid = 1'b1;
    fill_idx   = WbbW'(idx);
    fill_code  = codes(line);
    @(negedge clk);
    fill_valid = 1'b0;
  endtask

  task automatic b_resp(int unsigned idx);
    b_valid = 1'b1;
    b_id    = WbbW'(idx);
    @(negedge clk);
    b_valid = 1'b0;
    b_count++;
  endtask

  task automatic expect_aws(string what, int unsigned n, line_t lines[$]);
    int unsigned k;
    k = 0;
    while (aw_lines.size() < n && k < 200) begin
      @(negedge clk);
      k++;
    end
    if (aw_lines.size() != n) begin
      $display("FAIL: %s: %0d AWs, expected %0d", what, aw_lines.size(), n);
      errors++;
      return;
    end
    for (int unsigned i = 0; i < n; i++) begin
      if (aw_lines[i] != lines[i]) begin
        $display("FAIL: %s: AW %0d for line %h, expected %h", what, i, aw_lines[i], lines[i]);
        errors++;
      end
    end
    $display("ok: %s: %0d AWs in the expected order", what, n);
  endtask

  localparam line_t LineX = line_t'(50'h2_0000_0001);
  localparam line_t LineA = line_t'(50'h2_0000_00A0);
  localparam line_t LineB = line_t'(50'h2_0000_00B0);
  localparam line_t LineY = line_t'(50'h2_0000_00C1);

  initial begin
    int unsigned ex, ea, eb, ex2, ey;
    reserve_valid = 1'b0;
    reserve_line  = '0;
    fill_valid    = 1'b0;
    fill_idx      = '0;
    fill_code     = '0;
    aw_ready      = 1'b0;
    b_valid       = 1'b0;
    b_id          = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // X is being sent (AW held); A is reserved before B, but B's data is captured first.
    reserve(LineX, ex);
    fill(ex, LineX);
    reserve(LineA, ea);
    reserve(LineB, eb);
    fill(eb, LineB);
    fill(ea, LineA);
    repeat (2) @(negedge clk);
    aw_ready = 1'b1;
    expect_aws("oldest capture first", 3, '{LineX, LineB, LineA});
    if (!(ea < eb)) $fatal(1, "test setup: entry of A (%0d) not below entry of B (%0d)", ea, eb);

    // A second write-back of X while the first waits for its B: it must wait.
    reserve(LineX, ex2);
    fill(ex2, LineX);
    repeat (20) @(negedge clk);
    expect_aws("second write-back of a line waits for the first's B", 3, '{LineX, LineB, LineA});
    // A younger entry of another line passes it.
    b_resp(ea);
    reserve(LineY, ey);
    fill(ey, LineY);
    expect_aws("another line passes the waiting entry", 4, '{LineX, LineB, LineA, LineY});
    repeat (10) @(negedge clk);
    expect_aws("still waiting for the first write-back's B", 4, '{LineX, LineB, LineA, LineY});
    // B of the first write-back of X: the second one goes.
    b_resp(ex);
    expect_aws("second write-back of the line after the first's B", 5,
               '{LineX, LineB, LineA, LineY, LineX});
    if (aw_ids[4] != ex2) begin
      $display("FAIL: the second write-back of X used ID %0d, expected entry %0d", aw_ids[4], ex2);
      errors++;
    end
    repeat (8) @(negedge clk);
    b_resp(eb);
    b_resp(ey);
    b_resp(ex2);
    repeat (2) @(negedge clk);
    if (!free || b_count != 5) $fatal(1, "entries not freed by their B responses");
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "time-out");
  end

endmodule
