// elm_fpu_csa_tree: carry-save reduction of NumRows unsigned rows to two (sum and carry).
//
// Function: levels of 3:2 counters (full adders); each level turns every group of three rows
//   into two and passes the leftover rows on, until two rows remain (53 rows: nine levels).
//   sum_o + carry_o equals the sum of the rows modulo 2^Width; a carry out of bit Width-1 is
//   dropped, which is exact whenever the true sum fits in Width bits.
// Latency: combinational (one full-adder delay per level).
// Handshakes: none.
module elm_fpu_csa_tree #(
    parameter int unsigned NumRows = 3,  // rows to add (at least 3)
    parameter int unsigned Width   = 8   // row width
) (
    // ---- Input ----------------------------------------------------------------------------------
    input  logic [NumRows-1:0][Width-1:0] rows_i,  // addends
    // ---- Output ---------------------------------------------------------------------------------
    output logic [  Width-1:0]            sum_o,   // sum row
    output logic [  Width-1:0]            carry_o  // carry row (already weighted)
);

  // Rows left after one 3:2 level.
  function automatic int unsigned next_rows(int unsigned n);
    return (n / 3) * 2 + (n % 3);
  endfunction

  // Rows at a level of the tree.
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned n = NumRows;
    for (int unsigned i = 0; i < level; i++) n = next_rows(n);
    return n;
  endfunction

  // Levels until two rows remain.
  function automatic int unsigned num_levels();
    int unsigned n = NumRows;
    int unsigned l = 0;
    while (n > 2) begin
      n = next_rows(n);
      l++;
    end
    return l;
  endfunction

  localparam int unsigned Levels = num_levels();

  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned N = rows_at(l);  // rows at this level
    logic [N-1:0][Width-1:0] rows;
    if (l == 0) begin : gen_in
      assign rows = rows_i;
    end else begin : gen_reduce
      localparam int unsigned PrevN = rows_at(l - 1);
      localparam int unsigned Groups = PrevN / 3;
      localparam int unsigned Left = PrevN - 3 * Groups;
      for (genvar g = 0; g < Groups; g++) begin : gen_fa
        logic [Width-1:0] x;
        logic [Width-1:0] y;
        logic [Width-1:0] z;
        logic [Width-2:0] maj;  // carry out of the top bit dropped
        assign x = gen_level[l-1].rows[3*g];
        assign y = gen_level[l-1].rows[3*g+1];
        assign z = gen_level[l-1].rows[3*g+2];
        assign maj = (x[Width-2:0] & y[Width-2:0]) | (x[Width-2:0] & z[Width-2:0]) |
                     (y[Width-2:0] & z[Width-2:0]);
        assign rows[2*g] = x ^ y ^ z;
        assign rows[2*g+1] = {maj, 1'b0};
      end
      for (genvar k = 0; k < Left; k++) begin : gen_pass
        assign rows[2*Groups+k] = gen_level[l-1].rows[3*Groups+k];
      end
    end
  end

  assign sum_o   = gen_level[Levels].rows[0];
  assign carry_o = gen_level[Levels].rows[1];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (NumRows < 3 || Width < 2) begin : gen_chk_rows
    $fatal(1, "elm_fpu_csa_tree: NumRows must be at least 3 and Width at least 2");
  end

`ifndef SYNTHESIS
  // The two rows add up to the sum of the inputs, modulo 2^Width.
  always_comb begin : chk_sum
    logic [Width-1:0] total;
    total = '0;
    for (int unsigned r = 0; r < NumRows; r++) begin
      total = total + rows_i[r];
    end
    if (!$isunknown(rows_i)) begin
      a_sum :
      assert ((sum_o + carry_o) == total)
      else $error("elm_fpu_csa_tree: sum and carry rows do not add up to the inputs");
    end
  end
`endif

endmodule : elm_fpu_csa_tree
