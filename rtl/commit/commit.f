// Commit unit: reorder buffer, retirement, traps and CSRs. Needs rtl/pkg (elm_safety_pkg
// too, for the safety unit's CSR view), rtl/common and a technology list (elm_ram_2p) first.
// Level 0: package
rtl/commit/elm_commit_pkg.sv
// Level 1: leaf modules
rtl/commit/elm_rob_bank.sv
rtl/commit/elm_trap.sv
rtl/commit/elm_csr_counters.sv
rtl/commit/elm_csr_pmp.sv
// Level 2: storage and CSR file
rtl/commit/elm_rob.sv
rtl/commit/elm_csr.sv
// Level 3: top
rtl/commit/elm_commit.sv
