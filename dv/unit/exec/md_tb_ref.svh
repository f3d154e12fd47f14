// md_tb_ref: reference results of the RISC-V M extension (RV64), written from the
// specification's definitions of MUL, MULH, MULHSU, MULHU, MULW, DIV, DIVU, REM, REMU and the
// W forms, with the specification's results for division by zero and signed overflow. Full
// products use 128-bit arithmetic; quotients use the simulator's 64-bit division.
class md_tb_ref;

  // Multiply: the product of the sign- or zero-extended operands, modulo 2^128.
  static function bit [63:0] mul(elm_pkg::mul_op_e op, bit word, bit [63:0] a, bit [63:0] b);
    bit [127:0] ea;
    bit [127:0] eb;
    bit [127:0] p;
    bit [ 31:0] lo;
    if (word) begin
      lo = a[31:0] * b[31:0];
      return {{32{lo[31]}}, lo};
    end
    ea = (op == elm_pkg::MulHigh || op == elm_pkg::MulHighSu) ? {{64{a[63]}}, a} : {64'b0, a};
    eb = (op == elm_pkg::MulHigh) ? {{64{b[63]}}, b} : {64'b0, b};
    p  = ea * eb;
    return (op == elm_pkg::MulLow) ? p[63:0] : p[127:64];
  endfunction

  // Divide and remainder, rounding toward zero.
  static function bit [63:0] div(elm_pkg::div_op_e op, bit word, bit [63:0] a, bit [63:0] b);
    longint                 sa;
    longint                 sb;
    longint unsigned        ua;
    longint unsigned        ub;
    int                     sa32;
    int                     sb32;
    int unsigned            ua32;
    int unsigned            ub32;
    bit              [31:0] r32;
    if (word) begin
      sa32 = a[31:0];
      sb32 = b[31:0];
      ua32 = a[31:0];
      ub32 = b[31:0];
      unique case (op)
        elm_pkg::DivDiv:
        if (sb32 == 0) r32 = '1;
        else if (sa32 == 32'sh8000_0000 && sb32 == -1) r32 = 32'h8000_0000;
        else r32 = sa32 / sb32;
        elm_pkg::DivDivu: r32 = (ub32 == 0) ? '1 : ua32 / ub32;
        elm_pkg::DivRem:
        if (sb32 == 0) r32 = a[31:0];
        else if (sa32 == 32'sh8000_0000 && sb32 == -1) r32 = '0;
        else r32 = sa32 % sb32;
        default: r32 = (ub32 == 0) ? a[31:0] : ua32 % ub32;
      endcase
      return {{32{r32[31]}}, r32};
    end
    sa = a;
    sb = b;
    ua = a;
    ub = b;
    unique case (op)
      elm_pkg::DivDiv: begin
        if (sb == 0) return '1;
        if (a == 64'h8000_0000_0000_0000 && sb == -1) return a;
        return sa / sb;
      end
      elm_pkg::DivDivu: return (ub == 0) ? '1 : ua / ub;
      elm_pkg::DivRem: begin
        if (sb == 0) return a;
        if (a == 64'h8000_0000_0000_0000 && sb == -1) return '0;
        return sa % sb;
      end
      default: return (ub == 0) ? a : ua % ub;
    endcase
  endfunction

  // The two single-cycle operations the test runs beside the multiplier and divider.
  static function bit [63:0] alu(elm_pkg::alu_op_e op, bit [63:0] a, bit [63:0] b);
    return (op == elm_pkg::AluXor) ? (a ^ b) : (a + b);
  endfunction

endclass
