// Floating-point unit, in dependency order. Needs rtl/pkg first.
rtl/fpu/elm_fpu_pkg.sv
rtl/fpu/elm_fpu_lzc.sv
rtl/fpu/elm_fpu_add.sv
rtl/fpu/elm_fpu_csa_tree.sv
rtl/fpu/elm_fpu_unpack.sv
rtl/fpu/elm_fpu_round.sv
rtl/fpu/elm_fpu_fma.sv
rtl/fpu/elm_fpu_misc.sv
rtl/fpu/elm_fpu_divsqrt.sv
rtl/fpu/elm_fpu.sv
