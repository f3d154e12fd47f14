// Unit test of elm_fixed_arb: exhaustive request vectors for N = 1..6 against a lowest-index
// reference model.
module tb_elm_fixed_arb;

  localparam int unsigned NumDuts = 6;

  for (genvar gd = 0; gd < NumDuts; gd++) begin : gen_dut
    localparam int unsigned N = gd + 1;
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

    logic [       N-1:0] req;
    logic [       N-1:0] gnt;
    logic [IdxWidth-1:0] gnt_idx;
    logic                valid;

    elm_fixed_arb #(
        .N(N)
    ) u_dut (
        .req_i    (req),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx),
        .valid_o  (valid)
    );

    initial begin
      req = '0;
      #1;
      for (int v = 0; v < (1 << N); v++) begin
        int expected;
        req = N'(v);
        #1;
        expected = -1;
        for (int i = N - 1; i >= 0; i--) if (req[i]) expected = i;
        if (valid !== (expected >= 0)) $fatal(1, "N=%0d req %b: valid %b", N, req, valid);
        if (expected >= 0 && (gnt !== (N'(1) << expected) || gnt_idx !== IdxWidth'(expected)))
          $fatal(1, "N=%0d req %b: gnt %b idx %0d, expected %0d", N, req, gnt, gnt_idx, expected);
        if (expected < 0 && gnt !== '0) $fatal(1, "N=%0d: grant without request", N);
      end
    end
  end

  initial begin
    #1000;
    $display("PASS");
    $finish;
  end

endmodule
