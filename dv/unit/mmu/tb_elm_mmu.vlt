`verilator_config
// Lint waivers of the MMU unit testbench. Each names the rule, the files and the reason.

// Class members that other classes or the top module read or write through a handle: Verilator's
// usage analysis does not follow accesses through class handles.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mmu/*" -match "Signal is not used: '*'"
lint_off -rule UNDRIVEN -file "*dv/unit/mmu/*" -match "Signal is not driven: 'draining'"
// Checker and model functions take whole structs (control state, requests, refills) and read
// the fields their check needs; the foreach index temporaries are Verilator's own.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mmu/*" -match "Bits of function variable are not used*"
// The held walker request is compared field by field (its valid bit is checked separately) and
// only err_o.valid matters: no parity error is injected, so any report fails the test.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mmu/*" -match "Bits of signal are not used: 'held'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mmu/*" -match "Bits of signal are not used: 'mmu_err'*"
// The testbench reset is the design's asynchronous reset and also disables the design's
// concurrent assertions, which sample it on the clock.
lint_off -rule SYNCASYNCNET -file "*dv/unit/mmu/tb_elm_mmu.sv"
