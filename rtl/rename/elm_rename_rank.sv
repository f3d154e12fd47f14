// elm_rename_rank: saturating exclusive prefix count of a bit vector.
//
// Function: rank_o[j] = min(MaxCount, number of set bits of in_i below j); total_o = min(MaxCount,
//   number of set bits of in_i). Bit j is the k-th set bit (k from 0) when in_i[j] and
//   rank_o[j] == k, which selects the first MaxCount set bits without a search loop. Built as a
//   Kogge-Stone prefix of saturating counters: clog2(N) levels of adds of clog2(MaxCount + 1) bits.
// Latency: combinational.
module elm_rename_rank #(
    parameter  int unsigned N        = 128,                  // vector width, at least 1
    parameter  int unsigned MaxCount = 4,                    // saturation value, at least 1
    // Derived: counter width.
    localparam int unsigned CntWidth = $clog2(MaxCount + 1)
) (
    // ---- Input ----------------------------------------------------------------------------------
    input  logic [       N-1:0]               in_i,    // bits to count
    // ---- Output ---------------------------------------------------------------------------------
    output logic [       N-1:0][CntWidth-1:0] rank_o,  // saturated count of set bits below each bit
    output logic [CntWidth-1:0]               total_o  // saturated count of all set bits
);

  localparam int unsigned NumLevels = (N > 1) ? $clog2(N) : 1;
  localparam logic [CntWidth-1:0] SatValue = CntWidth'(MaxCount);

  // Saturating add of two counts in [0, MaxCount].
  function automatic logic [CntWidth-1:0] sat_add(logic [CntWidth-1:0] a, logic [CntWidth-1:0] b);
    logic [CntWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, SatValue}) ? SatValue : sum[CntWidth-1:0];
  endfunction

  // incl[l][j]: saturated count of the set bits in (j - 2^l, j].
  logic [NumLevels:0][N-1:0][CntWidth-1:0] incl;

  for (genvar gj = 0; gj < N; gj++) begin : gen_leaf
    assign incl[0][gj] = CntWidth'(in_i[gj]);
  end

  for (genvar gl = 0; gl < NumLevels; gl++) begin : gen_level
    for (genvar gj = 0; gj < N; gj++) begin : gen_node
      if (gj >= (1 << gl)) begin : gen_add
        assign incl[gl+1][gj] = sat_add(incl[gl][gj], incl[gl][gj-(1<<gl)]);
      end else begin : gen_pass
        assign incl[gl+1][gj] = incl[gl][gj];
      end
    end
  end

  // Exclusive prefix: the inclusive count of the bit below.
  assign rank_o[0] = '0;
  for (genvar gj = 1; gj < N; gj++) begin : gen_rank
    assign rank_o[gj] = incl[NumLevels][gj-1];
  end

  assign total_o = incl[NumLevels][N-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (N < 1) begin : gen_chk_n
    $fatal(1, "elm_rename_rank: N must be at least 1");
  end

  if (MaxCount < 1) begin : gen_chk_max
    $fatal(1, "elm_rename_rank: MaxCount must be at least 1");
  end

`ifndef SYNTHESIS
  // Every rank against a running saturated count of the bits below it.
  always_comb begin : chk_rank
    int unsigned count;
    count = 0;
    if (!$isunknown(in_i)) begin
      for (int unsigned j = 0; j < N; j++) begin
        a_rank :
        assert (32'(rank_o[j]) == ((count < MaxCount) ? count : MaxCount))
        else $error("elm_rename_rank: rank of bit %0d wrong", j);
        count = count + 32'(in_i[j]);
      end
      a_total :
      assert (32'(total_o) == ((count < MaxCount) ? count : MaxCount))
      else $error("elm_rename_rank: total wrong");
    end
  end
`endif

endmodule : elm_rename_rank
