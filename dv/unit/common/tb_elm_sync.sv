// Unit test of elm_sync and elm_rst_sync: a 3-bit synchronizer with 2 and 3 stages must show
// each stable input after exactly Stages destination edges and reset to ResetValue; the reset
// synchronizer must assert at once with its input and release exactly Stages edges later.
module tb_elm_sync;

  logic       clk;
  logic       rst_n;
  logic [2:0] d;
  logic [2:0] q2;
  logic [2:0] q3;
  logic       rst_out2;
  logic       rst_out3;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

  elm_sync #(
      .Width     (3),
      .Stages    (2),
      .ResetValue(3'b101)
  ) u_sync2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q2)
  );

  elm_sync #(
      .Width     (3),
      .Stages    (3),
      .ResetValue(3'b010)
  ) u_sync3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q3)
  );

  elm_rst_sync #(
      .Stages(2)
  ) u_rst_sync2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_out2)
  );

  elm_rst_sync #(
      .Stages(3)
  ) u_rst_sync3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_out3)
  );

  initial begin
    void'($urandom(32'h5c0c_0013));
    d     = 3'b000;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1;
    if (q2 !== 3'b101 || q3 !== 3'b010) $fatal(1, "sync reset values %b %b", q2, q3);
    if (rst_out2 !== 1'b0 || rst_out3 !== 1'b0) $fatal(1, "reset not asserted");
    for (int round = 0; round < 40; round++) begin
      // Release the reset between clock edges, then count edges to the release.
      @(negedge clk);
      rst_n = 1'b1;
      for (int e = 1; e <= 3; e++) begin
        @(posedge clk);
        #1;
        if (rst_out2 !== (e >= 2)) $fatal(1, "rst_sync2 after %0d edges: %b", e, rst_out2);
        if (rst_out3 !== (e >= 3)) $fatal(1, "rst_sync3 after %0d edges: %b", e, rst_out3);
      end
      // Data: a new value appears after exactly Stages edges.
      repeat (4) begin
        logic [2:0] value;
        logic [2:0] old;
        old   = d;
        value = 3'($urandom());
        @(negedge clk);
        d = value;
        for (int e = 1; e <= 3; e++) begin
          @(posedge clk);
          #1;
          if (q2 !== ((e >= 2) ? value : old)) $fatal(1, "sync2 after %0d edges: %b", e, q2);
          if (q3 !== ((e >= 3) ? value : old)) $fatal(1, "sync3 after %0d edges: %b", e, q3);
        end
      end
      // Asynchronous assertion in the middle of a clock phase.
      #2 rst_n = 1'b0;
      #1;
      if (rst_out2 !== 1'b0 || rst_out3 !== 1'b0) $fatal(1, "reset not asserted at once");
      if (q2 !== 3'b101 || q3 !== 3'b010) $fatal(1, "sync reset values %b %b", q2, q3);
      d = 3'b000;
      @(posedge clk);
    end
    $display("PASS");
    $finish;
  end

endmodule
