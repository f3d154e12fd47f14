// elm_fpu_tb_directed: directed vectors with expected values typed in from the RISC-V F and D
// chapters and IEEE 754-2008 (rounding ties, overflow per rounding mode, tininess after
// rounding, canonical NaN, NaN boxing, FMIN/FMAX and compare NaN rules, FCLASS, FCVT
// saturation and flags, reserved rounding modes). Each vector first checks the reference model,
// then the testbench issues it to the FPU like any other operation.
class elm_fpu_tb_directed;

  localparam logic [4:0] Nv = 5'b10000;
  localparam logic [4:0] Dz = 5'b01000;
  localparam logic [4:0] Of = 5'b00100;
  localparam logic [4:0] Uf = 5'b00010;
  localparam logic [4:0] Nx = 5'b00001;
  localparam logic [2:0] Rne = 3'd0;
  localparam logic [2:0] Rtz = 3'd1;
  localparam logic [2:0] Rdn = 3'd2;
  localparam logic [2:0] Rup = 3'd3;
  localparam logic [2:0] Rmm = 3'd4;

  elm_fpu_tb_op vecs[$];

  // Append one vector: register values in, expected register value and flags out.
  function void add(string name, fp_op_e op, fp_fmt_e fmt, fp_int_fmt_e ifmt, logic [2:0] rm,
                    logic [63:0] a, logic [63:0] b, logic [63:0] c, logic [63:0] data,
                    logic [4:0] flags, bit illegal = 1'b0);
    elm_fpu_tb_op o = new();
    o.origin = name;
    o.op = op;
    o.fmt = fmt;
    o.int_fmt = ifmt;
    o.rm = rm;
    o.a = a;
    o.b = b;
    o.c = c;
    o.exp_data = data;
    o.exp_flags = flags;
    o.exp_fp = op_dest_fp(op);
    o.exp_illegal = illegal;
    o.rd_type = op_dest_fp(op) ? RegFp : RegInt;
    vecs.push_back(o);
  endfunction

  // Binary32 arithmetic with one or two operands.
  function void s2(string n, fp_op_e op, logic [2:0] rm, logic [31:0] a, logic [31:0] b,
                   logic [31:0] r, logic [4:0] fl);
    add(n, op, FmtSingle, IntFmtW, rm, box(a), box(b), box(0), box(r), fl);
  endfunction

  function void d2(string n, fp_op_e op, logic [2:0] rm, logic [63:0] a, logic [63:0] b,
                   logic [63:0] r, logic [4:0] fl);
    add(n, op, FmtDouble, IntFmtW, rm, a, b, 0, r, fl);
  endfunction

  function void build();
    vecs.delete();
    // Rounding of a binary32 sum at a tie and just beyond it.
    s2("add tie to even", FpAdd, Rne, 32'h3f800000, 32'h33800000, 32'h3f800000, Nx);
    s2("add tie RUP", FpAdd, Rup, 32'h3f800000, 32'h33800000, 32'h3f800001, Nx);
    s2("add tie RMM", FpAdd, Rmm, 32'h3f800000, 32'h33800000, 32'h3f800001, Nx);
    s2("add tie odd lsb", FpAdd, Rne, 32'h3f800001, 32'h33800000, 32'h3f800002, Nx);
    s2("add tie+1 RNE", FpAdd, Rne, 32'h3f800000, 32'h33800001, 32'h3f800001, Nx);
    s2("add tie+1 RTZ", FpAdd, Rtz, 32'h3f800000, 32'h33800001, 32'h3f800000, Nx);
    s2("add inf-inf", FpAdd, Rne, 32'h7f800000, 32'hff800000, 32'h7fc00000, Nv);
    s2("add sNaN", FpAdd, Rne, 32'h7f800001, 32'h3f800000, 32'h7fc00000, Nv);
    s2("add qNaN payload", FpAdd, Rne, 32'h7fc12345, 32'h3f800000, 32'h7fc00000, 5'b0);
    add("add unboxed a", FpAdd, FmtSingle, IntFmtW, Rne, 64'h0000_0000_3f80_0000, box(32'h3f800000),
        0, CanonNanS, 5'b0);
    s2("add +0 -0 RNE", FpAdd, Rne, 32'h00000000, 32'h80000000, 32'h00000000, 5'b0);
    s2("add +0 -0 RDN", FpAdd, Rdn, 32'h00000000, 32'h80000000, 32'h80000000, 5'b0);
    s2("sub x-x RDN", FpSub, Rdn, 32'h3f800000, 32'h3f800000, 32'h80000000, 5'b0);
    // Overflow per rounding mode.
    s2("mul overflow RNE", FpMul, Rne, 32'h7f7fffff, 32'h40000000, 32'h7f800000, Of | Nx);
    s2("mul overflow RTZ", FpMul, Rtz, 32'h7f7fffff, 32'h40000000, 32'h7f7fffff, Of | Nx);
    s2("mul -overflow RDN", FpMul, Rdn, 32'hff7fffff, 32'h40000000, 32'hff800000, Of | Nx);
    s2("mul -overflow RUP", FpMul, Rup, 32'hff7fffff, 32'h40000000, 32'hff7fffff, Of | Nx);
    // Subnormal results: exact (no flag), and tiny and inexact (UF).
    s2("mul exact subnormal", FpMul, Rne, 32'h00800000, 32'h3f000000, 32'h00400000, 5'b0);
    s2("mul subnormal tie", FpMul, Rne, 32'h00800001, 32'h3f000000, 32'h00400000, Uf | Nx);
    s2("mul subnormal RUP", FpMul, Rup, 32'h00800001, 32'h3f000000, 32'h00400001, Uf | Nx);
    s2("mul inf*0", FpMul, Rne, 32'h7f800000, 32'h00000000, 32'h7fc00000, Nv);
    // FMA: one rounding, signs of the four forms, inf*0 with a quiet NaN addend.
    add("fma inf*0+qNaN", FpMadd, FmtSingle, IntFmtW, Rne, box(32'h7f800000), box(32'h0), box(
        32'h7fc00000), CanonNanS, Nv);
    add("fma exact zero RNE", FpMadd, FmtSingle, IntFmtW, Rne, box(32'h3f800000), box(32'h3f800000),
        box(32'hbf800000), box(32'h00000000), 5'b0);
    add("fma exact zero RDN", FpMadd, FmtSingle, IntFmtW, Rdn, box(32'h3f800000), box(32'h3f800000),
        box(32'hbf800000), box(32'h80000000), 5'b0);
    add("fnmadd", FpNmadd, FmtSingle, IntFmtW, Rne, box(32'h3f800000), box(32'h3f800000), box(
        32'h3f800000), box(32'hc0000000), 5'b0);
    add("fnmsub", FpNmsub, FmtSingle, IntFmtW, Rne, box(32'h3f800000), box(32'h40000000), box(
        32'h3f800000), box(32'hbf800000), 5'b0);
    add("fmsub", FpMsub, FmtSingle, IntFmtW, Rne, box(32'h40000000), box(32'h40400000), box(
        32'h3f800000), box(32'h40a00000), 5'b0);
    add("fma fused", FpMadd, FmtSingle, IntFmtW, Rne, box(32'h3f800800), box(32'h3f800800), box(
        32'hbf800000), box(32'h3a000400), 5'b0);
    // Division and square root.
    s2("div 1/0", FpDiv, Rne, 32'h3f800000, 32'h00000000, 32'h7f800000, Dz);
    s2("div -1/0", FpDiv, Rne, 32'hbf800000, 32'h00000000, 32'hff800000, Dz);
    s2("div 0/0", FpDiv, Rne, 32'h00000000, 32'h00000000, 32'h7fc00000, Nv);
    s2("div inf/inf", FpDiv, Rne, 32'h7f800000, 32'h7f800000, 32'h7fc00000, Nv);
    s2("div 1/3 RNE", FpDiv, Rne, 32'h3f800000, 32'h40400000, 32'h3eaaaaab, Nx);
    s2("div 1/3 RTZ", FpDiv, Rtz, 32'h3f800000, 32'h40400000, 32'h3eaaaaaa, Nx);
    s2("sqrt 4", FpSqrt, Rne, 32'h40800000, 32'h0, 32'h40000000, 5'b0);
    s2("sqrt -1", FpSqrt, Rne, 32'hbf800000, 32'h0, 32'h7fc00000, Nv);
    s2("sqrt -0", FpSqrt, Rne, 32'h80000000, 32'h0, 32'h80000000, 5'b0);
    s2("sqrt 2", FpSqrt, Rne, 32'h40000000, 32'h0, 32'h3fb504f3, Nx);
    s2("sqrt inf", FpSqrt, Rne, 32'h7f800000, 32'h0, 32'h7f800000, 5'b0);
    // FMIN/FMAX.
    s2("min x,qNaN", FpMin, Rne, 32'h3f800000, 32'h7fc00000, 32'h3f800000, 5'b0);
    s2("min sNaN,x", FpMin, Rne, 32'h7f800001, 32'h3f800000, 32'h3f800000, Nv);
    s2("min qNaN,sNaN", FpMin, Rne, 32'h7fc00000, 32'h7f800001, 32'h7fc00000, Nv);
    s2("max qNaN,qNaN", FpMax, Rne, 32'h7fc12345, 32'h7fe00000, 32'h7fc00000, 5'b0);
    s2("min +0,-0", FpMin, Rne, 32'h00000000, 32'h80000000, 32'h80000000, 5'b0);
    s2("max -0,+0", FpMax, Rne, 32'h80000000, 32'h00000000, 32'h00000000, 5'b0);
    add("max unboxed,x", FpMax, FmtSingle, IntFmtW, Rne, 64'h0000_0000_3f80_0000, box(32'hbf800000),
        0, box(32'hbf800000), 5'b0);
    // Compares.
    add("feq qNaN", FpEq, FmtSingle, IntFmtW, Rne, box(32'h7fc00000), box(32'h7fc00000), 0, 0,
        5'b0);
    add("feq sNaN", FpEq, FmtSingle, IntFmtW, Rne, box(32'h7f800001), box(32'h3f800000), 0, 0, Nv);
    add("flt qNaN", FpLt, FmtSingle, IntFmtW, Rne, box(32'h7fc00000), box(32'h3f800000), 0, 0, Nv);
    add("fle -0,+0", FpLe, FmtSingle, IntFmtW, Rne, box(32'h80000000), box(32'h0), 0, 1, 5'b0);
    add("flt -0,+0", FpLt, FmtSingle, IntFmtW, Rne, box(32'h80000000), box(32'h0), 0, 0, 5'b0);
    add("feq -0,+0", FpEq, FmtSingle, IntFmtW, Rne, box(32'h80000000), box(32'h0), 0, 1, 5'b0);
    add("flt 1,2 D", FpLt, FmtDouble, IntFmtW, Rne, 64'h3ff0_0000_0000_0000,
        64'h4000_0000_0000_0000, 0, 1, 5'b0);
    // FCLASS.
    add("class -inf", FpClass, FmtSingle, IntFmtW, Rne, box(32'hff800000), 0, 0, 64'h001, 5'b0);
    add("class -normal", FpClass, FmtSingle, IntFmtW, Rne, box(32'hbf800000), 0, 0, 64'h002, 5'b0);
    add("class -subnormal", FpClass, FmtSingle, IntFmtW, Rne, box(32'h807fffff), 0, 0, 64'h004,
        5'b0);
    add("class -0", FpClass, FmtSingle, IntFmtW, Rne, box(32'h80000000), 0, 0, 64'h008, 5'b0);
    add("class +0", FpClass, FmtSingle, IntFmtW, Rne, box(32'h00000000), 0, 0, 64'h010, 5'b0);
    add("class +subnormal", FpClass, FmtSingle, IntFmtW, Rne, box(32'h00000001), 0, 0, 64'h020,
        5'b0);
    add("class +normal", FpClass, FmtSingle, IntFmtW, Rne, box(32'h3f800000), 0, 0, 64'h040, 5'b0);
    add("class +inf", FpClass, FmtSingle, IntFmtW, Rne, box(32'h7f800000), 0, 0, 64'h080, 5'b0);
    add("class sNaN", FpClass, FmtSingle, IntFmtW, Rne, box(32'h7f800001), 0, 0, 64'h100, 5'b0);
    add("class qNaN", FpClass, FmtSingle, IntFmtW, Rne, box(32'h7fc00000), 0, 0, 64'h200, 5'b0);
    add("class unboxed", FpClass, FmtSingle, IntFmtW, Rne, 64'h1234_5678_0000_0000, 0, 0, 64'h200,
        5'b0);
    add("class D -inf", FpClass, FmtDouble, IntFmtW, Rne, 64'hfff0_0000_0000_0000, 0, 0, 64'h001,
        5'b0);
    add("class D sNaN", FpClass, FmtDouble, IntFmtW, Rne, 64'h7ff0_0000_0000_0001, 0, 0, 64'h100,
        5'b0);
    add("class D qNaN", FpClass, FmtDouble, IntFmtW, Rne, 64'h7ff8_0000_0000_0000, 0, 0, 64'h200,
        5'b0);
    add("class D +subnormal", FpClass, FmtDouble, IntFmtW, Rne, 64'h0000_0000_0000_0001, 0, 0,
        64'h020, 5'b0);
    // Sign injection.
    s2("fsgnj", FpSgnj, Rne, 32'h3f800000, 32'hbf800000, 32'hbf800000, 5'b0);
    s2("fsgnjn", FpSgnjn, Rne, 32'h3f800000, 32'hbf800000, 32'h3f800000, 5'b0);
    s2("fsgnjx", FpSgnjx, Rne, 32'hbf800000, 32'hbf800000, 32'h3f800000, 5'b0);
    add("fsgnj unboxed a", FpSgnj, FmtSingle, IntFmtW, Rne, 64'h0000_0000_3f80_0000, box(
        32'hbf800000), 0, box(32'hffc00000), 5'b0);
    d2("fsgnjn D", FpSgnjn, Rne, 64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000,
       64'hbff0_0000_0000_0000, 5'b0);
    // Moves.
    add("fmv.x.w", FpMvFX, FmtSingle, IntFmtW, Rne, 64'h1234_5678_8765_4321, 0, 0,
        64'hffff_ffff_8765_4321, 5'b0);
    add("fmv.x.w boxed", FpMvFX, FmtSingle, IntFmtW, Rne, box(32'h7fc00000), 0, 0,
        64'h0000_0000_7fc0_0000, 5'b0);
    add("fmv.w.x", FpMvXF, FmtSingle, IntFmtW, Rne, 64'hdead_beef_3f80_0000, 0, 0, box(32'h3f800000
        ), 5'b0);
    add("fmv.x.d", FpMvFX, FmtDouble, IntFmtW, Rne, 64'h7ff0_0000_0000_0001, 0, 0,
        64'h7ff0_0000_0000_0001, 5'b0);
    add("fmv.d.x", FpMvXF, FmtDouble, IntFmtW, Rne, 64'hdead_beef_0123_4567, 0, 0,
        64'hdead_beef_0123_4567, 5'b0);
    // FCVT to an integer: saturation, NV and NX.
    add("cvt.w.s NaN", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h7fc00000), 0, 0, 64'h7fff_ffff,
        Nv);
    add("cvt.w.s +inf", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h7f800000), 0, 0, 64'h7fff_ffff,
        Nv);
    add("cvt.w.s -inf", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'hff800000), 0, 0,
        64'hffff_ffff_8000_0000, Nv);
    add("cvt.w.s 2^31", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h4f000000), 0, 0, 64'h7fff_ffff,
        Nv);
    add("cvt.w.s -2^31", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'hcf000000), 0, 0,
        64'hffff_ffff_8000_0000, 5'b0);
    add("cvt.w.s unboxed", FpCvtFI, FmtSingle, IntFmtW, Rne, 64'h0000_0000_3f80_0000, 0, 0,
        64'h7fff_ffff, Nv);
    add("cvt.wu.s -1", FpCvtFI, FmtSingle, IntFmtWu, Rne, box(32'hbf800000), 0, 0, 0, Nv);
    add("cvt.wu.s -0.25", FpCvtFI, FmtSingle, IntFmtWu, Rne, box(32'hbe800000), 0, 0, 0, Nx);
    add("cvt.wu.s 2^32", FpCvtFI, FmtSingle, IntFmtWu, Rne, box(32'h4f800000), 0, 0, '1, Nv);
    add("cvt.wu.s big", FpCvtFI, FmtSingle, IntFmtWu, Rtz, box(32'h4f7fffff), 0, 0,
        64'hffff_ffff_ffff_ff00, 5'b0);
    add("cvt.w.s 0.5 RNE", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h3f000000), 0, 0, 0, Nx);
    add("cvt.w.s 0.5 RMM", FpCvtFI, FmtSingle, IntFmtW, Rmm, box(32'h3f000000), 0, 0, 1, Nx);
    add("cvt.w.s 0.5 RUP", FpCvtFI, FmtSingle, IntFmtW, Rup, box(32'h3f000000), 0, 0, 1, Nx);
    add("cvt.w.s 0.5 RDN", FpCvtFI, FmtSingle, IntFmtW, Rdn, box(32'h3f000000), 0, 0, 0, Nx);
    add("cvt.w.s 1.5", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h3fc00000), 0, 0, 2, Nx);
    add("cvt.w.s 2.5", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'h40200000), 0, 0, 2, Nx);
    add("cvt.w.s 2.5 RMM", FpCvtFI, FmtSingle, IntFmtW, Rmm, box(32'h40200000), 0, 0, 3, Nx);
    add("cvt.w.s -1.5", FpCvtFI, FmtSingle, IntFmtW, Rne, box(32'hbfc00000), 0, 0, -64'sd2, Nx);
    add("cvt.w.s -1.5 RTZ", FpCvtFI, FmtSingle, IntFmtW, Rtz, box(32'hbfc00000), 0, 0, '1, Nx);
    add("cvt.l.s 2^63", FpCvtFI, FmtSingle, IntFmtL, Rne, box(32'h5f000000), 0, 0,
        64'h7fff_ffff_ffff_ffff, Nv);
    add("cvt.l.s -2^63", FpCvtFI, FmtSingle, IntFmtL, Rne, box(32'hdf000000), 0, 0,
        64'h8000_0000_0000_0000, 5'b0);
    add("cvt.lu.s 2^64", FpCvtFI, FmtSingle, IntFmtLu, Rne, box(32'h5f800000), 0, 0, '1, Nv);
    add("cvt.lu.s NaN", FpCvtFI, FmtSingle, IntFmtLu, Rne, box(32'h7fc00000), 0, 0, '1, Nv);
    add("cvt.l.d 2^63", FpCvtFI, FmtDouble, IntFmtL, Rne, 64'h43e0_0000_0000_0000, 0, 0,
        64'h7fff_ffff_ffff_ffff, Nv);
    add("cvt.l.d -2^63", FpCvtFI, FmtDouble, IntFmtL, Rne, 64'hc3e0_0000_0000_0000, 0, 0,
        64'h8000_0000_0000_0000, 5'b0);
    add("cvt.w.d 2^31-1", FpCvtFI, FmtDouble, IntFmtW, Rne, 64'h41df_ffff_ffc0_0000, 0, 0,
        64'h7fff_ffff, 5'b0);
    add("cvt.w.d 2^31-0.5 RNE", FpCvtFI, FmtDouble, IntFmtW, Rne, 64'h41df_ffff_ffe0_0000, 0, 0,
        64'h7fff_ffff, Nv);
    add("cvt.w.d 2^31-0.5 RTZ", FpCvtFI, FmtDouble, IntFmtW, Rtz, 64'h41df_ffff_ffe0_0000, 0, 0,
        64'h7fff_ffff, Nx);
    add("cvt.w.d -2^31-0.5 RNE", FpCvtFI, FmtDouble, IntFmtW, Rne, 64'hc1e0_0000_0010_0000, 0, 0,
        64'hffff_ffff_8000_0000, Nx);
    add("cvt.w.d -2^31-0.5 RDN", FpCvtFI, FmtDouble, IntFmtW, Rdn, 64'hc1e0_0000_0010_0000, 0, 0,
        64'hffff_ffff_8000_0000, Nv);
    add("cvt.wu.d -0.5 RNE", FpCvtFI, FmtDouble, IntFmtWu, Rne, 64'hbfe0_0000_0000_0000, 0, 0, 0,
        Nx);
    add("cvt.wu.d -0.5 RDN", FpCvtFI, FmtDouble, IntFmtWu, Rdn, 64'hbfe0_0000_0000_0000, 0, 0, 0,
        Nv);
    // FCVT from an integer.
    add("cvt.s.w -1", FpCvtIF, FmtSingle, IntFmtW, Rne, '1, 0, 0, box(32'hbf800000), 5'b0);
    add("cvt.s.wu 2^32-1", FpCvtIF, FmtSingle, IntFmtWu, Rne, 64'h0000_0000_ffff_ffff, 0, 0, box(
        32'h4f800000), Nx);
    add("cvt.s.wu 2^32-1 RTZ", FpCvtIF, FmtSingle, IntFmtWu, Rtz, 64'h0000_0000_ffff_ffff, 0, 0,
        box(32'h4f7fffff), Nx);
    add("cvt.s.w tie", FpCvtIF, FmtSingle, IntFmtW, Rne, 64'h1234_5678_0100_0001, 0, 0, box(
        32'h4b800000), Nx);
    add("cvt.s.w tie RUP", FpCvtIF, FmtSingle, IntFmtW, Rup, 64'h1234_5678_0100_0001, 0, 0, box(
        32'h4b800001), Nx);
    add("cvt.s.l -2^63", FpCvtIF, FmtSingle, IntFmtL, Rne, 64'h8000_0000_0000_0000, 0, 0, box(
        32'hdf000000), 5'b0);
    add("cvt.s.lu max", FpCvtIF, FmtSingle, IntFmtLu, Rne, '1, 0, 0, box(32'h5f800000), Nx);
    add("cvt.d.l 2^53+1", FpCvtIF, FmtDouble, IntFmtL, Rne, 64'h0020_0000_0000_0001, 0, 0,
        64'h4340_0000_0000_0000, Nx);
    add("cvt.d.w -2^31", FpCvtIF, FmtDouble, IntFmtW, Rne, 64'h0000_0000_8000_0000, 0, 0,
        64'hc1e0_0000_0000_0000, 5'b0);
    add("cvt.d.wu max", FpCvtIF, FmtDouble, IntFmtWu, Rne, '1, 0, 0, 64'h41ef_ffff_ffe0_0000, 5'b0);
    add("cvt.d.lu max", FpCvtIF, FmtDouble, IntFmtLu, Rne, '1, 0, 0, 64'h43f0_0000_0000_0000, Nx);
    // FCVT between formats.
    add("cvt.d.s 1", FpCvtFF, FmtDouble, IntFmtW, Rne, box(32'h3f800000), 0, 0,
        64'h3ff0_0000_0000_0000, 5'b0);
    add("cvt.d.s sNaN", FpCvtFF, FmtDouble, IntFmtW, Rne, box(32'h7f800001), 0, 0, CanonNanD, Nv);
    add("cvt.d.s qNaN", FpCvtFF, FmtDouble, IntFmtW, Rne, box(32'h7fc12345), 0, 0, CanonNanD, 5'b0);
    add("cvt.d.s unboxed", FpCvtFF, FmtDouble, IntFmtW, Rne, 64'h0000_0000_3f80_0000, 0, 0,
        CanonNanD, 5'b0);
    add("cvt.d.s min subnormal", FpCvtFF, FmtDouble, IntFmtW, Rne, box(32'h00000001), 0, 0,
        64'h36a0_0000_0000_0000, 5'b0);
    add("cvt.s.d max+half RNE", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'h47ef_ffff_f000_0000, 0, 0,
        box(32'h7f800000), Of | Nx);
    add("cvt.s.d max+half RTZ", FpCvtFF, FmtSingle, IntFmtW, Rtz, 64'h47ef_ffff_f000_0000, 0, 0,
        box(32'h7f7fffff), Nx);
    add("cvt.s.d min normal", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'h3810_0000_0000_0000, 0, 0, box(
        32'h00800000), 5'b0);
    add("cvt.s.d min subnormal", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'h36a0_0000_0000_0000, 0, 0,
        box(32'h00000001), 5'b0);
    add("cvt.s.d half subnormal RNE", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'h3690_0000_0000_0000, 0,
        0, box(32'h00000000), Uf | Nx);
    add("cvt.s.d half subnormal RUP", FpCvtFF, FmtSingle, IntFmtW, Rup, 64'h3690_0000_0000_0000, 0,
        0, box(32'h00000001), Uf | Nx);
    add("cvt.s.d sNaN", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'h7ff0_0000_0000_0001, 0, 0, CanonNanS,
        Nv);
    add("cvt.s.d -qNaN", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'hfff8_0000_0000_0000, 0, 0, CanonNanS,
        5'b0);
    add("cvt.s.d -max RNE", FpCvtFF, FmtSingle, IntFmtW, Rne, 64'hffef_ffff_ffff_ffff, 0, 0, box(
        32'hff800000), Of | Nx);
    add("cvt.s.d -max RUP", FpCvtFF, FmtSingle, IntFmtW, Rup, 64'hffef_ffff_ffff_ffff, 0, 0, box(
        32'hff7fffff), Of | Nx);
    // Binary64 arithmetic.
    d2("add D tie", FpAdd, Rne, 64'h3ff0_0000_0000_0000, 64'h3ca0_0000_0000_0000,
       64'h3ff0_0000_0000_0000, Nx);
    d2("add D tie RUP", FpAdd, Rup, 64'h3ff0_0000_0000_0000, 64'h3ca0_0000_0000_0000,
       64'h3ff0_0000_0000_0001, Nx);
    d2("mul D overflow", FpMul, Rne, 64'h7fef_ffff_ffff_ffff, 64'h4000_0000_0000_0000,
       64'h7ff0_0000_0000_0000, Of | Nx);
    d2("mul D exact subnormal", FpMul, Rne, 64'h0010_0000_0000_0000, 64'h3fe0_0000_0000_0000,
       64'h0008_0000_0000_0000, 5'b0);
    d2("div D 1/3", FpDiv, Rne, 64'h3ff0_0000_0000_0000, 64'h4008_0000_0000_0000,
       64'h3fd5_5555_5555_5555, Nx);
    d2("sqrt D 2", FpSqrt, Rne, 64'h4000_0000_0000_0000, 0, 64'h3ff6_a09e_667f_3bcd, Nx);
    d2("min D sNaN,qNaN", FpMin, Rne, 64'h7ff0_0000_0000_0001, 64'h7ff8_0000_0000_0000, CanonNanD,
       Nv);
    d2("add D sNaN", FpAdd, Rne, 64'h7ff4_0000_0000_0000, 64'h3ff0_0000_0000_0000, CanonNanD, Nv);
    add("fma D inf*0+qNaN", FpMadd, FmtDouble, IntFmtW, Rne, 64'h7ff0_0000_0000_0000, 0,
        64'h7ff8_0000_0000_0000, CanonNanD, Nv);
    // Reserved rounding modes: illegal where rm is read, ignored elsewhere.
    add("add rm 101", FpAdd, FmtSingle, IntFmtW, 3'b101, box(32'h3f800000), box(32'h3f800000), 0, 0,
        5'b0, 1'b1);
    add("cvt.w.d rm 110", FpCvtFI, FmtDouble, IntFmtW, 3'b110, 64'h3ff0_0000_0000_0000, 0, 0, 0,
        5'b0, 1'b1);
    add("div D rm 111", FpDiv, FmtDouble, IntFmtW, 3'b111, 64'h3ff0_0000_0000_0000,
        64'h3ff0_0000_0000_0000, 0, 0, 5'b0, 1'b1);
    add("fma rm 110", FpMadd, FmtDouble, IntFmtW, 3'b110, 64'h3ff0_0000_0000_0000,
        64'h3ff0_0000_0000_0000, 64'h3ff0_0000_0000_0000, 0, 5'b0, 1'b1);
    add("sqrt S rm 101", FpSqrt, FmtSingle, IntFmtW, 3'b101, box(32'h40800000), 0, 0, 0, 5'b0,
        1'b1);
    add("fsgnj rm 101", FpSgnj, FmtSingle, IntFmtW, 3'b101, box(32'h3f800000), box(32'hbf800000), 0,
        box(32'hbf800000), 5'b0);
    add("fmin D rm 111", FpMin, FmtDouble, IntFmtW, 3'b111, 64'h3ff0_0000_0000_0000,
        64'h4000_0000_0000_0000, 0, 64'h3ff0_0000_0000_0000, 5'b0);
    add("feq rm 110", FpEq, FmtDouble, IntFmtW, 3'b110, 64'h3ff0_0000_0000_0000,
        64'h3ff0_0000_0000_0000, 0, 1, 5'b0);
  endfunction

  // Check the reference model against every vector, then the FMIN/FMAX and FCLASS functions
  // written from the specification against the library's own RISC-V versions on random
  // operands (results and flags).
  function void check_model(elm_fpu_tb_ref model, elm_fpu_tb_gen gen, int num_random);
    logic [63:0] x;
    logic [63:0] y;
    logic [63:0] r_own;
    logic [63:0] r_lib;
    int f_own;
    int f_lib;
    fp_fmt_e f;
    foreach (vecs[i]) begin
      elm_fpu_tb_op o = vecs[i].copy_stimulus();
      model.predict(o);
      if (o.exp_data !== vecs[i].exp_data || o.exp_flags !== vecs[i].exp_flags ||
          o.exp_fp !== vecs[i].exp_fp || o.exp_illegal !== vecs[i].exp_illegal) begin
        $fatal(1, "reference model disagrees with directed vector %s\n  model:  %s\n  vector: %s",
               vecs[i].describe(), o.describe_expected(), vecs[i].describe_expected());
      end
    end
    for (int i = 0; i < num_random; i++) begin
      f = ($urandom_range(1, 0) == 1) ? FmtDouble : FmtSingle;
      gen.gen_cmp(f, x, y);
      for (int is_max = 0; is_max < 2; is_max++) begin
        elm_sf_clear_flags();
        r_own = (f == FmtDouble) ? elm_sf_f64_minmax(x, y, is_max) :
            64'(unsigned'(elm_sf_f32_minmax(x[31:0], y[31:0], is_max)));
        f_own = elm_sf_get_flags();
        elm_sf_clear_flags();
        r_lib = (f == FmtDouble) ? elm_sf_lib_f64_minmax(x, y, is_max) :
            64'(unsigned'(elm_sf_lib_f32_minmax(x[31:0], y[31:0], is_max)));
        f_lib = elm_sf_get_flags();
        if (r_own !== r_lib || f_own != f_lib) begin
          $fatal(1, "FMIN/FMAX (max=%0d, %s) of %016h, %016h: own %016h/%05b, library %016h/%05b",
                 is_max, (f == FmtDouble) ? "D" : "S", x, y, r_own, f_own[4:0], r_lib, f_lib[4:0]);
        end
      end
      r_own = 64'((f == FmtDouble) ? elm_sf_f64_class(x) : elm_sf_f32_class(x[31:0]));
      r_lib = 64'((f == FmtDouble) ? elm_sf_lib_f64_class(x) : elm_sf_lib_f32_class(x[31:0]));
      if (r_own !== r_lib) begin
        $fatal(1, "FCLASS of %016h: own %03h, library %03h", x, r_own, r_lib);
      end
    end
    $display({"fpu_tb: reference model matches %0d directed vectors; FMIN/FMAX/FCLASS match the ",
              "library on %0d random operand pairs"}, vecs.size(), num_random);
  endfunction

endclass : elm_fpu_tb_directed
