// elm_tb_axi_selftest: self-test of the AXI slave model and the AXI protocol checker.
//
// Five master/slave/checker sets run side by side: set 0 without faults must finish with no
// master error and no checker error (the slave runs with random latency, back-pressure,
// reordering and read interleaving); sets 1 to 4 each make one protocol violation, which
// their checker (Fatal = 0) must count. Prints PASS when all hold.
module elm_tb_axi_selftest;
  import elm_bus_pkg::*;
  import elm_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic clk_ref;
  logic rst_ref_n;

  elm_tb_clk_rst u_clk_rst (
      .clk_o     (clk),
      .rst_no    (rst_n),
      .clk_ref_o (clk_ref),
      .rst_ref_no(rst_ref_n)
  );

  localparam int unsigned NumSets = 5;

  elm_axi_req_t req [NumSets];
  elm_axi_rsp_t rsp [NumSets];
  logic         done[NumSets];
  int unsigned  open[NumSets];

  for (genvar s = 0; s < NumSets; s++) begin : gen_set
    elm_tb_axi_master #(
        .NumTxn(s == 0 ? 200 : 8),
        .Inject(s),
        .Seed  (100 + s)
    ) u_master (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_o (req[s]),
        .rsp_i (rsp[s]),
        .done_o(done[s])
    );

    elm_tb_axi_slave u_slave (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (req[s]),
        .rsp_o (rsp[s])
    );

    elm_axi_checker #(
        .Fatal(s == 0)
    ) u_checker (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_i(req[s]),
        .rsp_i(rsp[s]),
        .ar_path_i(3'd0),
        .aw_path_i(3'd0),
        .priv_i(1'b1),
        .open_o(open[s]),
        .open_ids_o()
    );

    initial begin
      u_slave.mem = new();
      u_slave.configure(64'(1000 + s), 1, 30, 70, 70, 1'b1);
      u_slave.add_error(64'h2000_0000, 64'h2000_ffff, AxiRespSlverr);
      u_slave.drop_read(64'h8010_0000);
      u_slave.drop_write_rsp(64'h8010_0100);
    end
  end

  initial begin
    automatic int bad = 0;
    @(posedge rst_n);
    repeat (2) @(posedge clk);
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    repeat (5) @(posedge clk);
    if (gen_set[0].u_master.errors != 0 || gen_set[0].u_checker.num_errors != 0) begin
      $display("set 0: %0d master errors, %0d checker errors", gen_set[0].u_master.errors,
               gen_set[0].u_checker.num_errors);
      bad++;
    end
    if (gen_set[0].u_slave.num_reads < 200 || gen_set[0].u_slave.num_writes < 200) begin
      $display("set 0: only %0d reads and %0d writes", gen_set[0].u_slave.num_reads,
               gen_set[0].u_slave.num_writes);
      bad++;
    end
    if (open[0] != 2) begin
      $display("set 0: checker counts %0d open transactions, expected the 2 dropped", open[0]);
      bad++;
    end
    if (gen_set[1].u_checker.num_errors == 0) begin
      $display("set 1: unstable AW payload not detected");
      bad++;
    end
    if (gen_set[2].u_checker.num_errors == 0) begin
      $display("set 2: early WLAST not detected");
      bad++;
    end
    if (gen_set[3].u_checker.num_errors == 0) begin
      $display("set 3: INCR burst across 4 KiB not detected");
      bad++;
    end
    if (gen_set[4].u_checker.num_errors == 0) begin
      $display("set 4: WRAP burst of three beats not detected");
      bad++;
    end
    $display("set 0: %0d reads, %0d writes, %0d error responses; checker errors: %0d %0d %0d %0d",
             gen_set[0].u_slave.num_reads, gen_set[0].u_slave.num_writes,
             gen_set[0].u_slave.num_errors, gen_set[1].u_checker.num_errors,
             gen_set[2].u_checker.num_errors, gen_set[3].u_checker.num_errors,
             gen_set[4].u_checker.num_errors);
    if (bad == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #(3ms);
    $display("FAIL: time-out");
    $finish;
  end
endmodule : elm_tb_axi_selftest
