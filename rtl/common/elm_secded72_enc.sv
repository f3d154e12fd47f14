// Hsiao (72,64) SECDED encoder.
//
// Function: code_o = {check[7:0], data_i[63:0]}; each check bit is the XOR of the 26 data bits
// of its row of the parity-check matrix in elm_secded72_pkg.
// Latency: combinational (one XOR tree of 26 inputs per check bit).
module elm_secded72_enc (
    // Input
    input  logic [63:0] data_i,  // data word
    // Output
    output logic [71:0] code_o   // code word: check bits above data bits
);

  assign code_o = {elm_secded72_pkg::check_bits(data_i), data_i};

endmodule
