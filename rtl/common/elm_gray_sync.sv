// Counter value crossing in Gray code.
//
// Function: the source registers bin_i converted to Gray code; the Gray value crosses through
// a Width-bit elm_sync (safe because one bit changes per step) and is converted back to binary
// in the destination. bin_i must stay or step by +1 (with wrap) per source cycle; the
// destination may skip values but never sees one that bin_i did not hold.
// Latency: 1 source cycle plus 2 destination cycles; bin_o is combinational after the
// synchronizer (an XOR prefix of Width bits).
module elm_gray_sync #(
    parameter int unsigned Width = 8  // counter width, 1..64
) (
    // Source domain
    input  logic             clk_src_i,   // source clock
    input  logic             rst_src_ni,  // source asynchronous reset, active low
    input  logic [Width-1:0] bin_i,       // counter value, steps by at most +1 per cycle
    // Destination domain
    input  logic             clk_dst_i,   // destination clock
    input  logic             rst_dst_ni,  // destination asynchronous reset, active low
    output logic [Width-1:0] bin_o        // counter value in the destination domain
);

  localparam int unsigned MaxWidth = elm_gray_pkg::MaxWidth;

  logic [Width-1:0] gray_src_q;
  logic [Width-1:0] gray_src_d;
  logic [Width-1:0] gray_dst;

  assign gray_src_d = Width'(elm_gray_pkg::bin2gray(MaxWidth'(bin_i)));

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin : src_regs
    if (!rst_src_ni) begin
      gray_src_q <= '0;
    end else begin
      gray_src_q <= gray_src_d;
    end
  end

  elm_sync #(
      .Width     (Width),
      .Stages    (2),
      .ResetValue('0)
  ) u_sync (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .d_i   (gray_src_q),
      .q_o   (gray_dst)
  );

  assign bin_o = Width'(elm_gray_pkg::gray2bin(MaxWidth'(gray_dst)));

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  if (Width < 1 || Width > MaxWidth) begin : gen_chk_width
    $fatal(1, "elm_gray_sync: Width must be in 1..64");
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff uses the reset asynchronously, as the flops
  a_step :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) (bin_i == $past(
      bin_i
  )) || (bin_i == $past(
      bin_i
  ) + 1'b1))
  else $error("elm_gray_sync: counter stepped by more than one");
  a_one_bit :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) $countones(
      gray_src_d ^ gray_src_q
  ) <= 1)
  else $error("elm_gray_sync: more than one Gray bit changes");
`endif

endmodule
