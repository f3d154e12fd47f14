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
- L2 TLB: its parity event reaches the safety unit, but it has no fault-injection hook.
- MMU: fetch PMP and fetch permission are checked per 16-byte fetch block, not per
  instruction: a PMP region boundary inside a block faults the whole block (the I-cache's
  lookup is the front end's).
- MMU: the hardware A/D update (``menvcfg.ADUE`` = 1) is atomic against this hart's accesses
  only; the D-cache's snoops, when built, must hold a snoop of the walker port's locked line.
- MMU: the LSU's head sequencer does not tell the walker port that it holds the pipes, so a
  walker lookup or A/D update can fall between the passes of an AMO, LR or SC at the head.
- MMU: an SFENCE.VMA with rs2 = ASID clears every non-global L2 TLB entry (ASIDs live in the
  RAM only), more than the specification requires.
- MMU: no test yet catches a walker lookup during the FENCE.I clean sweep (a planted fault
  that removes the walker port's hold survived ``smode_demand``; the D-cache's assertion and
  the port's own assertion are the only checks).
- MMU: no directed top-level tests yet of the races "SFENCE.VMA during an A/D update" and "a
  walk completing for a squashed load" (the stale-walk rule is checked by the unit testbench).
- Misaligned loads and stores are not translated: under Sv39 a misaligned access uses its
  virtual address, and the second pass of a crossing access the first address plus 8.
- Misaligned accesses that cross a doubleword are performed one at a time at the ROB head;
  a store to a line being refilled waits for the whole refill.
- Coverage, formal, mutants and pnr targets do not exist yet; CI runs ``make lint``,
  ``make test`` and ``make elab``. The covergroups of ``dv/coverage`` are not collected.

Tests that fail
---------------

- ``sv39_svadu`` (both): the test runner runs Spike with one ISA string, ``rv64gc``, without
  ``_svadu``, so Spike keeps ``menvcfg.ADUE`` = 0 and takes the page faults that the core's
  hardware update avoids; the traces differ from the ``menvcfg`` read on. The same program's
  own checks pass on Spike with ``--isa=rv64gc_svadu`` (run by hand) and run on the core as
  ``sv39_svadu_self``.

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

- Sort-and-hash kernel: 1.007 IPC (target at least 1.6).
- DAXPY, double precision, unrolled four times: 3.272 cycles per element (target at most 2.0).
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
