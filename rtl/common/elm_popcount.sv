// Population count.
//
// Function: count_o is the number of set bits of in_i. Built as a balanced adder tree over the bits
// (padded with zeros to a power of two), so the depth grows with log2(N) adders.
// Latency: combinational.
module elm_popcount #(
    parameter int unsigned N = 8  // number of input bits, at least 1
) (
    // Input
    input  logic [          N-1:0] in_i,    // bits to count
    // Output
    output logic [$clog2(N+1)-1:0] count_o  // number of set bits
);

  localparam int unsigned CountWidth = $clog2(N + 1);
  // Leaves padded to a power of two; node k of the heap-ordered tree sums nodes 2k and 2k+1.
  localparam int unsigned NumLeaves = 2 ** $clog2(N);

  logic [CountWidth-1:0] node[1:2*NumLeaves-1];

  for (genvar gl = 0; gl < NumLeaves; gl++) begin : gen_leaf
    if (gl < N) begin : gen_bit
      assign node[NumLeaves+gl] = CountWidth'(in_i[gl]);
    end else begin : gen_pad
      assign node[NumLeaves+gl] = '0;
    end
  end

  for (genvar gk = 1; gk < NumLeaves; gk++) begin : gen_sum
    assign node[gk] = node[2*gk] + node[2*gk+1];
  end

  assign count_o = node[1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_popcount: N must be at least 1");
  end

endmodule
