`verilator_config
// Waivers for Verilator -Wall. Each names the rule, the files and the reason.

// Package functions take the whole configuration struct and read a few fields of it: the unread
// bits of the argument are not a design issue.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*" -match "*function variable*"
// Package constants are read by some units only (encodings kept complete for the reader).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The synchronized core reset also feeds the disable conditions of run-time assertions, which
// sample it on the clock; the design itself uses it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/common/tech/generic/elm_rst_sync.sv"
