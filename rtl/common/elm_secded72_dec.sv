// Hsiao (72,64) SECDED decoder.
//
// Function: syndrome_o is the stored check bits XOR the check bits recomputed from the stored
// data. Zero: no error. Equal to the column of one code bit: single_err_o, and a data bit is
// corrected in data_o (a check-bit error leaves the data as read). Any other non-zero syndrome
// (all even weights, and the odd weights that match no column) is an uncorrectable error:
// double_err_o, with data_o passed through uncorrected.
// Latency: combinational (check XOR tree, then a syndrome compare per data bit and the
// correction XOR).
module elm_secded72_dec (
    // Input
    input  logic [71:0] code_i,        // code word: check bits above data bits
    // Output
    output logic [63:0] data_o,        // corrected data
    output logic [ 7:0] syndrome_o,    // error syndrome
    output logic        single_err_o,  // single-bit error, corrected
    output logic        double_err_o   // uncorrectable error (two or more bits)
);

  import elm_secded72_pkg::*;

  logic      [DataWidth-1:0] data_raw;
  syndrome_t                 syndrome;
  logic      [DataWidth-1:0] flip;
  logic                      check_bit_err;

  assign data_raw = code_i[DataWidth-1:0];
  assign syndrome = code_i[CodeWidth-1:DataWidth] ^ check_bits(data_raw);

  always_comb begin : locate
    for (int unsigned i = 0; i < DataWidth; i++) begin
      flip[i] = (syndrome == DataColumns[i]);
    end
  end

  // A check-bit error has a weight-1 syndrome.
  assign check_bit_err = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data_o        = data_raw ^ flip;
  assign syndrome_o    = syndrome;
  assign single_err_o  = (|flip) | check_bit_err;
  assign double_err_o  = (syndrome != '0) & ~single_err_o;

endmodule
