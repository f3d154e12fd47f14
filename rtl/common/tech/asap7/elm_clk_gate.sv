// Integrated clock gate, ASAP7 implementation.
//
// Function: the platform's ICGx1_ASAP7_75t_R cell (enable latch transparent while CLK is low,
// GCLK = CLK & latched (ENA | SE)). The flow lists ICG* cells as do-not-use for its own
// mapping; an instantiated cell is kept as written.
// Latency: en_i set up before a rising edge of clk_i gates that edge's pulse.
module elm_clk_gate (
    // Clock
    input  logic clk_i,      // free-running clock
    // Enables
    input  logic en_i,       // functional clock enable
    input  logic test_en_i,  // scan test enable: forces the clock on
    // Gated clock
    output logic clk_o       // gated clock
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

endmodule
