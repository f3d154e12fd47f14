// Flop synchronizer.
//
// Function: brings d_i into the clk_i domain through Stages flops per bit, reset to
// ResetValue. Each bit is synchronized on its own: a multi-bit d_i is only allowed when the
// bits are independent or change one at a time (Gray code); a value whose bits change together
// must cross through elm_handshake_sync instead.
// Latency: Stages clk_i cycles (plus up to one cycle of metastability resolution).
module elm_sync #(
    parameter int unsigned             Width      = 1,  // number of independent bits
    parameter int unsigned             Stages     = 2,  // synchronizer flops, at least 2
    parameter logic        [Width-1:0] ResetValue = '0  // value of every stage in reset
) (
    // Clock and reset of the destination domain
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // destination asynchronous reset, active low
    // Data
    input  logic [Width-1:0] d_i,     // asynchronous input
    output logic [Width-1:0] q_o      // synchronized output
);

  logic [Stages-1:0][Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : sync_regs
    if (!rst_ni) begin
      sync_q <= {Stages{ResetValue}};
    end else begin
      sync_q <= {sync_q[Stages-2:0], d_i};
    end
  end

  assign q_o = sync_q[Stages-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Stages < 2) begin : gen_chk_stages
    $fatal(1, "elm_sync: Stages must be at least 2");
  end
  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_sync: Width must be at least 1");
  end

endmodule
