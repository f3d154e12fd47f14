// One-hot to binary converter.
//
// Function: bin_o is the index of the set bit of onehot_i, zero when no bit is set. The input
// must be one-hot or zero; the conversion is an OR of the indices of the set bits, so a
// multi-hot input gives a meaningless result (the caller asserts one-hot or zero).
// Latency: combinational.
module elm_onehot_to_bin #(
    parameter int unsigned N = 8  // number of input bits, at least 1
) (
    // Input
    input  logic [                        N-1:0] onehot_i,  // one-hot or zero select
    // Output
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] bin_o      // index of the set bit
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  always_comb begin : encode
    bin_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot_i[i]) begin
        bin_o = bin_o | IdxWidth'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_onehot_to_bin: N must be at least 1");
  end

  // The cell has no clock: each caller checks its select with a clocked $onehot0 property,
  // where the value is sampled at the clock edge. An immediate check in combinational code would
  // also see the transient values of the evaluation order and fire falsely.

endmodule
