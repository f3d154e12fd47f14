// Unit test of elm_secded72_enc/dec. Checks the code itself (every column of the parity-check
// matrix, read back by encoding unit vectors, has odd weight 3 or 5, all columns distinct), then
// random words: no error, every single-bit error position (corrected, flagged single), and
// random double-bit errors (flagged double, never single). Expected data is the encoded word.
module tb_elm_secded72;

  localparam int unsigned NumWords = 3000;
  localparam int unsigned NumDouble = 20000;

  logic [63:0] data;
  logic [71:0] code;
  logic [71:0] code_err;
  logic [63:0] data_out;
  logic [ 7:0] syndrome;
  logic        single_err;
  logic        double_err;

  elm_secded72_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  elm_secded72_dec u_dec (
      .code_i      (code_err),
      .data_o      (data_out),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  initial begin
    logic [7:0] columns[72];
    void'($urandom(32'h5ec0_de72));
    // Columns of the data bits from unit vectors; check bits must be the identity.
    for (int i = 0; i < 64; i++) begin
      data = 64'd1 << i;
      #1;
      if (code[63:0] !== data) $fatal(1, "code word does not carry the data bits");
      columns[i] = code[71:64];
      if ($countones(columns[i]) != 3 && $countones(columns[i]) != 5) begin
        $fatal(1, "column %0d weight %0d is not 3 or 5", i, $countones(columns[i]));
      end
    end
    for (int i = 0; i < 8; i++) columns[64+i] = 8'd1 << i;
    for (int i = 0; i < 72; i++) begin
      for (int j = i + 1; j < 72; j++) begin
        if (columns[i] == columns[j]) $fatal(1, "columns %0d and %0d are equal", i, j);
      end
    end
    // Random words.
    for (int w = 0; w < NumWords; w++) begin
      data = {$urandom(), $urandom()};
      if (w == 0) data = '0;
      if (w == 1) data = '1;
      #1;
      code_err = code;
      #1;
      if (data_out !== data || syndrome !== '0 || single_err || double_err) begin
        $fatal(1, "clean word %h: data %h syndrome %h flags %b%b", data, data_out, syndrome,
               single_err, double_err);
      end
      for (int b = 0; b < 72; b++) begin
        code_err = code ^ (72'd1 << b);
        #1;
        if (data_out !== data || !single_err || double_err || syndrome !== columns[b]) begin
          $fatal(1, "word %h bit %0d: data %h syndrome %h flags %b%b", data, b, data_out, syndrome,
                 single_err, double_err);
        end
      end
    end
    for (int k = 0; k < NumDouble; k++) begin
      int b0;
      int b1;
      data = {$urandom(), $urandom()};
      b0   = $urandom_range(71);
      b1   = $urandom_range(70);
      if (b1 >= b0) b1++;
      #1;
      code_err = code ^ (72'd1 << b0) ^ (72'd1 << b1);
      #1;
      if (!double_err || single_err || syndrome === '0) begin
        $fatal(1, "word %h bits %0d,%0d: syndrome %h flags %b%b", data, b0, b1, syndrome,
               single_err, double_err);
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
