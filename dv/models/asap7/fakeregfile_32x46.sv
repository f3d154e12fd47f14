// Simulation model of the ASAP7 platform macro fakeregfile_32x46 (32 words x 46 bits, one read
// and one write port).
//
// Function: synchronous register file. With wen_in high at a rising wclk edge, the bits of
// wdata_in selected by wmask_in are written to waddr_in. With ren_in high at a rising rclk
// edge, raddr_in is read. On a shared clock a read and a write of the same word at one edge
// return the old data (the read samples the array before the write lands).
// Latency: rdata_out shows the read word after the rclk edge of the read; after an rclk edge
// with ren_in low it is unknown (X).
// Ports as in the platform's black-box Verilog of the macro.
module fakeregfile_32x46 (
    output reg [45:0] rdata_out,  // read data
    input      [ 4:0] raddr_in,   // read address
    input             ren_in,     // read enable
    input      [45:0] wdata_in,   // write data
    input      [ 4:0] waddr_in,   // write address
    input             wen_in,     // write enable
    input      [45:0] wmask_in,   // write mask, one bit per data bit
    input             rclk,       // read clock
    input             wclk        // write clock
);

  reg [45:0] mem[32];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
