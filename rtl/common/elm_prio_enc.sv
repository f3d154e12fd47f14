// Priority encoder.
//
// Function: idx_o is the index of the lowest set bit of in_i; valid_o is high when any bit is
// set (idx_o is zero otherwise).
// Latency: combinational.
module elm_prio_enc #(
    parameter int unsigned N = 8  // number of input bits, at least 1
) (
    // Input
    input  logic [                        N-1:0] in_i,    // request bits
    // Output
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] idx_o,   // index of the lowest set bit
    output logic                                 valid_o  // any bit set
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  // Scan from the top so that the lowest set bit is the last assignment.
  always_comb begin : encode
    idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (in_i[i]) begin
        idx_o = IdxWidth'(i);
      end
    end
  end

  assign valid_o = |in_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_prio_enc: N must be at least 1");
  end

endmodule
