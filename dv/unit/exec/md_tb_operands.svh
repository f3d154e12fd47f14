// md_tb_operands: operand generator of the multiplier and divider test: corner values (0, 1,
// -1, 2, most negative and most positive in 64 and 32 bits, powers of two, all-ones words,
// small values) with random upper halves for W forms, mixed with uniformly random values and
// small random values (dividend smaller than divisor, short quotients).
class md_tb_operands;

  local elm_tb_rng rng;

  function new(elm_tb_rng r);
    rng = r;
  endfunction

  function bit [31:0] next32();
    return 32'(rng.next() >> 32);
  endfunction

  function bit [63:0] corner();
    bit [63:0] v;
    unique case (rng.range(
        0, 15
    ))
      0: v = 64'd0;
      1: v = 64'd1;
      2: v = '1;
      3: v = 64'd2;
      4: v = 64'h8000_0000_0000_0000;
      5: v = 64'h7fff_ffff_ffff_ffff;
      6: v = 64'h1 << rng.range(0, 63);
      7: v = -(64'h1 << rng.range(0, 63));
      8: v = {next32(), 32'h8000_0000};  // W most negative, random upper half
      9: v = {next32(), 32'hffff_ffff};  // W -1, random upper half
      10: v = {next32(), 32'h0000_0000};  // W zero, random upper half
      11: v = {next32(), 32'h7fff_ffff};
      12: v = {next32(), 32'h0000_0001};
      13: v = 64'hffff_ffff;
      14: v = 64'h1_0000_0000;
      default: v = -64'd2;
    endcase
    return v;
  endfunction

  function bit [63:0] pick();
    unique case (rng.range(
        0, 9
    ))
      0, 1, 2, 3: return corner();
      4: return rng.next() >> rng.range(0, 63);  // random magnitude
      5: return -(rng.next() >> rng.range(0, 63));
      6: return rng.next() & 64'hff;
      default: return rng.next();
    endcase
  endfunction

endclass
