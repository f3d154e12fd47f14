Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. The list is kept in step with the repository.

Features not built yet
----------------------

- Floating-point unit (``rtl/fpu``): not built. The FP issue queue never issues and FP
  instructions are illegal (mstatus.FS stays Off).
- MMU (micro-TLBs, L2 TLB, walkers, PMP): not built; translation is bare (PA = VA) and S/U-mode
  programs with Sv39 do not run.
- Safety unit (error records, fault injection, commit watchdog, safe-state sequencing): not
  built. ``fault_corrected_o``, ``fault_uncorrected_o`` and ``fault_fatal_o`` are tied low;
  ``safe_state_grant_o`` follows ``safe_state_req_i`` once the bus interface is idle.
- Snoop channel: not built; the core never raises ``snoop_rsp_o.req_ready``.
- CI runs ``make lint``, ``make test`` and ``make elab`` only; coverage, formal, mutants, synth
  and pnr targets do not exist yet.
