// Unit test of the SECDED poison pattern (elm_secded72_pkg::PoisonSyndrome) with
// elm_secded72_enc/dec. The specification requires a poisoned word to read as an uncorrectable
// error and to stay uncorrectable after any one further bit flip, so that an upset never turns
// it into a corrected word that a scrub writes back as good data. Checks: the matrix columns,
// read back from the encoder on unit vectors, are all at Hamming distance at least 2 from the
// pattern; then for random data (and all-zero, all-one words) the poisoned code word and each of
// its 72 single-bit flips decode with double_err set, single_err clear and a non-zero syndrome.
module tb_elm_secded72_poison;

  localparam int unsigned NumWords = 2000;

  logic [63:0] data;
  logic [71:0] code;
  logic [71:0] code_rd;
  logic [63:0] data_out;
  logic [ 7:0] syndrome;
  logic        single_err;
  logic        double_err;

  elm_secded72_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  elm_secded72_dec u_dec (
      .code_i      (code_rd),
      .data_o      (data_out),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  task automatic check_uncorrectable(input string what, input int unsigned flip);
    #1;
    if (!double_err || single_err || (syndrome == 8'h00)) begin
      $fatal(1, "%s (flip %0d, data %h): syndrome %h single %b double %b", what, flip, data,
             syndrome, single_err, double_err);
    end
  endtask

  initial begin
    logic [7:0] columns[72];
    logic [7:0] poison;
    int unsigned checked;
    poison  = elm_secded72_pkg::PoisonSyndrome;
    checked = 0;
    void'($urandom(32'h9015_0472));
    // Columns of the parity-check matrix as the encoder realizes them: data bits from unit
    // vectors, check bits are unit columns.
    for (int i = 0; i < 64; i++) begin
      data = 64'd1 << i;
      #1;
      columns[i] = code[71:64];
    end
    for (int i = 0; i < 8; i++) columns[64+i] = 8'd1 << i;
    // One flip from the pattern must not reach a column (corrected) or zero (good word).
    if (poison == 8'h00) $fatal(1, "poison pattern is zero");
    for (int i = 0; i < 72; i++) begin
      if ($countones(poison ^ columns[i]) < 2) begin
        $fatal(1, "poison pattern %h is within one flip of column %0d (%h)", poison, i, columns[i]);
      end
      for (int j = 0; j < 72; j++) begin
        if ((poison ^ columns[i]) == columns[j]) begin
          $fatal(1, "poison %h with flip %0d reads as a single error at bit %0d", poison, i, j);
        end
      end
    end
    // Decoder on poisoned words and on each single flip of them.
    for (int unsigned n = 0; n < NumWords + 2; n++) begin
      if (n == 0) data = '0;
      else if (n == 1) data = '1;
      else data = {$urandom(), $urandom()};
      #1;
      code_rd = code ^ {poison, 64'd0};
      check_uncorrectable("poisoned word not uncorrectable", 72);
      for (int unsigned b = 0; b < 72; b++) begin
        code_rd = code ^ {poison, 64'd0} ^ (72'd1 << b);
        check_uncorrectable("poisoned word with one flip not uncorrectable", b);
        checked++;
      end
    end
    if (checked != (NumWords + 2) * 72) $fatal(1, "checked %0d words, expected more", checked);
    $display("elm_secded72_poison: %0d poisoned words with one flip decoded uncorrectable",
             checked);
    $display("PASS");
    $finish;
  end

endmodule
