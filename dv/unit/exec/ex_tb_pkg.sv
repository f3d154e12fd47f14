// ex_tb_pkg: testbench package of the ALU, branch and CSR-path test (tb_elm_exec_ops): the
// random number generator and the reference of the RISC-V instructions (ex_tb_isa), one class
// per file. Expected values come from ex_tb_isa, never from the design.
package ex_tb_pkg;
  import elm_pkg::*;

  // The shared generator widens its 32-bit bounds to its 64-bit state on purpose.
  // verilator lint_off WIDTHEXPAND
  `include "elm_tb_rng.svh"
  // verilator lint_on WIDTHEXPAND
  `include "ex_tb_isa.svh"

endpackage : ex_tb_pkg
