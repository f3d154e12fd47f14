// elm_fpu_tb_pkg: classes and DPI imports of the FPU unit testbench (one class per included
// file): the operation record, the SoftFloat reference model, the stimulus generator and the
// scoreboard. SoftFloat is reached through dv/unit/fpu/softfloat_dpi.c.
package elm_fpu_tb_pkg;

  import elm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // SoftFloat (dv/unit/fpu/softfloat_dpi.c); binary32 values in int, binary64 in longint
  // ---------------------------------------------------------------------------------------------
  import "DPI-C" function void elm_sf_init();
  import "DPI-C" function void elm_sf_set_rm(input int rm);
  import "DPI-C" function void elm_sf_clear_flags();
  import "DPI-C" function int elm_sf_get_flags();

  import "DPI-C" function int elm_sf_f32_add(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_sub(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_mul_add(
    input int a,
    input int b,
    input int c
  );
  import "DPI-C" function int elm_sf_f32_div(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_sqrt(input int a);
  import "DPI-C" function int elm_sf_f32_eq(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_lt(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_le(
    input int a,
    input int b
  );
  import "DPI-C" function int elm_sf_f32_minmax(
    input int a,
    input int b,
    input int is_max
  );
  import "DPI-C" function int elm_sf_f32_class(input int a);
  import "DPI-C" function longint elm_sf_f32_to_int(
    input int a,
    input int int_fmt,
    input int rm
  );
  import "DPI-C" function int elm_sf_int_to_f32(
    input longint x,
    input int int_fmt
  );
  import "DPI-C" function longint elm_sf_f32_to_f64(input int a);

  import "DPI-C" function longint elm_sf_f64_add(
    input longint a,
    input longint b
  );
  import "DPI-C" function longint elm_sf_f64_sub(
    input longint a,
    input longint b
  );
  import "DPI-C" function longint elm_sf_f64_mul(
    input longint a,
    input longint b
  );
  import "DPI-C" function longint elm_sf_f64_mul_add(
    input longint a,
    input longint b,
    input longint c
  );
  import "DPI-C" function longint elm_sf_f64_div(
    input longint a,
    input longint b
  );
  import "DPI-C" function longint elm_sf_f64_sqrt(input longint a);
  import "DPI-C" function int elm_sf_f64_eq(
    input longint a,
    input longint b
  );
  import "DPI-C" function int elm_sf_f64_lt(
    input longint a,
    input longint b
  );
  import "DPI-C" function int elm_sf_f64_le(
    input longint a,
    input longint b
  );
  import "DPI-C" function longint elm_sf_f64_minmax(
    input longint a,
    input longint b,
    input int is_max
  );
  import "DPI-C" function int elm_sf_f64_class(input longint a);
  import "DPI-C" function longint elm_sf_f64_to_int(
    input longint a,
    input int int_fmt,
    input int rm
  );
  import "DPI-C" function longint elm_sf_int_to_f64(
    input longint x,
    input int int_fmt
  );
  import "DPI-C" function int elm_sf_f64_to_f32(input longint a);

  import "DPI-C" function int elm_sf_lib_f32_minmax(
    input int a,
    input int b,
    input int is_max
  );
  import "DPI-C" function longint elm_sf_lib_f64_minmax(
    input longint a,
    input longint b,
    input int is_max
  );
  import "DPI-C" function int elm_sf_lib_f32_class(input int a);
  import "DPI-C" function int elm_sf_lib_f64_class(input longint a);

  // ---------------------------------------------------------------------------------------------
  // Constants and small helpers shared by the classes
  // ---------------------------------------------------------------------------------------------
  localparam logic [63:0] CanonNanS = 64'hffff_ffff_7fc0_0000;  // NaN-boxed binary32 qNaN
  localparam logic [63:0] CanonNanD = 64'h7ff8_0000_0000_0000;

  // NaN-box a binary32 value.
  function automatic logic [63:0] box(logic [31:0] x);
    return {32'hffff_ffff, x};
  endfunction

  // Operand as a binary32 operation reads it: an improperly boxed value is the canonical NaN.
  function automatic logic [31:0] unbox(logic [63:0] x);
    return (x[63:32] == 32'hffff_ffff) ? x[31:0] : 32'h7fc0_0000;
  endfunction

  function automatic bit is_nan_s(logic [31:0] x);
    return x[30:23] == 8'hff && x[22:0] != 0;
  endfunction

  function automatic bit is_nan_d(logic [63:0] x);
    return x[62:52] == 11'h7ff && x[51:0] != 0;
  endfunction

  // Rounding mode is one of the five defined ones.
  function automatic bit rm_is_legal(logic [2:0] rm);
    return rm <= 3'd4;
  endfunction

  // Operation reads rm (FMA pipe, FDIV, FSQRT, every FCVT).
  function automatic bit op_reads_rm(fp_op_e op);
    unique case (op)
      FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul, FpDiv, FpSqrt, FpCvtFF, FpCvtFI,
      FpCvtIF:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Destination register file is floating point.
  function automatic bit op_dest_fp(fp_op_e op);
    unique case (op)
      FpEq, FpLt, FpLe, FpClass, FpCvtFI, FpMvFX: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // Pipe numbers: 0 FMA, 1 misc, 2 divide/square root.
  localparam int PipeFma = 0;
  localparam int PipeMisc = 1;
  localparam int PipeDiv = 2;

  function automatic int op_pipe(fp_op_e op);
    unique case (op)
      FpMadd, FpMsub, FpNmsub, FpNmadd, FpAdd, FpSub, FpMul: return PipeFma;
      FpDiv, FpSqrt: return PipeDiv;
      default: return PipeMisc;
    endcase
  endfunction

  `include "elm_fpu_tb_op.svh"
  `include "elm_fpu_tb_ref.svh"
  `include "elm_fpu_tb_gen.svh"
  `include "elm_fpu_tb_directed.svh"
  `include "elm_fpu_tb_sb.svh"

endpackage : elm_fpu_tb_pkg
