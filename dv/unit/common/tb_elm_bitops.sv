// Unit test of the combinational cells elm_prio_enc, elm_onehot_to_bin, elm_popcount and
// elm_parity_gen: exhaustive for 1..8 bits, random for 24 and 64 bits, against loop reference
// models in the testbench.
module tb_elm_bitops;

  localparam int unsigned NumSizes = 10;
  localparam int unsigned Sizes[NumSizes] = '{1, 2, 3, 4, 5, 6, 7, 8, 24, 64};
  localparam int unsigned NumRandom = 5000;

  bit done[NumSizes];

  for (genvar gs = 0; gs < NumSizes; gs++) begin : gen_size
    localparam int unsigned N = Sizes[gs];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
    localparam int unsigned CountWidth = $clog2(N + 1);

    logic [         N-1:0] vec;
    logic [         N-1:0] onehot;
    logic [  IdxWidth-1:0] prio_idx;
    logic                  prio_valid;
    logic [  IdxWidth-1:0] bin;
    logic [CountWidth-1:0] count;
    logic                  parity;

    elm_prio_enc #(
        .N(N)
    ) u_prio_enc (
        .in_i   (vec),
        .idx_o  (prio_idx),
        .valid_o(prio_valid)
    );

    elm_onehot_to_bin #(
        .N(N)
    ) u_onehot_to_bin (
        .onehot_i(onehot),
        .bin_o   (bin)
    );

    elm_popcount #(
        .N(N)
    ) u_popcount (
        .in_i   (vec),
        .count_o(count)
    );

    elm_parity_gen #(
        .Width(N)
    ) u_parity_gen (
        .data_i  (vec),
        .parity_o(parity)
    );

    task automatic check_vector(input logic [N-1:0] value);
      int lowest;
      int ones;
      vec    = value;
      onehot = '0;
      lowest = -1;
      ones   = 0;
      for (int i = N - 1; i >= 0; i--) begin
        if (value[i]) begin
          lowest = i;
          ones++;
        end
      end
      if (lowest >= 0) onehot[lowest] = 1'b1;
      #1;
      if (prio_valid !== (lowest >= 0)) $fatal(1, "N=%0d %b: prio valid %b", N, value, prio_valid);
      if (lowest >= 0 && prio_idx !== IdxWidth'(lowest)) begin
        $fatal(1, "N=%0d %b: prio idx %0d, expected %0d", N, value, prio_idx, lowest);
      end
      if (lowest >= 0 && bin !== IdxWidth'(lowest)) begin
        $fatal(1, "N=%0d onehot %b: bin %0d, expected %0d", N, onehot, bin, lowest);
      end
      if (lowest < 0 && bin !== '0) $fatal(1, "N=%0d: bin %0d for zero input", N, bin);
      if (count !== CountWidth'(ones)) begin
        $fatal(1, "N=%0d %b: popcount %0d, expected %0d", N, value, count, ones);
      end
      if (parity !== ones[0]) $fatal(1, "N=%0d %b: parity %b", N, value, parity);
    endtask

    initial begin
      vec    = '0;
      onehot = '0;
      #1;
      if (N <= 8) begin
        for (int v = 0; v < (1 << N); v++) check_vector(N'(v));
      end else begin
        check_vector('0);
        check_vector('1);
        for (int k = 0; k < NumRandom; k++) begin
          logic [N-1:0] value;
          value = N'({$urandom(), $urandom()});
          // Sparse vectors exercise high lowest-set-bit positions.
          if (k % 2 == 1)
            value = value & N'({$urandom(), $urandom()}) & N'({$urandom(), $urandom()});
          check_vector(value);
        end
      end
      done[gs] = 1'b1;
    end
  end

  initial begin
    #100000;
    for (int s = 0; s < NumSizes; s++) if (!done[s]) $fatal(1, "size %0d did not finish", s);
    $display("PASS");
    $finish;
  end

endmodule
