// elm_fpu_add: compound parallel-prefix adder: a + b and a + b + 1 from one carry tree.
//
// Function: Kogge-Stone prefix tree of log2(Width) levels over (generate, propagate) pairs; the
//   group signals of bits i:0 give the carry into bit i + 1 for a carry-in of 0 (generate) and of
//   1 (generate or propagate). Used for every wide addition, increment, negation, subtraction
//   and magnitude compare of the FPU: a ripple carry over 64 or more bits does not fit the cycle
//   (a synthesized 32-bit add is about 1.1 ns at the slow corner; this tree is about
//   0.1 ns per level).
// Latency: combinational.
// Handshakes: none.
module elm_fpu_add #(
    parameter int unsigned Width = 64  // operand width
) (
    // ---- Operands -------------------------------------------------------------------------------
    input  logic [Width-1:0] a_i,      // first addend
    input  logic [Width-1:0] b_i,      // second addend
    // ---- Sums -----------------------------------------------------------------------------------
    output logic [Width-1:0] sum0_o,   // a + b
    output logic [Width-1:0] sum1_o,   // a + b + 1
    output logic             cout0_o,  // carry out of a + b
    output logic             cout1_o   // carry out of a + b + 1
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 1;

  logic [Width-1:0] prop;  // bit propagate

  assign prop = a_i ^ b_i;

  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    logic [Width-1:0] g;  // generate of bits i down to max(0, i - 2^l + 1)
    logic [Width-1:0] p;  // propagate of the same bits
    if (l == 0) begin : gen_bits
      assign g = a_i & b_i;
      assign p = prop;
    end else begin : gen_merge
      localparam int unsigned Dist = 1 << (l - 1);
      for (genvar i = 0; i < Width; i++) begin : gen_node
        if (i >= Dist) begin : gen_comb
          assign g[i] = gen_level[l-1].g[i] | (gen_level[l-1].p[i] & gen_level[l-1].g[i-Dist]);
          assign p[i] = gen_level[l-1].p[i] & gen_level[l-1].p[i-Dist];
        end else begin : gen_pass
          assign g[i] = gen_level[l-1].g[i];
          assign p[i] = gen_level[l-1].p[i];
        end
      end
    end
  end

  logic [Width-1:0] grp_g;  // generate of bits i:0
  logic [Width-1:0] grp_p;  // propagate of bits i:0

  assign grp_g   = gen_level[Levels].g;
  assign grp_p   = gen_level[Levels].p;
  assign sum0_o  = prop ^ {grp_g[Width-2:0], 1'b0};
  assign sum1_o  = prop ^ {grp_g[Width-2:0] | grp_p[Width-2:0], 1'b1};
  assign cout0_o = grp_g[Width-1];
  assign cout1_o = grp_g[Width-1] | grp_p[Width-1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Width < 2) begin : gen_chk_width
    $fatal(1, "elm_fpu_add: Width must be at least 2");
  end

`ifndef SYNTHESIS
  // Both sums against the language's adder, for every operand pair.
  logic [Width:0] chk_sum0;
  logic [Width:0] chk_sum1;

  assign chk_sum0 = {1'b0, a_i} + {1'b0, b_i};
  assign chk_sum1 = {1'b0, a_i} + {1'b0, b_i} + (Width + 1)'(1);

  always_comb begin : chk_sums
    if (!$isunknown({a_i, b_i})) begin
      a_sum0 :
      assert ({cout0_o, sum0_o} == chk_sum0)
      else $error("elm_fpu_add: a + b wrong");
      a_sum1 :
      assert ({cout1_o, sum1_o} == chk_sum1)
      else $error("elm_fpu_add: a + b + 1 wrong");
    end
  end
`endif

endmodule : elm_fpu_add
