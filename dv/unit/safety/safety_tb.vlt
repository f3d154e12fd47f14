`verilator_config
// Waivers for Verilator -Wall on the safety-unit testbench. Each names the rule, the file and
// the reason.

// The interface is driven and sampled by the testbench classes through a virtual interface,
// which Verilator's driver and usage analysis does not follow.
lint_off -rule UNDRIVEN -file "*dv/unit/safety/safety_tb_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_if.sv"
// Class members read only by another class of the package (through a class handle), which
// the usage analysis does not follow either.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_model.svh" -match "*'hw_tval'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_model.svh" -match "*'error_msg'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_model.svh" -match "*'note'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_bus.svh" -match "*'timeout_ev'*"
// The severity rule reads three fields of the whole event struct it is given.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_pkg.sv" -match "*function variable*"
// The model's branch rules read three fields of the whole branch broadcast struct they are given.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/safety/safety_tb_model.svh" -match "*'u'*"
// Clock periods and the reset point come from plusargs and the stimulus generator; they are
// never zero (the top checks the clock periods against the specification's limits).
lint_off -rule ZERODLY -file "*dv/unit/safety/tb_elm_safety.sv"
lint_off -rule ZERODLY -file "*dv/unit/safety/safety_tb_env.svh"
// A package constant of the bus interface that only the bus interface reads; this test
// compiles the package without that unit.
lint_off -rule UNUSEDPARAM -file "*rtl/biu/elm_biu_pkg.sv"
