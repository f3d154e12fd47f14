// Integrated clock gate, behavioral model (generic technology).
//
// Function: clk_o follows clk_i while the enable is latched high. The enable (en_i or
// test_en_i) is captured by a latch that is transparent while clk_i is low, so a change of
// en_i during the high phase cannot shorten or glitch a clock pulse.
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

  logic en_latch;

  // The one intended latch of the design: the enable latch of the clock gate.
  always_latch begin : enable_latch
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

endmodule
