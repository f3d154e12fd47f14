// Simulation model of the ASAP7 platform macro fakeram_64x20 (64 words x 20 bits, one port).
//
// Function: synchronous RAM without write mask. With ce_in high at a rising clock edge, we_in
// high writes wd_in to addr_in and we_in low reads addr_in.
// Latency: rd_out shows the read word after the clock edge of the read. After any other edge
// (chip enable low or a write) rd_out is unknown (X), so a design that relies on the macro
// holding its read data fails in simulation.
// Ports as in the platform's black-box Verilog of the macro.
module fakeram_64x20 (
    output reg [19:0] rd_out,   // read data
    input      [ 5:0] addr_in,  // word address
    input             we_in,    // write enable
    input      [19:0] wd_in,    // write data
    input             clk,      // clock
    input             ce_in     // chip enable
);

  reg [19:0] mem[64];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
