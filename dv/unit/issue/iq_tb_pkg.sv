// iq_tb_pkg: testbench package of the issue-unit test (tb_elm_issue). One class per file: the
// micro-op record, the reference model of readiness and dataflow, the register-file parity
// model (injection and parity events), the dispatch generator, the integer-execution,
// load-store and FPU producer models and the scoreboard. Everything is written from
// doc/units/issue.rst, doc/units/safety.rst and doc/architecture.rst; expected values come
// from the reference, never from the design.
package iq_tb_pkg;

  import elm_pkg::*;

  typedef enum int {
    QInt,
    QMem,
    QFp,
    QNone
  } q_e;

  // Configuration values the classes use (unpacked from elm_cfg_t by the top).
  typedef struct {
    int decode_width;
    int retire_width;
    int rob_entries;
    int int_pregs;
    int fp_pregs;
    int checkpoints;
    int iq_size[3];
    int num_alus;
    int num_agus;
  } tb_cfg_t;

  localparam int Never = 1 << 30;  // ready time of a value not yet woken

  // The shared generator widens its 32-bit bounds to its 64-bit state on purpose.
  // verilator lint_off WIDTHEXPAND
  `include "elm_tb_rng.svh"
  // verilator lint_on WIDTHEXPAND
  // Class members are set and read by other classes and by the top module, which Verilator's
  // unused and undriven checks do not follow; functions take whole micro-op and issue structs
  // and read the fields they need.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  `include "iq_tb_rec.svh"
  `include "iq_tb_ref.svh"
  `include "iq_tb_par.svh"
  `include "iq_tb_gen.svh"
  `include "iq_tb_alu.svh"
  `include "iq_tb_lsu.svh"
  `include "iq_tb_fpu.svh"
  `include "iq_tb_sb.svh"
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL

endpackage : iq_tb_pkg
