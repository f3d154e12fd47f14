// Even parity generator.
//
// Function: parity_o is the XOR of all bits of data_i, so that data and parity together hold
// an even number of ones. One balanced XOR tree.
// Latency: combinational.
module elm_parity_gen #(
    parameter int unsigned Width = 32  // number of data bits, at least 1
) (
    // Input
    input  logic [Width-1:0] data_i,   // protected data
    // Output
    output logic             parity_o  // even parity bit
);

  assign parity_o = ^data_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Width < 1) begin : gen_chk_width
    $fatal(1, "elm_parity_gen: Width must be at least 1");
  end

endmodule
