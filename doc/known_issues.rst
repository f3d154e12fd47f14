Known issues
============

One line and a reason each: features not built yet, tests that fail, targets not met, checks
not run. Tests listed in ``dv/tests/known_fail.list`` are reported by ``make test`` as known
failures and are not counted as failed.

Features not built yet
----------------------

- Snoop channel: not built; the D-cache never raises ``snoop_rsp_o.req_ready`` (use case 4),
  and the LR reservation is not cleared by snoops.
- Store-set dependence prediction is not built; memory micro-ops issue strictly in age order.
- D-cache double-bit errors are reported but not recovered (no refetch or precise
  hardware-error policy); D-cache events reach the safety unit without the array, the dirty
  state or the write-back address, so they are recorded as uncorrected data errors, never
  fatal, and never request the precise hardware-error exception.
- Fault injection: hooks only in the I-cache tag and data arrays; the D-cache, TLBs, walk
  cache, register files and ROB have none. The precise hardware-error exception is built but
  no array requests it, and no top-level test takes it.
- Write-back bus-error records carry address 0 (the bus interface keeps no write addresses).
- The L2 TLB parity event is not connected to the safety unit.
- MMU: hardware A/D update is off (no ``menvcfg.ADUE``): a leaf with A = 0, or D = 0 for a
  store, page-faults, as Spike's default model does. SFENCE.VMA always flushes every
  translation (its operands do not reach commit). Fetch PMP is checked per 16-byte block.
- Misaligned loads and stores are not translated: under Sv39 a misaligned access uses its
  virtual address, and the second pass of a crossing access the first address plus 8.
- Misaligned accesses that cross a doubleword are performed one at a time at the ROB head;
  a store to a line being refilled waits for the whole refill.
- Rename: the registered list of pre-selected free registers and the registered "enough free"
  flag (``doc/units/decode_rename.rst``) are not built; allocation still counts and selects
  from the free vector in the rename cycle (2.34 ns after synthesis, before wires).
- Dispatch still reads the busy tables' next state with the wakeups of the same cycle, and the
  at-head check of the integer queue still compares ``commit_i.head_idx`` in the select cycle
  (``doc/units/issue.rst``, "Dispatch and the busy tables", "at_head micro-ops"): not built.
- Register files: the write register that takes the array write out of the single-cycle ALU
  loop (``doc/units/issue.rst``, "Register read") is not built; the ALU result still drives the
  array's write decode in its own cycle.
- Per-queue payloads (``int_payload_t``, ``fp_payload_t``): not built; every integer and FP
  queue entry and register-read slot still holds the whole ``uop_t`` (425 bits).
- Coverage, formal, mutants and pnr targets do not exist yet; CI runs ``make lint``,
  ``make test`` and ``make elab``. The covergroups of ``dv/coverage`` are not collected.

Tests that fail
---------------

- ``fault_lost_read``, ``fault_late_read`` (both), ``fault_lost_walk`` (Application): the
  dropped read becomes a precise load access fault 8 to 25 cycles after the programmed
  256-cycle bus response timeout expires, but the program reads the trap cycle in its C trap
  hook, after a cold I-cache fetch of the handler (150 to 240 cycles under random AXI
  timing), and its window of timeout + 128 cycles is exceeded. The test's measurement is at
  fault, not the core; it stays listed until the program measures the trap itself.
- ``fault_lost_walk`` (Management): a speculative walk of a younger load reads the page-table
  line first (critical word first at another address of the line), and the testbench drops
  only a read of the exact address, so no read is dropped and no fault is raised.


Targets not met or not measured
-------------------------------

All figures are measured by ``make test`` in the Application configuration.

- Sort-and-hash kernel: 1.007 IPC (target at least 1.6); not re-measured after the back-end
  changes (the Application run exceeded the runner's 900 s simulation limit on the loaded
  machine).
- DAXPY, double precision, unrolled four times: 3.272 cycles per element (target at most 2.0);
  not re-measured after the back-end changes (the program's compile exceeded the runner's
  120 s limit on the loaded machine).
- Streaming loads against a 30-cycle memory: 6.901 bytes per cycle (target at least 12).
- Timing at 400 MHz: not measured. ``make synth`` of the Application configuration was run on
  an earlier revision (before LR/SC, the MMU and the safety unit were merged): Yosys finished
  (261,827 square micrometres of cells in its ``synth_stat`` report) and the flow then stopped
  on an SDC command that OpenSTA lacks, since fixed in ``syn/elm_core.sdc``. ``make synth``
  stops at the synthesized netlist, and an unplaced netlist without buffering or sizing gives
  no usable slack (its reset net drives 8,910 pins from one inverter), so no timing figure
  exists. By estimate, the data micro-TLB lookup in the address-generation stage (address add,
  compare, select and PMP, about 3.4 ns) does not fit the 2.5 ns cycle; the physical page has
  to move to the next stage.
- CI run time: ``.ci/run`` took 26 minutes on this machine while other builds ran (the aim is
  ten); most of it is Verilator builds of the two core testbenches and the unit benches.

Design choices that depart from a rule
--------------------------------------

- The issue-queue payloads and the multi-ported physical register files are flop arrays over
  4,096 bits: they need more ports than the one- and two-port RAM macros have.
- ``rtl/lsu/elm_lsu.sv`` and ``rtl/dcache/elm_dcache.sv`` are past 600 lines of logic and are
  not yet split into submodules.
