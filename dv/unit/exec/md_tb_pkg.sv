// md_tb_pkg: testbench package of the multiplier and divider test (tb_elm_muldiv). Holds the
// random number generator, the reference of the M extension and the operand generator, one
// class per file. Expected values come from md_tb_ref, never from the design.
package md_tb_pkg;

  // The shared generator widens its 32-bit bounds to its 64-bit state on purpose.
  // verilator lint_off WIDTHEXPAND
  `include "elm_tb_rng.svh"
  // verilator lint_on WIDTHEXPAND
  `include "md_tb_ref.svh"
  `include "md_tb_operands.svh"

endpackage : md_tb_pkg
