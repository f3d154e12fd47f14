// Simulation model of the ASAP7 standard cell ICGx1_ASAP7_75t_R (integrated clock gate).
//
// Function: the enable ENA | SE is latched while CLK is low; GCLK = CLK & latched enable.
// Ports as in the platform's standard-cell Verilog (GCLK, ENA, SE, CLK).
module ICGx1_ASAP7_75t_R (
    output GCLK,  // gated clock
    input  ENA,   // functional enable
    input  SE,    // scan enable
    input  CLK    // clock
);

  reg enable_latch;

  // The enable latch of the clock gate cell.
  always_latch begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;

endmodule
