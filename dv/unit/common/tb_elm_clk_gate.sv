// Unit test of elm_clk_gate (generic model): with random enables changing in both clock
// phases, every gated edge must match the enable sampled while the clock was low, test_en_i
// must force the clock on, and the gated clock must never pulse shorter than the clock's
// high phase.
module tb_elm_clk_gate;

  localparam int unsigned NumCycles = 5000;

  logic        clk;
  logic        en;
  logic        test_en;
  logic        clk_gated;
  int unsigned cycle;
  int unsigned gated_edges;
  int unsigned expected_edges;
  logic        en_at_low;
  realtime     rise_time;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  elm_clk_gate u_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  initial begin
    void'($urandom(32'hc1c6_0017));
    en             = 1'b0;
    test_en        = 1'b0;
    cycle          = 0;
    gated_edges    = 0;
    expected_edges = 0;
    for (cycle = 0; cycle < NumCycles; cycle++) begin
      // Change the enables while the clock is low, just before the rising edge.
      @(negedge clk);
      #2;
      en      = ($urandom_range(99) < 50);
      test_en = ($urandom_range(99) < 10);
      #2;
      en_at_low = en | test_en;
      @(posedge clk);
      if (en_at_low) expected_edges++;
      #1;
      if (clk_gated !== en_at_low) $fatal(1, "cycle %0d: gated clock %b", cycle, clk_gated);
      // Toggle the enables in the high phase: the pulse must not change.
      en      = ~en;
      test_en = 1'b0;
      #2;
      if (clk_gated !== en_at_low) $fatal(1, "cycle %0d: glitch in the high phase", cycle);
    end
    #20;
    if (gated_edges != expected_edges) begin
      $fatal(1, "gated edges %0d, expected %0d", gated_edges, expected_edges);
    end
    $display("PASS");
    $finish;
  end

  initial
    forever begin
      @(posedge clk_gated);
      gated_edges++;
      rise_time = $realtime;
    end

  initial
    forever begin
      @(negedge clk_gated);
      if ($realtime - rise_time < 5.0) $fatal(1, "gated pulse shorter than the high phase");
    end

endmodule
