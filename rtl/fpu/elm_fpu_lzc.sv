// elm_fpu_lzc: leading-zero count of a vector, as a binary tree of log2(Width) levels.
//
// Function: cnt_o is the number of zeros above the most significant one of in_i; zero_o is 1
//   when in_i has no one (cnt_o is then Width). The input is padded at its least significant
//   end to a power of two; each level merges pairs of nodes (valid, count) with one 2:1 select.
// Latency: combinational.
// Handshakes: none.
module elm_fpu_lzc #(
    parameter int unsigned Width = 64,  // input width
    localparam int unsigned CntWidth = $clog2(Width + 1)  // width of the count
) (
    // ---- Input ----------------------------------------------------------------------------------
    input  logic [   Width-1:0] in_i,   // vector to count
    // ---- Output ---------------------------------------------------------------------------------
    output logic [CntWidth-1:0] cnt_o,  // leading zeros (Width when zero_o)
    output logic                zero_o  // in_i is all zeros
);

  localparam int unsigned Levels = (Width > 1) ? $clog2(Width) : 1;  // tree depth
  localparam int unsigned PadWidth = 1 << Levels;  // padded input width

  logic [PadWidth-1:0] padded;

  // Padding bits below the input: a single one right below bit 0 keeps the root valid.
  if (PadWidth > Width) begin : gen_pad
    assign padded = {in_i, 1'b1, {(PadWidth - Width - 1) {1'b0}}};
  end else begin : gen_no_pad
    assign padded = in_i;
  end

  // Node counts are Levels bits wide at every level; a node of level l uses bits l-1:0.
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Nodes = PadWidth >> l;  // nodes at this level
    logic [Nodes-1:0]             vld;  // node holds a one
    logic [Nodes-1:0][Levels-1:0] cnt;  // leading zeros of the node when vld
    if (l == 0) begin : gen_leaf
      assign vld = padded;
      assign cnt = '0;
    end else begin : gen_inner
      for (genvar n = 0; n < Nodes; n++) begin : gen_node
        logic hi_vld;
        assign hi_vld = gen_level[l-1].vld[2*n+1];
        assign vld[n] = hi_vld || gen_level[l-1].vld[2*n];
        // Taking the lower half adds the upper half's 2^(l-1) zeros.
        assign cnt[n] = hi_vld ? gen_level[l-1].cnt[2*n+1] :
                                 (gen_level[l-1].cnt[2*n] | Levels'(1 << (l - 1)));
      end
    end
  end

  logic [Levels-1:0] root_cnt;
  logic              root_vld;
  assign root_cnt = gen_level[Levels].cnt[0];
  assign root_vld = gen_level[Levels].vld[0];
  assign zero_o   = !(|in_i);
  assign cnt_o    = zero_o ? CntWidth'(Width) : CntWidth'(root_cnt);

  // The padding one makes the root always valid.
  logic unused_root;
  assign unused_root = root_vld;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Width < 2) begin : gen_chk_width
    $fatal(1, "elm_fpu_lzc: Width must be at least 2");
  end

`ifndef SYNTHESIS
  // The count points at the leading one: shifting it down to bit 0 leaves exactly 1.
  always_comb begin : chk_count
    if (!$isunknown(in_i)) begin
      a_zero :
      assert (zero_o == (in_i == '0))
      else $error("elm_fpu_lzc: zero flag wrong");
      a_count :
      assert (zero_o ? (cnt_o == CntWidth'(Width)) :
              ((32'(cnt_o) < Width) && ((in_i >> (Width - 1 - 32'(cnt_o))) == Width'(1))))
      else $error("elm_fpu_lzc: count does not point at the leading one");
    end
  end
`endif

endmodule : elm_fpu_lzc
