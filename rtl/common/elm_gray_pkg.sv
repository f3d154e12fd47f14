// Gray code helpers for counter values that cross clock domains.
//
// Function: bin2gray and gray2bin on values of up to MaxWidth bits. A narrower value is passed
// zero-extended and the result truncated by the caller; both conversions keep that property
// because a zero-extended binary value has a zero-extended Gray code.
// Latency: combinational. gray2bin is an XOR prefix over the bits from the top down; callers
// that need it at speed register the result.
package elm_gray_pkg;

  // Widest value the helpers convert.
  localparam int unsigned MaxWidth = 64;

  // Binary to reflected Gray code: each bit is the XOR of itself and the next higher bit.
  function automatic logic [MaxWidth-1:0] bin2gray(logic [MaxWidth-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Reflected Gray code to binary: each bit is the XOR of all Gray bits at or above it.
  function automatic logic [MaxWidth-1:0] gray2bin(logic [MaxWidth-1:0] gray);
    logic [MaxWidth-1:0] bin;
    bin[MaxWidth-1] = gray[MaxWidth-1];
    for (int i = MaxWidth - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

endpackage
